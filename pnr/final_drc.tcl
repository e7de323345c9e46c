# Rule check of the finished layout, read back from its DEF, one window at a time
foreach lef [concat $::env(TECH_LEF) $::env(SC_LEF) $::env(ADDITIONAL_LEFS)] {
  read_lef $lef
}
read_def $::env(RESULTS_DIR)/6_final.def

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set grid [$block getGCellGrid]
set window [expr { round($::env(FINAL_DRC_WINDOW) * $dbu) }]

# The checker works in tiles of 7 GCells and loads the shapes up to 2 um beyond each tile. Where that
# load edge cuts a net it reports faults that the layout does not have, while the tile that holds the
# spot checks it in full. So each window is checked on 16 um tiles, and a fault counts only if a second
# check on tiles moved by half a tile finds it too. One tile per window would be far slower.
set tile_step [expr { round(16.0 * $dbu / 7) }]
set tile [expr { 7 * $tile_step }]

proc use_tiles { shift } {
  global grid die tile_step
  set origin_x [expr { [$die xMin] - $shift }]
  set origin_y [expr { [$die yMin] - $shift }]
  $grid resetGrid
  $grid addGridPatternX $origin_x [expr { ([$die xMax] - $origin_x) / $tile_step + 1 }] $tile_step
  $grid addGridPatternY $origin_y [expr { ([$die yMax] - $origin_y) / $tile_step + 1 }] $tile_step
}

# Faults of one check, each a list of report lines
proc check { box file } {
  drt::check_drc -box $box -output_file $file
  if { ![file exists $file] } {
    error "the check of $box wrote no report"
  }
  set records {}
  set record {}
  set channel [open $file r]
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

# Layer and box of a fault, in database units
proc fault_box { record } {
  global dbu
  foreach line $record {
    if { [regexp {bbox = \(\s*(-?[\d.]+),\s*(-?[\d.]+)\) - \(\s*(-?[\d.]+),\s*(-?[\d.]+)\) on Layer (\S+)} $line -> x0 y0 x1 y1 layer] } {
      return [list $layer [expr { round($x0 * $dbu) }] [expr { round($y0 * $dbu) }] \
        [expr { round($x1 * $dbu) }] [expr { round($y1 * $dbu) }]]
    }
  }
  error "no bbox in the fault record: [join $record { | }]"
}

proc fault_sources { record } {
  foreach line $record {
    if { [string match "*srcs:*" $line] } {
      return [string trim $line]
    }
  }
  return ""
}

# Same kind, layer and nets, with boxes that meet
proc same_fault { first second } {
  if { [lindex $first 0] ne [lindex $second 0] || [fault_sources $first] ne [fault_sources $second] } {
    return 0
  }
  lassign [fault_box $first] layer_a ax0 ay0 ax1 ay1
  lassign [fault_box $second] layer_b bx0 by0 bx1 by1
  return [expr { $layer_a eq $layer_b && $ax0 <= $bx1 && $bx0 <= $ax1 && $ay0 <= $by1 && $by0 <= $ay1 }]
}

set window_dir $::env(REPORTS_DIR)/6_final_drc_windows
set drc_file $::env(REPORTS_DIR)/6_final_drc.rpt
set dismissed_file $::env(REPORTS_DIR)/6_final_drc_dismissed.rpt
set count_file $::env(REPORTS_DIR)/6_final_drc_count.rpt
file delete -force $window_dir $drc_file $dismissed_file $count_file
file mkdir $window_dir

# Windows
set columns [expr { max(1, int(ceil(double([$die dx]) / $window))) }]
set rows [expr { max(1, int(ceil(double([$die dy]) / $window))) }]
set width [expr { int(ceil(double([$die dx]) / $columns)) }]
set height [expr { int(ceil(double([$die dy]) / $rows)) }]
set reach [expr { round(1.0 * $dbu) }]
puts "final DRC check in $columns x $rows windows of [expr { double($width) / $dbu }] x [expr { double($height) / $dbu }] um"

set faults {}
set dismissed {}
for { set row 0 } { $row < $rows } { incr row } {
  for { set column 0 } { $column < $columns } { incr column } {
    set start [clock seconds]
    set x0 [expr { [$die xMin] + $column * $width }]
    set y0 [expr { [$die yMin] + $row * $height }]
    set x1 [expr { min($x0 + $width, [$die xMax]) }]
    set y1 [expr { min($y0 + $height, [$die yMax]) }]

    # Windows on the die's edge reach past it, for faults on shapes that stick out
    set box [list \
      [expr { $column == 0 ? $x0 - $reach : $x0 }] [expr { $row == 0 ? $y0 - $reach : $y0 }] \
      [expr { $column == $columns - 1 ? $x1 + $reach : $x1 }] [expr { $row == $rows - 1 ? $y1 + $reach : $y1 }]]

    # A fault counts in the window that holds the lower left corner of its box
    use_tiles 0
    set found {}
    foreach record [check $box $window_dir/${column}_${row}.rpt] {
      lassign [fault_box $record] layer x y
      set x [expr { $x - [$die xMin] }]
      set y [expr { $y - [$die yMin] }]
      set owner_column [expr { min($columns - 1, $x >= 0 ? $x / $width : 0) }]
      set owner_row [expr { min($rows - 1, $y >= 0 ? $y / $height : 0) }]
      if { $owner_column == $column && $owner_row == $row } {
        lappend found $record
      }
    }

    # Second check on the moved tiles, over the faults found
    set confirmed 0
    if { [llength $found] } {
      set bounds {}
      foreach record $found {
        lassign [fault_box $record] layer fx0 fy0 fx1 fy1
        if { $bounds eq {} } {
          set bounds [list $fx0 $fy0 $fx1 $fy1]
        } else {
          lassign $bounds bx0 by0 bx1 by1
          set bounds [list [expr { min($bx0, $fx0) }] [expr { min($by0, $fy0) }] \
            [expr { max($bx1, $fx1) }] [expr { max($by1, $fy1) }]]
        }
      }
      lassign $bounds bx0 by0 bx1 by1
      use_tiles [expr { $tile / 2 }]
      set moved [check [list [expr { $bx0 - $reach }] [expr { $by0 - $reach }] [expr { $bx1 + $reach }] \
        [expr { $by1 + $reach }]] $window_dir/${column}_${row}_moved.rpt]
      foreach record $found {
        set match 0
        foreach other $moved {
          if { [same_fault $record $other] } {
            set match 1
            break
          }
        }
        if { $match } {
          lappend faults $record
          incr confirmed
        } else {
          lappend dismissed $record
        }
      }
    }
    puts "window $column $row: $confirmed faults, [expr { [llength $found] - $confirmed }] on tile edges only,\
      [expr { [clock seconds] - $start }] s"
  }
}

set channel [open $drc_file w]
foreach record $faults {
  puts $channel [join $record "\n"]
}
close $channel
set channel [open $dismissed_file w]
foreach record $dismissed {
  puts $channel [join $record "\n"]
}
close $channel
puts "final DRC check: [llength $faults] faults, [llength $dismissed] more on tile edges only"

# Peak memory of the check
if { ![catch { open /proc/self/status r } channel] } {
  set status [read $channel]
  close $channel
  if { [regexp {VmHWM:\s*(\d+)} $status -> peak] } {
    puts "final DRC check peak memory [expr { $peak / 1024 }] MB"
  }
}

# The count file is written last, so a check that stopped early leaves none
set channel [open $count_file w]
puts $channel "final_drc [llength $faults]"
close $channel
