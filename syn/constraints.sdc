# Dormouse-TBR timing constraints, times in ps as in the ASAP7 libraries

set clock_period 3125
set input_delay_max 625
set input_delay_min 50
set output_delay_max 625
set output_delay_min -50

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Port delays. From the clock tree on they count from the unit's earliest
# register leaf (syn/port_timing.tcl).
set timed_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk_i -max $input_delay_max $timed_inputs
set_input_delay -clock clk_i -min $input_delay_min $timed_inputs
set_output_delay -clock clk_i -max $output_delay_max [all_outputs]
set_output_delay -clock clk_i -min $output_delay_min [all_outputs]

# The reset net reaches every register unbuffered until placement has repaired
# it, so only data pins are timed until then. The layout times rst_ni again
# from clock tree synthesis on (syn/time_resets.tcl).
set_false_path -from [get_ports rst_ni]
