# Worst setup and hold slack of the routed block at each corner

# Check recovery and removal at the clears, which the written SDC does not carry
set ::sta_recovery_removal_checks_enabled 1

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

# Worst slack at the asynchronous clears of the registers, recovery for
# max and removal for min. A block with no such pin, or no path to one,
# gives none, which the check refuses.
proc clear_slack {delay corner} {
  set pins [all_registers -async_pins]
  if {[llength $pins] == 0} {
    return "none"
  }
  set ends [find_timing_paths -to $pins -path_delay $delay -corner $corner]
  if {[llength $ends] == 0} {
    return "none"
  }
  return [format %.2f [sta::time_sta_ui [[lindex $ends 0] slack]]]
}

# Write one line a check and corner, in picoseconds. Setup and hold
# include recovery and removal, which also get lines of their own. The port lines show
# that the neighbours' clock latency reached the routed timing.
set report [open $::env(REPORTS_DIR)/6_corner_slack.txt w]
foreach corner {WC BC} {
  puts $report "setup $corner [format %.2f [worst_slack -max -corner $corner]]"
  puts $report "hold $corner [format %.2f [worst_slack -min -corner $corner]]"
  puts $report "recovery $corner [clear_slack max $corner]"
  puts $report "removal $corner [clear_slack min $corner]"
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
