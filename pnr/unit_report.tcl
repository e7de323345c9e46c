# Worst slack per corner and unrouted nets of the final layout
set report_file [open $::env(REPORTS_DIR)/6_unit_checks.rpt w]

foreach corner $::env(CORNERS) {
  puts $report_file "corner $corner setup [worst_slack -max -corner $corner] hold [worst_slack -min -corner $corner]"
}

# A net with two or more pins and no wire is unrouted
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] eq "POWER" || [$net getSigType] eq "GROUND" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
    puts $report_file "unrouted_net [$net getName]"
  }
}
puts $report_file "nets $signal_nets unrouted $unrouted"
close $report_file
