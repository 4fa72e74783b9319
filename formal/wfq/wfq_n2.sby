# Unbounded proof by k-induction at two requesters
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I. dsy_wfq.v dsy_wfq_fv.sv --top dsy_wfq_fv -G N=2
prep -top dsy_wfq_fv
memory_map -rom-only
opt_clean
async2sync

[files]
../../rtl/front/dsy_wfq.v
../../rtl/include/dsy_defs.vh
../../rtl/include/dsy_wfq_recip.vh
dsy_wfq_fv.sv
