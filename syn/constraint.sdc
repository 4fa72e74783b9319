# One clock at 333 MHz for the slice and every tile; ASAP7 time unit is the picosecond

set clk_period 3000
create_clock -name core_clock -period $clk_period [get_ports clk]

# Port delays as a share of the period, separate for setup and hold
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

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
set_input_delay -max [expr $clk_period * 0.30] -clock core_clock -reference_pin $reference $inputs
set_input_delay -min [expr $clk_period * 0.05] -clock core_clock -reference_pin $reference $inputs
set_output_delay -max [expr $clk_period * 0.30] -clock core_clock -reference_pin $reference [all_outputs]
set_output_delay -min [expr $clk_period * 0.05] -clock core_clock -reference_pin $reference [all_outputs]

# The asynchronous reset goes through the synchronizer, so only its release is timed
set_false_path -from [get_ports rst_n]
