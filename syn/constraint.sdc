# One clock at 333 MHz for the slice and every tile; ASAP7 time unit is the picosecond

set clk_period 3000
create_clock -name core_clock -period $clk_period [get_ports clk]

# The slice's own external reset reaches only the synchronizer's clear pins, and a
# tile's reset input is the synchronizer's output, a register on this clock
set slice_top [expr { [llength [get_cells -quiet {u_reset_sync u_reset_sync/* u_reset_sync.*}]] > 0 }]
if { $slice_top } {
  set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
} else {
  set inputs [delete_from_list [all_inputs] [get_ports clk]]
}

# The blocks around the slice are clocked from the same balanced tree as its own
# registers, so port delays are taken from the clock's arrival at one of our registers.
# Taken from the clock port, every input would need the whole insertion delay in hold
# buffers, which gave thousands of hold violations at the clock tree step.
foreach pin [all_registers -edge_triggered -clock_pins] {
  if { ![string match fake* [get_property [get_cells -of_objects $pin] ref_name]] } {
    set reference $pin
    break
  }
}

# Setup: 30% of the period for the logic on either side of a port. Hold: a driver
# keeps its outputs for 5% of the period after its clock, and a receiver counts on
# all but 50 ps of that, which are left for the clock skew between two tiles.
set output_hold [expr $clk_period * 0.05]
set tile_skew 50
set_input_delay -max [expr $clk_period * 0.30] -clock core_clock -reference_pin $reference $inputs
set_input_delay -min [expr $output_hold - $tile_skew] -clock core_clock -reference_pin $reference $inputs
set_output_delay -max [expr $clk_period * 0.30] -clock core_clock -reference_pin $reference [all_outputs]
set_output_delay -min [expr -$output_hold] -clock core_clock -reference_pin $reference [all_outputs]

# Only the assertion of the external reset is asynchronous. Its release is taken
# up by the synchronizer, whose output is timed with recovery and removal.
if { $slice_top } {
  set_false_path -from [get_ports rst_n]
}
