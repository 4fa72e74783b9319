# M24: wd_half_q selects the half of the W beat on the data outputs, and the
# scheduler takes that beat only in the cycle after it raised wd_rd_valid, which
# also loads wd_half_q. So the reset value of wd_half_q is never taken. The
# proof compares every output of the buffer, with the beat masked to the cycles
# in which the scheduler takes it.

[gold]
read_verilog -I gold/rtl/include gold/rtl/miss/dsy_wbb.v
read_verilog -sv -I gold/rtl/include gold/formal/mutants/dsy_wbb_view.v
read_verilog -lib -I gold/rtl/include gold/rtl/common/dsy_ram_1r1w.v
prep -top dsy_wbb_view
flatten
opt_clean

[gate]
read_verilog -I gate/rtl/include gate/rtl/miss/dsy_wbb.v
read_verilog -sv -I gate/rtl/include gate/formal/mutants/dsy_wbb_view.v
read_verilog -lib -I gate/rtl/include gate/rtl/common/dsy_ram_1r1w.v
prep -top dsy_wbb_view
flatten
opt_clean

# The view's own register and the raw beat stay in the partition of wd_half_q
[match dsy_wbb_view]
gold-nomatch *wd_half_q,view_beat_q,*_raw,u_wbb.wd_data,u_wbb.wd_strb,u_wbb.wd_poison,*beat_low,*beat_high,*beat_strb,*beat_word_strobed,*beat_poison
gate-nomatch *wd_half_q,view_beat_q,*_raw,u_wbb.wd_data,u_wbb.wd_strb,u_wbb.wd_poison,*beat_low,*beat_high,*beat_strb,*beat_word_strobed,*beat_poison

[strategy induction]
use sat
depth 3
