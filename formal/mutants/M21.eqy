# M21: the write-back buffer and the maintenance engine read b_err only with
# b_valid, and b_valid resets low while b_err_q is loaded in every cycle out of
# reset, so the reset value of b_err_q is never seen. The fan-out cone of b_err_q
# holds no output but b_err (select b_err_q %coe), so the other outputs are
# dropped in both designs, and b_err is compared masked by b_valid.

[gold]
read_verilog -I gold/rtl/include gold/rtl/miss/dsy_mem_sched.v
read_verilog -sv -I gold/rtl/include gold/formal/mutants/dsy_mem_sched_view.v
read_verilog -lib -I gold/rtl/include gold/rtl/common/dsy_fifo.v gold/rtl/common/dsy_ram_1r1w.v gold/rtl/front/dsy_wfq.v
prep -top dsy_mem_sched_view
flatten
delete -port dsy_mem_sched_view/o:* dsy_mem_sched_view/b_err %d
opt_clean

[gate]
read_verilog -I gate/rtl/include gate/rtl/miss/dsy_mem_sched.v
read_verilog -sv -I gate/rtl/include gate/formal/mutants/dsy_mem_sched_view.v
read_verilog -lib -I gate/rtl/include gate/rtl/common/dsy_fifo.v gate/rtl/common/dsy_ram_1r1w.v gate/rtl/front/dsy_wfq.v
prep -top dsy_mem_sched_view
flatten
delete -port dsy_mem_sched_view/o:* dsy_mem_sched_view/b_err %d
opt_clean

# The valid register stays in the partition of b_err
[match dsy_mem_sched_view]
gold-nomatch *b_err_q,*b_err_raw,u_sched.b_err,b_valid,u_sched.b_valid,*b_valid_q
gate-nomatch *b_err_q,*b_err_raw,u_sched.b_err,b_valid,u_sched.b_valid,*b_valid_q

[strategy induction]
use sat
depth 3
