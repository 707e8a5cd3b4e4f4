# Worst setup and hold slack at each corner, in ps
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set slack [expr {[sta::worst_slack_scene $scene $min_max] * 1e12}]
    puts $report [format "slack %s %s %.1f" $corner $check $slack]
  }
}

# Leaves of each corner's tree, for the top's clock tree
foreach corner $::env(CORNERS) {
  report_clock_latency -scenes $corner -digits 1
}

# Nets left without wires
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $signal_nets"
puts $report "unrouted $unrouted"
close $report
