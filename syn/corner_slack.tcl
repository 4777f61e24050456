# Worst setup and hold slack of the routed block at each corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef
source [file join [file dirname [info script]] macro_grid.tcl]

# Arrival at the input port that starts the worst path of one kind
proc port_arrival {delay corner} {
  set ends [find_timing_paths -from [all_inputs -no_clocks] -path_delay $delay -corner $corner]
  if {[llength $ends] == 0} {
    return "none"
  }
  set start [lindex [[lindex $ends 0] points] 0]
  return [format %.2f [sta::time_sta_ui [$start arrival]]]
}

# Write one line a check and corner, in picoseconds. The port lines show
# that the neighbours' clock latency reached the routed timing.
set report [open $::env(REPORTS_DIR)/6_corner_slack.txt w]
foreach corner {WC BC} {
  puts $report "setup $corner [format %.2f [worst_slack -max -corner $corner]]"
  puts $report "hold $corner [format %.2f [worst_slack -min -corner $corner]]"
  puts $report "port_early $corner [port_arrival min $corner]"
  puts $report "port_late $corner [port_arrival max $corner]"
}

# Count the macro pins that ended off the routing grid
set off_grid 0
foreach inst [macro_grid_macros] {
  lassign [macro_grid_check $inst] shift_x shift_y pins off_x off_y
  incr off_grid [expr {$off_x + $off_y}]
}
puts $report "macro_pins off_grid $off_grid"

# Count the signal nets of two or more pins that carry no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] != "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr unrouted [expr {[$net getWire] == "NULL"}]
}
puts $report "nets unrouted $unrouted"
close $report
