# Bounded proof of the directory decision on one set with a parity error in any stored
# bit at any time, depth 4 cycles from reset or from a full set that the host filled
# earlier: one good entry per line, every line but the one the error hit tracked exactly,
# and an operation that meets the bad entry recalls its own line to invalid
[options]
mode bmc
depth 4

[engines]
abc bmc3

[script]
read_slang -I. -DDIR_FV_PARITY dsy_tag_host.v dsy_hod_dir_fv.sv --top dsy_hod_dir_fv
prep -flatten -top dsy_hod_dir_fv
memory_map
async2sync
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/pipe/dsy_tag_host.v
../../rtl/include/dsy_defs.vh
../../rtl/include/dsy_params.vh
dsy_hod_dir_fv.sv
