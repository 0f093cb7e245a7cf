# Core clock 333.33 MHz, times in ps for ASAP7
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk_i]
# Hold needs only a small margin once the clock tree is propagated; the full
# setup margin on hold made repair run out of buffers at the fast corner.
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Every port but the clock has a maximum and a minimum delay
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max 1200 $data_inputs
set_input_delay -clock clk -min 100 $data_inputs
set_output_delay -clock clk -max 1200 [all_outputs]
set_output_delay -clock clk -min 100 [all_outputs]

# The reset and the driver faults are asynchronous and pass through synchronizers
set_false_path -from [get_ports {rst_ni drv_fault_i*}]
