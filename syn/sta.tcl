# Slow-corner timing of the synthesized slice, before placement
foreach lib $::env(DSY_STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(DSY_STA_NETLIST)
link_design dsy_l2_slice
read_sdc $::env(DSY_ROOT)/syn/constraint.sdc

# The reset tree is only built at placement, so we time data pins alone and leave
# recovery, removal and the synchronized reset's own fanout to the layout run
set sta_recovery_removal_checks_enabled 0
set_false_path -from [get_cells -quiet {u_reset_sync/* u_reset_sync.*}]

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

# Slack summary
set fh [open $out/slack.rpt w]
puts $fh [format "worst_setup_slack_ps %.1f" [expr { [sta::worst_slack_cmd max] * 1e12 }]]
puts $fh [format "tns_ps %.1f" [expr { [sta::total_negative_slack_cmd max] * 1e12 }]]
puts $fh [format "failing_endpoints %d" [sta::endpoint_violation_count max]]
puts $fh "end slack"
close $fh

# Worst paths, one per endpoint, and the worst few in full
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format json > $out/paths.json
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out/paths_full.rpt

# The three fair schedulers, for the loop of compare, grant and select
foreach sched {u_ingress/u_wfq u_hnq/u_wfq u_mem_sched/u_wfq} {
  set name [string map {/ .} $sched]
  report_checks -path_delay max -to [get_pins $sched/*/D] -format json > $out/sched_$name.json
}
