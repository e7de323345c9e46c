# Rule check of the finished layout, read back from its DEF
foreach lef [concat $::env(TECH_LEF) $::env(SC_LEF) $::env(ADDITIONAL_LEFS)] {
  read_lef $lef
}
read_def $::env(RESULTS_DIR)/6_final.def

set drc_file $::env(REPORTS_DIR)/6_final_drc.rpt
file delete -force $drc_file $::env(REPORTS_DIR)/6_final_drc_count.rpt
drt::check_drc -output_file $drc_file

# The count file is written last, so a check that stopped early leaves none
set violations 0
if { [file exists $drc_file] } {
  set channel [open $drc_file r]
  foreach line [split [read $channel] "\n"] {
    if { [string match "violation type*" $line] } {
      incr violations
    }
  }
  close $channel
}
set channel [open $::env(REPORTS_DIR)/6_final_drc_count.rpt w]
puts $channel "final_drc $violations"
close $channel
