# Bounded proof of the MSHR file, 16 cycles from reset
[options]
mode bmc
depth 16
multiclock off

[engines]
abc bmc3

[script]
read_verilog -I . dsy_fifo.v dsy_ram_1r1w.v dsy_mshr_rr.v dsy_mshr_fetch.v dsy_mshr_fill.v dsy_mshr_answer.v dsy_mshr.v
read_verilog -formal -sv -I . mshr_fv.sv
prep -flatten -top dsy_mshr_fv
opt -full
techmap
opt -fast
memory_map
opt -fast
setundef -anyseq

[files]
../../rtl/include/dsy_params.vh
../../rtl/include/dsy_defs.vh
../../rtl/common/dsy_fifo.v
../../rtl/common/dsy_ram_1r1w.v
../../rtl/miss/dsy_mshr_rr.v
../../rtl/miss/dsy_mshr_fetch.v
../../rtl/miss/dsy_mshr_fill.v
../../rtl/miss/dsy_mshr_answer.v
../../rtl/miss/dsy_mshr.v
mshr_fv.sv
