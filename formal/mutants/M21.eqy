# M21: the write-back buffer and the maintenance engine read b_err only with
# b_valid, and b_valid resets low while b_err_q is loaded in every cycle out of
# reset, so the reset value of b_err_q is never seen. The proof compares every
# output of the scheduler, with b_err masked by b_valid as its consumers see it.

[gold]
read_verilog -I gold/rtl/include gold/rtl/miss/dsy_mem_sched.v
read_verilog -sv -I gold/rtl/include gold/formal/mutants/dsy_mem_sched_view.v
read_verilog -lib -I gold/rtl/include gold/rtl/common/dsy_fifo.v gold/rtl/common/dsy_ram_1r1w.v gold/rtl/front/dsy_wfq.v
prep -top dsy_mem_sched_view
flatten
opt_clean

[gate]
read_verilog -I gate/rtl/include gate/rtl/miss/dsy_mem_sched.v
read_verilog -sv -I gate/rtl/include gate/formal/mutants/dsy_mem_sched_view.v
read_verilog -lib -I gate/rtl/include gate/rtl/common/dsy_fifo.v gate/rtl/common/dsy_ram_1r1w.v gate/rtl/front/dsy_wfq.v
prep -top dsy_mem_sched_view
flatten
opt_clean

[match dsy_mem_sched_view]
gold-nomatch *b_err_q,*b_err_raw,u_sched.b_err
gate-nomatch *b_err_q,*b_err_raw,u_sched.b_err

# b_valid is compared as an output and also carried into the partition of b_err
[partition dsy_mem_sched_view]
amend b_valid

[strategy induction]
use sat
depth 3
