# Synthesis of one module

# Take top, output folder and constraints, then the sources
lassign $argv top out_dir sdc_file
set sources [lrange $argv 3 end]

puts "synth: $top, [llength $sources] sources, results in $out_dir"
file mkdir $out_dir
set_thread_count $::env(SYN_THREADS)

# Read cell libraries first, so their time unit holds, and macros last.
# The library lists and settings come from the environment (SYN_*).
foreach lib $::env(SYN_CELL_LIBS) {
  read_liberty $lib
}
foreach lib $::env(SYN_MACRO_LIBS) {
  read_liberty $lib
}
foreach pattern $::env(SYN_DONT_USE) {
  set_dont_use -quiet $pattern
}

# Keep every register in its own polarity, as equivalence checking needs
set_design_rules -same_polarity
set_memory_limit $::env(SYN_MEMORY_MAX_BITS)
# A unit laid out at a reduced configuration gets it as its CFG parameter
set params {}
if {[info exists ::env(SYN_CFG)] && $::env(SYN_CFG) ne ""} {
  puts "synth: $top at configuration arn_pkg::$::env(SYN_CFG)"
  set params [list -parameter CFG=arn_pkg::$::env(SYN_CFG)]
}
read_rtl -top $top -ignore_assertions {*}$params $sources
set_reset_inputs rst_ni
read_sdc $sdc_file
if {[info exists ::env(SYN_SDC_TOP)] && $::env(SYN_SDC_TOP) ne ""} {
  puts "synth: exceptions of the full top from $::env(SYN_SDC_TOP)"
  read_sdc $::env(SYN_SDC_TOP)
}

# Write the inner stages that guide the equivalence checker when asked
puts "synth: building $top"
if {[info exists ::env(SYN_STAGES)] && $::env(SYN_STAGES) ne ""} {
  synthesize -effort $::env(SYN_EFFORT) -stages $::env(SYN_STAGES)
} else {
  synthesize -effort $::env(SYN_EFFORT)
}

# Write the netlist and the reports
write_netlist $out_dir/netlist.v
report_results > $out_dir/results.txt
report_estimate > $out_dir/estimate.txt
report_checks -path_count 1 > $out_dir/worst_path.txt
report_checks -path_count 1 -from [all_registers] -to [all_registers] > $out_dir/worst_register_path.txt
report_checks -path_count 1000 -slack_max 100 -format end > $out_dir/near_paths.txt
set inputs [all_inputs -no_clocks]
set registers [all_registers]
set outputs [all_outputs]
report_checks -path_count 1 -from $inputs -to $registers > $out_dir/port_to_register.txt
report_checks -path_count 1 -from $registers -to $outputs > $out_dir/register_to_port.txt
report_checks -path_count 1 -from $inputs -to $outputs > $out_dir/port_to_port.txt
report_cell_usage > $out_dir/cells.txt
puts "synth: $top done"
