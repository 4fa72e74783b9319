# Slow-corner timing of one synthesized unit, before placement, as make synth times the slice
foreach lib $::env(DSY_STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(DSY_STA_NETLIST)
link_design $::env(DSY_STA_TOP)
read_sdc $::env(DSY_STA_SDC)
set sta_recovery_removal_checks_enabled 0

set wns [expr { [sta::worst_slack_cmd max] * 1e12 }]
puts [format "worst setup slack %.1f ps, %d failing endpoints" $wns [sta::endpoint_violation_count max]]
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end
report_checks -path_delay max -fields {fanout cap slew} -digits 1
if { $wns < 0 } {
  exit 1
}
