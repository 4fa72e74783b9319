# M27: a burst-table entry is read only while it is in use, between bt_head_q
# and bt_tail_q, and every entry clears its cut flag when an AW takes it, so
# the reset value of bt_cut_q never reaches B. The proof needs that invariant
# over the pointers, so it runs PDR rather than k-induction.

[gold]
read_verilog -I gold/rtl/include gold/rtl/port/dsy_axi_wr.v
read_verilog -lib -I gold/rtl/include gold/rtl/common/dsy_fifo.v gold/rtl/port/dsy_axi_burst_check.v
prep -top dsy_axi_wr

[gate]
read_verilog -I gate/rtl/include gate/rtl/port/dsy_axi_wr.v
read_verilog -lib -I gate/rtl/include gate/rtl/common/dsy_fifo.v gate/rtl/port/dsy_axi_burst_check.v
prep -top dsy_axi_wr

# The pointers and the head's ready term stay in the partition of the cut flags
[match dsy_axi_wr]
gold-nomatch bt_cut_q,bt_head_q,bt_tail_q,bt_used_q,b_ready_head,b_load,bt_full,awready,aw_fire
gate-nomatch bt_cut_q,bt_head_q,bt_tail_q,bt_used_q,b_ready_head,b_load,bt_full,awready,aw_fire

[strategy pdr]
use sby
engine abc pdr
