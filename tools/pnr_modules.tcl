# Flow hook before floorplanning of a layout with kept modules
source [file join [file dirname [info script]] pnr_ports.tcl]

# No step may give a kept module new ports or move logic across one, so that every unit of the routed
# netlist still matches its own RTL. laypnr reads this setting only before the first step
set_opt_config -keep_module_ports 1

# The floorplan step removes dead logic over the whole design, which also takes the drivers of unit
# outputs that no other unit reads and leaves those outputs undriven. We find them with a trial run of
# the removal and mark them dont_touch, so the removal that follows only takes logic inside a unit
proc keep_unit_outputs {} {
  set block [ord::get_db_block]

  # drivers of the kept modules' output ports
  set drivers {}
  foreach inst [$block getInsts] {
    foreach iterm [$inst getITerms] {
      if {![$iterm isOutputSignal]} {
        continue
      }
      set modnet [$iterm getModNet]
      if {$modnet ne "NULL" && [llength [$modnet getModBTerms]] > 0} {
        lappend drivers [$inst getName]
        break
      }
    }
  }

  begin_trial
  eliminate_dead_logic
  set unread {}
  foreach name $drivers {
    if {[$block findInst $name] eq "NULL"} {
      lappend unread $name
    }
  }
  end_trial -undo

  foreach name $unread {
    [$block findInst $name] setDoNotTouch 1
  }
  puts "Kept [llength $unread] of [llength $drivers] drivers of unit outputs, which no other unit reads"
}

keep_unit_outputs
