# M11 at 32 MSHRs, default otherwise (8 client ports, so NUM_SRCS is 11): miter of the tree's
# MSHR file (gold) and the mutated copy (gate), proved by k-induction from reset.
#
# The mutant adds credit_seen[NUM_SRCS], a select past the end of rsp_credit. It is left
# free in every cycle, so both readings of the undefined bit are covered. The bit is read
# only by a deferred half whose source is NUM_SRCS, so each copy carries a bound checker
# asserting that every stored source is below NUM_SRCS, and the miter compares every
# register as well as every output to make the induction hold.

[options]
mode prove
depth 2

# Yices had not finished the first step after ten minutes
[engines]
smtbmc bitwuzla

[script]
read_slang -I gold/rtl/include gold/rtl/common/dsy_fifo.v gold/rtl/common/dsy_ram_1r1w.v gold/rtl/miss/dsy_mshr_rr.v gold/rtl/miss/dsy_mshr_fetch.v gold/rtl/miss/dsy_mshr_fill.v gold/rtl/miss/dsy_mshr_answer.v gold/rtl/miss/dsy_mshr.v gold/formal/mutants/dsy_mshr_src_fv.sv --top dsy_mshr -G NUM_MSHRS=32
prep -flatten -top dsy_mshr
memory_map
opt -fast
# Three register inputs come out undefined in each copy (the next values of aux_valid_q,
# u_fill.job_valid_q and u_fetch.out_valid_q). Left free, they only add behaviour to check.
setundef -anyseq
rename dsy_mshr dsy_mshr_gold
design -stash gold

read_slang -Wno-range-oob -I gate/rtl/include gate/rtl/common/dsy_fifo.v gate/rtl/common/dsy_ram_1r1w.v gate/rtl/miss/dsy_mshr_rr.v gate/rtl/miss/dsy_mshr_fetch.v gate/rtl/miss/dsy_mshr_fill.v gate/rtl/miss/dsy_mshr_answer.v gate/rtl/miss/dsy_mshr.v gold/formal/mutants/dsy_mshr_src_fv.sv --top dsy_mshr -G NUM_MSHRS=32
prep -flatten -top dsy_mshr
memory_map
opt -fast
setundef -anyseq
rename dsy_mshr dsy_mshr_gate
design -copy-from gold -as dsy_mshr_gold dsy_mshr_gold

# Every register becomes an output, so the miter compares the state as well
expose -dff dsy_mshr_gold dsy_mshr_gate
miter -equiv -flatten dsy_mshr_gold dsy_mshr_gate dsy_mshr_m11_miter
read_verilog -formal -sv -I gold/rtl/include gold/formal/mutants/dsy_mshr_m11_fv.sv
prep -top dsy_mshr_m11_fv

[files]
gold/rtl/include/dsy_params.vh gold/rtl/include/dsy_params.vh
gold/rtl/include/dsy_defs.vh gold/rtl/include/dsy_defs.vh
gold/rtl/common/dsy_fifo.v gold/rtl/common/dsy_fifo.v
gold/rtl/common/dsy_ram_1r1w.v gold/rtl/common/dsy_ram_1r1w.v
gold/rtl/miss/dsy_mshr_rr.v gold/rtl/miss/dsy_mshr_rr.v
gold/rtl/miss/dsy_mshr_fetch.v gold/rtl/miss/dsy_mshr_fetch.v
gold/rtl/miss/dsy_mshr_fill.v gold/rtl/miss/dsy_mshr_fill.v
gold/rtl/miss/dsy_mshr_answer.v gold/rtl/miss/dsy_mshr_answer.v
gold/rtl/miss/dsy_mshr.v gold/rtl/miss/dsy_mshr.v
gold/formal/mutants/dsy_mshr_src_fv.sv gold/formal/mutants/dsy_mshr_src_fv.sv
gold/formal/mutants/dsy_mshr_m11_fv.sv gold/formal/mutants/dsy_mshr_m11_fv.sv
gate/rtl/include/dsy_params.vh gate/rtl/include/dsy_params.vh
gate/rtl/include/dsy_defs.vh gate/rtl/include/dsy_defs.vh
gate/rtl/common/dsy_fifo.v gate/rtl/common/dsy_fifo.v
gate/rtl/common/dsy_ram_1r1w.v gate/rtl/common/dsy_ram_1r1w.v
gate/rtl/miss/dsy_mshr_rr.v gate/rtl/miss/dsy_mshr_rr.v
gate/rtl/miss/dsy_mshr_fetch.v gate/rtl/miss/dsy_mshr_fetch.v
gate/rtl/miss/dsy_mshr_fill.v gate/rtl/miss/dsy_mshr_fill.v
gate/rtl/miss/dsy_mshr_answer.v gate/rtl/miss/dsy_mshr_answer.v
gate/rtl/miss/dsy_mshr.v gate/rtl/miss/dsy_mshr.v
