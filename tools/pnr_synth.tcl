# Synthesis of one unit for layout and the equivalence check
# Words: out_dir top sdc sources_file include_file parameters library...

lassign $argv out_dir top sdc sources_file include_file parameters
set libraries [lrange $argv 6 end]

proc read_words {path} {
  set handle [open $path r]
  set words [split [string trim [read $handle]] "\n"]
  close $handle
  return $words
}

foreach library $libraries {
  read_liberty $library
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

foreach folder [read_words $include_file] {
  read_rtl -include $folder
}
foreach parameter $parameters {
  read_rtl -parameter $parameter
}
read_rtl -top $top -ignore_assertions {*}[read_words $sources_file]
# Keep every RAM macro, also one whose outputs the logic never uses, so that the
# equivalence check finds each macro of the reference in the netlist
set_design_rules -same_polarity -keep_macros
set_thread_count 4
read_sdc $sdc

synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v
report_results

set handle [open $out_dir/$top.slack w]
puts $handle [worst_slack -max]
close $handle
