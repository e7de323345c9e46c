# Rule check of the finished layout, read back from its DEF, one window at a time
foreach lef [concat $::env(TECH_LEF) $::env(SC_LEF) $::env(ADDITIONAL_LEFS)] {
  read_lef $lef
}
read_def $::env(RESULTS_DIR)/6_final.def

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set window [expr { round($::env(FINAL_DRC_WINDOW) * $dbu) }]

# The checker works in tiles of 7 GCells and loads the shapes up to 2 um beyond each tile. Where
# that load edge cuts a net, it reports end-of-line, notch and corner faults that are not in the
# layout, on lines that move with the GCell grid. Each window is therefore checked as one tile that
# reaches 5 um beyond the window, which puts its load edge well outside, and the next tiles start
# far enough away that the checker skips them.
set margin [expr { round(5.0 * $dbu) }]
set grid [$block getGCellGrid]

proc parse_report { path } {
  set records {}
  set record {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    if { [string match "violation type*" $line] } {
      if { $record ne {} } {
        lappend records $record
      }
      set record [list $line]
    } elseif { $record ne {} && $line ne "" } {
      lappend record $line
    }
  }
  close $channel
  if { $record ne {} } {
    lappend records $record
  }
  return $records
}

# Lower left corner of a fault in um; a fault counts in the window that holds this corner
proc fault_corner { record } {
  foreach line $record {
    if { [regexp {bbox = \(\s*(-?[\d.]+),\s*(-?[\d.]+)\)} $line -> x y] } {
      return [list $x $y]
    }
  }
  error "no bbox in the fault record: [join $record { | }]"
}

set window_dir $::env(REPORTS_DIR)/6_final_drc_windows
set drc_file $::env(REPORTS_DIR)/6_final_drc.rpt
set count_file $::env(REPORTS_DIR)/6_final_drc_count.rpt
file delete -force $window_dir $drc_file $count_file
file mkdir $window_dir

# Windows
set columns [expr { max(1, int(ceil(double([$die dx]) / $window))) }]
set rows [expr { max(1, int(ceil(double([$die dy]) / $window))) }]
set width [expr { int(ceil(double([$die dx]) / $columns)) }]
set height [expr { int(ceil(double([$die dy]) / $rows)) }]
puts "final DRC check in $columns x $rows windows of [expr { double($width) / $dbu }] x [expr { double($height) / $dbu }] um"

set faults {}
for { set row 0 } { $row < $rows } { incr row } {
  for { set column 0 } { $column < $columns } { incr column } {
    set x0 [expr { [$die xMin] + $column * $width }]
    set y0 [expr { [$die yMin] + $row * $height }]
    set x1 [expr { min($x0 + $width, [$die xMax]) }]
    set y1 [expr { min($y0 + $height, [$die yMax]) }]

    # One GCell grid whose tile holds the window and its margin, lined up so that no other tile
    # comes within the checker's reach of the window
    set step_x [expr { int(ceil(double($x1 - $x0 + 2 * $margin) / 7)) }]
    set step_y [expr { int(ceil(double($y1 - $y0 + 2 * $margin) / 7)) }]
    set tiles_left [expr { int(ceil(double($x0 - $margin - [$die xMin]) / (7 * $step_x))) }]
    set tiles_below [expr { int(ceil(double($y0 - $margin - [$die yMin]) / (7 * $step_y))) }]
    set origin_x [expr { $x0 - $margin - $tiles_left * 7 * $step_x }]
    set origin_y [expr { $y0 - $margin - $tiles_below * 7 * $step_y }]
    $grid resetGrid
    $grid addGridPatternX $origin_x [expr { int(ceil(double([$die xMax] - $origin_x) / $step_x)) + 7 }] $step_x
    $grid addGridPatternY $origin_y [expr { int(ceil(double([$die yMax] - $origin_y) / $step_y)) + 7 }] $step_y

    # Windows on the die's edge reach past it, for faults on shapes that stick out
    set box_x0 [expr { $column == 0 ? $x0 - $margin / 5 : $x0 }]
    set box_y0 [expr { $row == 0 ? $y0 - $margin / 5 : $y0 }]
    set box_x1 [expr { $column == $columns - 1 ? $x1 + $margin / 5 : $x1 }]
    set box_y1 [expr { $row == $rows - 1 ? $y1 + $margin / 5 : $y1 }]
    set window_file $window_dir/${column}_${row}.rpt
    set start [clock seconds]
    drt::check_drc -box [list $box_x0 $box_y0 $box_x1 $box_y1] -output_file $window_file -marker_name DRC_${column}_${row}

    # A window that the checker finished writes a report, possibly empty
    if { ![file exists $window_file] } {
      error "the check of window $column $row wrote no report"
    }
    set owned 0
    foreach record [parse_report $window_file] {
      lassign [fault_corner $record] x y
      set x [expr { round($x * $dbu) - [$die xMin] }]
      set y [expr { round($y * $dbu) - [$die yMin] }]
      set owner_column [expr { min($columns - 1, max(0, $x >= 0 ? $x / $width : -1)) }]
      set owner_row [expr { min($rows - 1, max(0, $y >= 0 ? $y / $height : -1)) }]
      if { $owner_column == $column && $owner_row == $row } {
        lappend faults $record
        incr owned
      }
    }
    puts "window $column $row: $owned faults, [expr { [clock seconds] - $start }] s"
  }
}

set channel [open $drc_file w]
foreach record $faults {
  puts $channel [join $record "\n"]
}
close $channel

# The count file is written last, so a check that stopped early leaves none
set channel [open $count_file w]
puts $channel "final_drc [llength $faults]"
close $channel
