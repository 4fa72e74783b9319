# Timing and size of one flow step at both corners, read by scripts/pnr_report.py
source $::env(SCRIPTS_DIR)/load.tcl
set step $::env(DSY_PNR_STEP)
load_design $step.odb $step.sdc

# Parasitics as the step has them
if { [string match 2_* $step] } {
  set parasitics none
} elseif { [string match 3_* $step] } {
  estimate_parasitics -placement
  set parasitics placement
} elseif { [string match 4_* $step] || [string match 5_1_* $step] } {
  set_propagated_clock [all_clocks]
  estimate_parasitics -placement
  set parasitics placement
} elseif { [file exists $::env(RESULTS_DIR)/6_final.spef] } {
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set parasitics extracted
} else {
  set_propagated_clock [all_clocks]
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  set parasitics extracted
}

set out [open $::env(DSY_PNR_OUT) w]
puts $out "step $step"
puts $out "parasitics $parasitics"

# Cells, macros and area
set cells 0
set macros 0
set macro_area 0.0
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  } elseif { [$master isCore] && ![$master isFiller] && [$master getType] ne "CORE_WELLTAP" } {
    incr cells
  }
}
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "macro_area_um2 %.1f" $macro_area]
set core [$block getCoreArea]
puts $out [format "core_area_um2 %.1f" [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]]
puts $out "design_area [sta::format_area [rsz::design_area] 0] [expr { round(100.0 * [rsz::utilization]) }]"

# Slack and negative slack by corner, in picoseconds
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set ws [sta::worst_slack_scene [sta::find_scene $corner] $check]
    set tns [sta::total_negative_slack_scene_cmd [sta::find_scene $corner] $check]
    puts $out [format "slack %s %s %.1f %.1f" $corner $check [expr { $ws * 1e12 }] [expr { $tns * 1e12 }]]
  }
}

# Recovery and removal alone; a check with no path leaves its line out
foreach corner $::env(CORNERS) {
  foreach {name check} {recovery max removal min} {
    set worst [find_timing_paths -path_group asynchronous -path_delay $check -scenes $corner]
    if { [llength $worst] > 0 } {
      puts $out [format "async %s %s %.1f" $corner $name [get_property [lindex $worst 0] slack]]
    }
  }
}
puts $out "end summary"
close $out

foreach corner $::env(CORNERS) {
  report_checks -path_delay max -path_group core_clock -scenes $corner -fields {slew cap fanout} \
    -digits 1 >> $::env(DSY_PNR_OUT)
  report_checks -path_delay min -path_group core_clock -scenes $corner -digits 1 >> $::env(DSY_PNR_OUT)
  report_checks -path_delay min_max -path_group asynchronous -scenes $corner -digits 1 \
    >> $::env(DSY_PNR_OUT)
}
