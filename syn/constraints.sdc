# Dormouse-TBR timing constraints, times in ps as in the ASAP7 libraries

set clock_period 3125
set input_delay_max 625
set input_delay_min 50
set output_delay_max 625
set output_delay_min -50

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Port delays
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -clock clk_i -max $input_delay_max $data_inputs
set_input_delay -clock clk_i -min $input_delay_min $data_inputs
set_output_delay -clock clk_i -max $output_delay_max [all_outputs]
set_output_delay -clock clk_i -min $output_delay_min [all_outputs]

# rst_ni is asynchronous and is released through the reset synchronizer, so
# its port is not timed against the clock.
set_false_path -from [get_ports rst_ni]
