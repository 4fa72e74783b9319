# M23: wfq_lut_weight_q is read only when wfq_lut_valid_q is set, and that flag
# resets low and is set by the same edge that first loads the weight, so the
# reset value of the weight never reaches a requester.

[gold]
read_verilog -I gold/rtl/include gold/rtl/front/dsy_wfq.v
prep -top dsy_wfq

[gate]
read_verilog -I gate/rtl/include gate/rtl/front/dsy_wfq.v
prep -top dsy_wfq

# The valid flag and each requester's update strobe stay in the partition of
# the weight, so the induction sees the flag gate every read of the weight
[match dsy_wfq]
gold-nomatch wfq_lut_weight_q,wfq_lut_valid_q,*.update
gate-nomatch wfq_lut_weight_q,wfq_lut_valid_q,*.update

[strategy induction]
use sat
depth 3
