# Via blockages over the register-file macros, after the power grid

source [file join [file dirname [info script]] macro_grid.tcl]

# Block V4 over each macro from its pins' inner edge inwards. The router
# otherwise drops vias on M5 tracks inside the macro and runs M4 from them
# into the macro's M4 supply rails; with this it reaches the pins on M4
# from outside. The flow deletes routing blockages before the final result.
set block [ord::get_db_block]
set cut_layer [[ord::get_db_tech] findLayer V4]
foreach inst [macro_grid_macros] {
  set outline [$inst getBBox]
  set pins [macro_grid_pins $inst $::macro_pin_layer]
  set inner [lindex [lindex $pins 0] 0]
  if {$inner < ([$outline xMin] + [$outline xMax]) / 2} {
    set x1 $inner
    set x2 [$outline xMax]
  } else {
    set x1 [$outline xMin]
    set x2 $inner
  }
  odb::dbObstruction_create $block $cut_layer $x1 [$outline yMin] $x2 [$outline yMax]
}
puts "macro grid: V4 blocked over [llength [macro_grid_macros]] macros"
