# Queue quota with the recall-wait pool, capacity, single and work-conserving admission;
# unbounded proof by k-induction
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -I. dsy_wfq.v dsy_ingress.v dsy_ingress_fv.sv --top dsy_ingress_fv
prep -top dsy_ingress_fv
memory_map -rom-only
opt_clean
async2sync

[files]
../../rtl/front/dsy_wfq.v
../../rtl/front/dsy_ingress.v
../../rtl/include/dsy_defs.vh
../../rtl/include/dsy_params.vh
../../rtl/include/dsy_wfq_recip.vh
dsy_ingress_fv.sv
