# Slow-corner timing of the synthesized slice, before placement
foreach lib $::env(DSY_STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(DSY_STA_NETLIST)
link_design dsy_l2_slice
read_sdc $::env(DSY_ROOT)/syn/constraint.sdc

# Nothing buffers the synchronized reset before placement, so we time it as an ideal net, as
# the clock is before its tree: its release reaches every flop between 5% and 30% of the period
# after the clock, the hold that a driver keeps and the budget that a tile's reset input gets.
# Its tree is timed in the tiles.
set sta_recovery_removal_checks_enabled 1
set period [get_property [get_clocks core_clock] period]
set reset_net [lindex [get_nets -quiet {rst_sync_n u_reset_sync/rst_sync_n u_reset_sync.rst_sync_n}] 0]
if { $reset_net eq "" || [llength [set reset_driver [sta::net_driver_pins $reset_net]]] != 1 } {
  puts "no single driver of the synchronized reset rst_sync_n"
  exit 1
}
set_disable_timing [get_timing_edges -to $reset_driver]
set_input_delay -clock core_clock -max [expr { $period * 0.30 }] $reset_driver
set_input_delay -clock core_clock -min [expr { $period * 0.05 }] $reset_driver

set out $::env(DSY_STA_OUT)

# Cells and area by top-level unit
set unit_cells [dict create]
set unit_area [dict create]
set macro_count [dict create]
set lib_area [dict create]
foreach cell [get_cells -hierarchical *] {
  if { [get_property $cell is_hierarchical] } {
    continue
  }
  set name [get_full_name $cell]
  set parts [split $name /]
  if { [llength $parts] > 1 } {
    set unit [lindex $parts 0]
  } else {
    set unit "(top)"
  }
  set lib_cell [get_property $cell ref_name]
  if { ![dict exists $lib_area $lib_cell] } {
    dict set lib_area $lib_cell [get_property [lindex [get_lib_cells */$lib_cell] 0] area]
  }
  set area [dict get $lib_area $lib_cell]
  dict incr unit_cells $unit
  if { [dict exists $unit_area $unit] } {
    dict set unit_area $unit [expr { [dict get $unit_area $unit] + $area }]
  } else {
    dict set unit_area $unit $area
  }
  if { [string match fake* $lib_cell] } {
    dict incr macro_count $lib_cell
  }
}

set fh [open $out/units.rpt w]
puts $fh "unit cells area_um2"
foreach unit [lsort [dict keys $unit_cells]] {
  puts $fh [format "%s %d %.1f" $unit [dict get $unit_cells $unit] [dict get $unit_area $unit]]
}
puts $fh "end units"
puts $fh "macro count"
foreach macro [lsort [dict keys $macro_count]] {
  puts $fh [format "%s %d" $macro [dict get $macro_count $macro]]
}
puts $fh "end macros"
close $fh

# Slack summary; a check with no path leaves its line out
set fh [open $out/slack.rpt w]
foreach {name group check} {setup core_clock max recovery asynchronous max removal asynchronous min} {
  set worst [find_timing_paths -path_group $group -path_delay $check]
  if { [llength $worst] > 0 } {
    puts $fh [format "worst_%s_slack_ps %.1f" $name [get_property [lindex $worst 0] slack]]
  }
}
puts $fh [format "tns_ps %.1f" [expr { [sta::total_negative_slack_cmd max] * 1e12 }]]
puts $fh [format "failing_endpoints %d" [sta::endpoint_violation_count max]]
puts $fh "end slack"
close $fh

# Worst paths, one per endpoint, and the worst few in full
report_checks -path_delay max -path_group core_clock -group_path_count 20 -endpoint_path_count 1 \
  -format json > $out/paths.json
report_checks -path_delay max -path_group core_clock -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out/paths_full.rpt
report_checks -path_delay min_max -path_group asynchronous -fields {fanout cap slew} -digits 1 \
  >> $out/paths_full.rpt

# The three fair schedulers, for the loop of compare, grant and select
foreach sched {u_ingress/u_wfq u_hnq/u_wfq u_mem_sched/u_wfq} {
  set name [string map {/ .} $sched]
  report_checks -path_delay max -to [get_pins $sched/*/D] -format json > $out/sched_$name.json
}
