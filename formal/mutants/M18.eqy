# M18: hnq_ev_wbd_valid_q is read through line_wb only by an entry parked on
# WAIT_WB and by a send-back on WAIT_WB. Every parked reason and the send-back
# reason reset to WAIT_NONE, and the event register is loaded in the first cycle
# out of reset, so its reset value is never used.
#
# The queue is proved at a depth of eight entries, because the full queue has
# too many partitions for the CI time. The mutated register is one per queue
# and every entry reads it through the same generate block, so the depth does
# not change the argument.

[gold]
read_verilog -I gold/rtl/include gold/rtl/front/dsy_hnq.v
chparam -set HNQ_DEPTH 8 dsy_hnq
read_verilog -lib -I gold/rtl/include gold/rtl/front/dsy_hnq_wake.v gold/rtl/front/dsy_hnq_xt.v gold/rtl/front/dsy_hnq_count.v gold/rtl/front/dsy_hnq_issue.v gold/rtl/front/dsy_wfq.v gold/rtl/common/dsy_ram_1r1w.v
prep -top dsy_hnq

[gate]
read_verilog -I gate/rtl/include gate/rtl/front/dsy_hnq.v
chparam -set HNQ_DEPTH 8 dsy_hnq
read_verilog -lib -I gate/rtl/include gate/rtl/front/dsy_hnq_wake.v gate/rtl/front/dsy_hnq_xt.v gate/rtl/front/dsy_hnq_count.v gate/rtl/front/dsy_hnq_issue.v gate/rtl/front/dsy_wfq.v gate/rtl/common/dsy_ram_1r1w.v
prep -top dsy_hnq

# The reason registers stay in the partitions that read the event, so the
# induction sees them leave reset with it
[match dsy_hnq]
gold-nomatch hnq_ev_wbd_valid_q,*line_wb,*park_event,*sback_ready,hnq_reason_q*,hnq_cm_reason_q
gate-nomatch hnq_ev_wbd_valid_q,*line_wb,*park_event,*sback_ready,hnq_reason_q*,hnq_cm_reason_q

[strategy induction]
use sat
depth 3
