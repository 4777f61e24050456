# Worst setup and hold slack of the routed block at each corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# Write one line a check and corner, in picoseconds
set report [open $::env(REPORTS_DIR)/6_corner_slack.txt w]
foreach corner {WC BC} {
  puts $report "setup $corner [format %.2f [worst_slack -max -corner $corner]]"
  puts $report "hold $corner [format %.2f [worst_slack -min -corner $corner]]"
}
close $report
