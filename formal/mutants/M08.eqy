# M08: in the default build every partition index is below NUM_PARTS, so both
# generate conditions hold for every partition and elaborate to the same logic.
# Smaller builds are not covered by this proof. There the mutant also builds the
# credit logic of partition NUM_PARTS, whose queue quota the registers tie to
# zero, and the ports answer that partition's requests as malformed.

[gold]
read_verilog -I gold/rtl/include gold/rtl/front/dsy_ingress.v
read_verilog -lib -I gold/rtl/include gold/rtl/front/dsy_wfq.v
prep -top dsy_ingress

[gate]
read_verilog -I gate/rtl/include gate/rtl/front/dsy_ingress.v
read_verilog -lib -I gate/rtl/include gate/rtl/front/dsy_wfq.v
prep -top dsy_ingress

# Every matched signal goes into one partition, because the two netlists are
# the same and one solver call is much faster than thousands
[collect dsy_ingress]
group *

[strategy induction]
use sat
depth 2
