# Synthesis of one block at the slow corner with gatesyn
# Words: out_dir top sdc sources_file include_file library...

lassign $argv out_dir top sdc sources_file include_file
set libraries [lrange $argv 5 end]

proc read_words {path} {
  set handle [open $path r]
  set words [split [string trim [read $handle]] "\n"]
  close $handle
  return $words
}

# Standard cells first, since the first library sets the units
foreach library $libraries {
  read_liberty $library
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

foreach folder [read_words $include_file] {
  read_rtl -include $folder
}
read_rtl -top $top -ignore_assertions {*}[read_words $sources_file]
set_design_rules -same_polarity
set_thread_count [expr {max(1, [llength [glob -nocomplain /sys/devices/system/cpu/cpu\[0-9\]*]])}]
read_sdc $sdc

synthesize
write_netlist $out_dir/$top.v
report_results

# Worst endpoints and the three worst paths in full, into the log
report_checks -path_count 300 -format end
report_checks -path_count 3

set slack [worst_slack -max]
set handle [open $out_dir/$top.slack w]
puts $handle $slack
close $handle
