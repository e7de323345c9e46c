# Worst slack per corner, port paths and unrouted nets of the final layout
set report_file [open $::env(REPORTS_DIR)/6_unit_checks.rpt w]

foreach corner $::env(CORNERS) {
  puts $report_file "corner $corner setup [worst_slack -max -corner $corner] hold [worst_slack -min -corner $corner]"
}

# Worst slack of the paths from data inputs and to outputs, "none" where a block has no such path
proc port_slack { corner delay from to } {
  if { $from ne "" } {
    set ends [find_timing_paths -from $from -path_delay $delay -corner $corner -group_path_count 1 -sort_by_slack]
  } else {
    set ends [find_timing_paths -to $to -path_delay $delay -corner $corner -group_path_count 1 -sort_by_slack]
  }
  set worst none
  foreach end $ends {
    set slack [get_property $end slack]
    if { $worst eq "none" || $slack < $worst } {
      set worst $slack
    }
  }
  return $worst
}

set data_inputs [all_inputs -no_clocks]
set outputs [all_outputs]
foreach corner $::env(CORNERS) {
  set input_setup [port_slack $corner max $data_inputs ""]
  set input_hold [port_slack $corner min $data_inputs ""]
  set output_setup [port_slack $corner max "" $outputs]
  set output_hold [port_slack $corner min "" $outputs]
  puts $report_file "ports $corner input setup $input_setup hold $input_hold output setup $output_setup hold $output_hold"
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
