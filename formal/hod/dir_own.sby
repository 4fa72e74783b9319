# Bounded proof of the directory decision on one set, depth 5 cycles from reset or from a full
# set that the host filled earlier: one good entry per line, every host copy tracked, and no
# recall over an unacknowledged grant or an outstanding recall
[options]
mode bmc
depth 5

[engines]
abc bmc3

[script]
read_slang -I. dsy_tag_host.v dsy_hod_dir_fv.sv --top dsy_hod_dir_fv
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
