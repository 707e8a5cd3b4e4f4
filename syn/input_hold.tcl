# Input hold from the earliest register leaf, then the repair after the clock tree

# The SDC times the inputs from the ideal clock edge, so once the tree is built
# every input would need 150 to 500 ps of hold buffers to reach the registers,
# and the repair stops at its buffer budget with thousands of paths left. In
# the chip these inputs leave registers of the neighbouring units on the same
# tree, so we let them change no earlier than 50 ps (the SDC's minimum input
# delay) after our own earliest register leaf. Setup still counts from the
# ideal edge.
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
  error "input_hold.tcl: the unit has no register clock pin"
}

set timed_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk_i -min 50 -reference_pin $earliest_pin $timed_inputs
puts [format "input hold counts from %s (%.1f ps)" [get_full_name $earliest_pin] $earliest_arrival]

# Repair as the clock tree step would
repair_timing_helper
detailed_placement
check_placement -verbose
