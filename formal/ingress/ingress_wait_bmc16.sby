# A waiting complete chunk sees at most 8 other admissions, equal weights; bounded check to depth 16
[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang -I. -D INGRESS_LIVENESS dsy_wfq.v dsy_ingress.v dsy_ingress_fv.sv --top dsy_ingress_fv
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
