# Pin access of the extrinsic register files, before detailed routing

# A fakeregfile_128x64 has its signal pins on M4 in the first 0.024 um of its pin edge, and its own
# M4 power straps start 0.024 um further in. A via from M5 onto a pin leaves M4 in that gap, which
# breaks spacing to the straps, so M5 is blocked over the pin column and the router leaves each pin
# sideways on M4 instead. Power and ground may still cross the blockage.
set pin_column 0.1
set overhang 0.036

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set count 0

foreach inst [$block getInsts] {
  if { [[$inst getMaster] getName] ne "fakeregfile_128x64" } {
    continue
  }
  set name [$inst getName]
  set box [$inst getBBox]
  set x_min [expr { double([$box xMin]) / $dbu }]
  set x_max [expr { double([$box xMax]) / $dbu }]
  set y_min [expr { double([$box yMin]) / $dbu }]
  set y_max [expr { double([$box yMax]) / $dbu }]

  # pin edge is the left edge of the master
  switch [$inst getOrient] {
    R0 - MX {
      set left [expr { $x_min - $overhang }]
      set right [expr { $x_min + $pin_column }]
    }
    MY - R180 {
      set left [expr { $x_max - $pin_column }]
      set right [expr { $x_max + $overhang }]
    }
    default {
      error "$name has orientation [$inst getOrient], which puts its pins on a horizontal edge"
    }
  }

  create_obstruction -layer M5 -inst $name -except_pg -region [list $left $y_min $right $y_max]
  incr count
}

puts "M5 blocked over the pin edge of $count register files"
