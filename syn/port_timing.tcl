# Port delays from the earliest register leaf, then the repair after the clock tree

# In the chip the top's clock tree brings the earliest register leaf of every
# unit to one latency, so once our own tree is built the ports are timed from
# our earliest leaf and not from the edge at clk_i. The values are those of
# constraints.sdc, which hold with ideal clocks. Inputs may change 50 ps after
# the leaf and outputs hold until 50 ps after it, so no skew is left for the
# top's tree between the units' earliest leaves.
set input_delay_max 625
set input_delay_min 50
set output_delay_max 625
set output_delay_min -50

# Earliest leaf
set earliest_pin ""
set earliest_arrival 1e30
foreach pin [all_registers -clock_pins] {
  set instance [sta::sta_to_db_inst [get_property $pin instance]]
  if {[[$instance getMaster] isBlock]} {
    continue
  }
  set arrival [get_property $pin arrival_min]
  if {$arrival < $earliest_arrival} {
    set earliest_pin $pin
    set earliest_arrival $arrival
  }
}
if {$earliest_pin eq ""} {
  error "port_timing.tcl: the unit has no register clock pin"
}
puts [format "ports count from %s (%.1f ps)" [get_full_name $earliest_pin] $earliest_arrival]

# The timer keeps a reference pin per delay, so the setup delays are moved as
# well as the hold delays
set timed_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk_i -max $input_delay_max -reference_pin $earliest_pin $timed_inputs
set_input_delay -clock clk_i -min $input_delay_min -reference_pin $earliest_pin $timed_inputs
set_output_delay -clock clk_i -max $output_delay_max -reference_pin $earliest_pin [all_outputs]
set_output_delay -clock clk_i -min $output_delay_min -reference_pin $earliest_pin [all_outputs]

# Repair as the clock tree step would
repair_timing_helper
detailed_placement
check_placement -verbose
