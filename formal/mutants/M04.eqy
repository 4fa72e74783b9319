# M04: err_pend_addr_q is read only in the cycle after both bursts were bad, and
# both versions load it in that case, so the extra loads of the mutant are never seen.
# The register reaches no output but err_addr, so the other outputs are made internal
# and dropped in both designs to keep the proof small.

[gold]
read_verilog -I gold/rtl/include gold/rtl/port/dsy_axi_port.v
read_verilog -lib -I gold/rtl/include gold/rtl/port/dsy_axi_wr.v gold/rtl/port/dsy_axi_rd.v
prep -top dsy_axi_port
delete -port dsy_axi_port/o:* dsy_axi_port/err_valid dsy_axi_port/err_addr %u %d
opt_clean

[gate]
read_verilog -I gate/rtl/include gate/rtl/port/dsy_axi_port.v
read_verilog -lib -I gate/rtl/include gate/rtl/port/dsy_axi_wr.v gate/rtl/port/dsy_axi_rd.v
prep -top dsy_axi_port
delete -port dsy_axi_port/o:* dsy_axi_port/err_valid dsy_axi_port/err_addr %u %d
opt_clean

# The mutated register differs by design, and its load condition must stay in the
# same partition for the induction to see it, so neither is a match point
[match dsy_axi_port]
gold-nomatch err_pend_addr_q
gate-nomatch err_pend_addr_q
gold-nomatch err_pend_q
gate-nomatch err_pend_q

[strategy induction]
use sat
depth 3
