# Slow-corner timing of one synthesized unit, before placement, as make synth times the slice
foreach lib $::env(DSY_STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(DSY_STA_NETLIST)
link_design $::env(DSY_STA_TOP)
read_sdc $::env(DSY_STA_SDC)

# The reset input has no driver here, so its net is ideal, and its release is timed at every
# flop between 5% and 30% of the period after the clock as make synth times the synchronized
# reset. The tile's own run times it with its tree and no hold credit.
set sta_recovery_removal_checks_enabled 1
set period [get_property [get_clocks core_clock] period]
set_input_delay -clock core_clock -min [expr { $period * 0.05 }] [get_ports rst_n]

# Worst slack of each check; a check with no path fails
set failed 0
foreach {name group check} {setup core_clock max recovery asynchronous max removal asynchronous min} {
  set worst [find_timing_paths -path_group $group -path_delay $check]
  if { [llength $worst] == 0 } {
    puts "worst $name slack: no path"
    set failed 1
    continue
  }
  set slack [get_property [lindex $worst 0] slack]
  puts [format "worst %s slack %.1f ps" $name $slack]
  if { $slack < 0 } {
    set failed 1
  }
}
puts [format "%d failing endpoints (setup and recovery)" [sta::endpoint_violation_count max]]

report_checks -path_delay max -path_group core_clock -group_path_count 10 -endpoint_path_count 1 \
  -format end
report_checks -path_delay max -path_group core_clock -fields {fanout cap slew} -digits 1
report_checks -path_delay min_max -path_group asynchronous -fields {fanout cap slew} -digits 1
exit $failed
