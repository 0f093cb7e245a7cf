# Core clock of one unit synthesized alone, times in ps for ASAP7
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Unit ports at the same budget as the top's
set unit_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -clock clk -max 1200 $unit_inputs
set_input_delay -clock clk -min 100 $unit_inputs
set_output_delay -clock clk -max 1200 [all_outputs]
set_output_delay -clock clk -min 100 [all_outputs]

set_false_path -from [get_ports rst_ni]
