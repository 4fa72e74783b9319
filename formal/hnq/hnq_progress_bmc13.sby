# Bounded proof, depth 13 cycles from reset with a two-cycle pipeline: while any entry is
# ready an issue follows within six cycles, no wake-up is lost, a woken waiter of a port
# that stalls gives its wake-up back, and woken way waiters give their ways back in turn.
# One port may stall and the others keep response space. Data flops start at zero and the
# fair scheduler is replaced by a free choice.
[options]
mode bmc
depth 13

[engines]
abc bmc3

[script]
read_slang -I. -DHNQ_FV_PROGRESS dsy_fifo.v dsy_ram_1r1w.v dsy_wfq_any.sv dsy_hnq_wake.v dsy_hnq_xt.v dsy_hnq_count.v dsy_hnq_issue.v dsy_hnq.v dsy_hnq_fv.sv --top dsy_hnq_fv -G PIPE=2
prep -flatten -top dsy_hnq_fv
memory_map
opt -fast
opt_clean
async2sync
setundef -zero -init

[files]
../../rtl/common/dsy_fifo.v
../../rtl/common/dsy_ram_1r1w.v
../../rtl/front/dsy_hnq_wake.v
../../rtl/front/dsy_hnq_xt.v
../../rtl/front/dsy_hnq_count.v
../../rtl/front/dsy_hnq_issue.v
../../rtl/front/dsy_hnq.v
../../rtl/include/dsy_defs.vh
../../rtl/include/dsy_params.vh
dsy_wfq_any.sv
dsy_hnq_fv.sv
