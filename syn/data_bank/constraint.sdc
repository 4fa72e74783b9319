# One data bank at 333 MHz; ASAP7 time unit is the picosecond
current_design dsy_data_bank

set clk_period 3000
create_clock -name core_clock -period $clk_period [get_ports clk]

# Ports get the slice's share of the period at each side, separately for setup and hold
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max [expr $clk_period * 0.30] -clock core_clock $inputs
set_input_delay -min [expr $clk_period * 0.05] -clock core_clock $inputs
set_output_delay -max [expr $clk_period * 0.30] -clock core_clock [all_outputs]
set_output_delay -min [expr $clk_period * 0.05] -clock core_clock [all_outputs]

set_false_path -from [get_ports rst_n]
