# One data bank at 333 MHz; ASAP7 time unit is the picosecond
current_design dsy_data_bank

set clk_period 3000
create_clock -name core_clock -period $clk_period [get_ports clk]

# Ports get the slice's share of the period at each side, separately for setup and hold
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

# The neighbouring units' registers hang off the same clock tree as ours, so port delays
# are taken from the clock's arrival at one of our registers rather than at the clock
# port. Taken from the port, every input would need the whole insertion delay in hold
# buffers (about 290 ps at the slow corner in the data bank).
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

set_false_path -from [get_ports rst_n]
