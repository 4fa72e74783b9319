# M27: a burst-table entry is read only while it is in use, between bt_head_q
# and bt_tail_q, and every entry clears its cut flag when an AW takes it, so
# the reset value of bt_cut_q never reaches B. That invariant spans the pointers,
# the cut flags and every register they feed, so those stay in one partition and
# PDR proves it. The rest of the port is matched as usual and proved by induction.

[gold]
read_verilog -I gold/rtl/include gold/rtl/port/dsy_axi_wr.v
read_verilog -lib -I gold/rtl/include gold/rtl/common/dsy_fifo.v gold/rtl/port/dsy_axi_burst_check.v
prep -top dsy_axi_wr

[gate]
read_verilog -I gate/rtl/include gate/rtl/port/dsy_axi_wr.v
read_verilog -lib -I gate/rtl/include gate/rtl/common/dsy_fifo.v gate/rtl/port/dsy_axi_burst_check.v
prep -top dsy_axi_wr

[match dsy_axi_wr]
gold-nomatch bt_cut_q,b_ready_head,b_load
gate-nomatch bt_cut_q,b_ready_head,b_load

[partition dsy_axi_wr]
merge bt_head_q,bt_tail_q,bt_used_q,b_valid_q,b_id_q,b_err_q,s_awready

[strategy induction]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
