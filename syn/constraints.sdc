# Arneb-ATTN timing constraints

# Times are in picoseconds, the unit of the ASAP7 libraries
set clock_period 2500
# Each side of a port gets half the clock, so a path that crosses from one
# block into another fits in one period whatever the split
set io_max_share 0.5

# Clock insertion delay taken for every unit's registers, the soonest of
# the 240 to 490 ps seen at the slow corner in earlier unit layouts. It is
# one figure for both corners, so a unit whose own tree is much longer gets
# hold buffers on its inputs.
set tree_latency 240

# Engine clock, 400 MHz
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Ideal latency before the tree, so placement sees the ports as after it.
# This network latency is dropped once the clock is propagated.
set_clock_latency $tree_latency [get_clocks clk_i]

# Neighbour units' registers behind the same tree, seen by the ports.
# Source latency survives the propagation of the clocks after the tree.
create_clock -name clk_io -period $clock_period
set_clock_latency -source $tree_latency [get_clocks clk_io]

# Port budgets
set io_max [expr {$clock_period * $io_max_share}]
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# Latest input, half the clock spent in the launching block
set_input_delay -max $io_max -clock clk_io $inputs
# Earliest input, a register output with no logic, its clock-to-output not credited
set_input_delay -min 0 -clock clk_io $inputs
# Latest output, half the clock left to the capturing block
set_output_delay -max $io_max -clock clk_io $outputs
# Earliest output, a register input with its hold time taken as zero
set_output_delay -min 0 -clock clk_io $outputs

# Check recovery and removal at the asynchronous clears. A block's rst_ni
# comes from the register of the reset synchronizer and clears its
# registers directly, so it is timed like any other input.
set ::sta_recovery_removal_checks_enabled 1
