# Macros onto the routing grid, after macro placement

source [file join [file dirname [info script]] macro_grid.tcl]

# Move each macro by less than half a pitch, so its pins' centre lines lie
# on M4 tracks and their inner edges on M5 tracks. The macro placer snaps y
# alone. Of the x positions tried on the register file, the one with an M5
# track at the pins' inner edge routed clean on either side, and one with the
# track through the pins' centres left the most faults at the M4 supply rails.
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [[ord::get_db_block] getCoreArea]
foreach inst [macro_grid_macros] {
  lassign [$inst getLocation] x y
  lassign [macro_grid_check $inst] shift_x shift_y pins off_x off_y
  puts [format "macro grid: %s %s %s at (%.3f, %.3f), %d pins, %d off %s and %d off %s tracks, moved by (%.3f, %.3f)" \
    [$inst getName] [[$inst getMaster] getName] [$inst getOrient] \
    [expr {double($x) / $dbu}] [expr {double($y) / $dbu}] $pins \
    $off_x $::macro_access_layer $off_y $::macro_pin_layer \
    [expr {double($shift_x) / $dbu}] [expr {double($shift_y) / $dbu}]]

  # Keep the placement status that the macro placer gave
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift_x}] [expr {$y + $shift_y}]
  $inst setPlacementStatus $status
}

# Check the result: every pin on the grid, every macro in the core, no overlap
set macros [macro_grid_macros]
foreach inst $macros {
  lassign [macro_grid_check $inst] shift_x shift_y pins off_x off_y
  if {$off_x + $off_y > 0} {
    error "macro grid: [$inst getName] still has [expr {$off_x + $off_y}] pins off the grid"
  }
  set box [$inst getBBox]
  if {[$box xMin] < [$core xMin] || [$box yMin] < [$core yMin] ||
      [$box xMax] > [$core xMax] || [$box yMax] > [$core yMax]} {
    error "macro grid: [$inst getName] leaves the core"
  }
}
foreach first $macros {
  foreach second $macros {
    if {$first == $second} {
      continue
    }
    set a [$first getBBox]
    set b [$second getBBox]
    if {[$a xMin] < [$b xMax] && [$b xMin] < [$a xMax] &&
        [$a yMin] < [$b yMax] && [$b yMin] < [$a yMax]} {
      error "macro grid: [$first getName] overlaps [$second getName]"
    }
  }
}
puts "macro grid: [llength $macros] macros on the $::macro_pin_layer and $::macro_access_layer tracks"
