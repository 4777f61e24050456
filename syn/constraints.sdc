# Arneb-ATTN timing constraints

# Times are in picoseconds, the unit of the ASAP7 libraries
set clock_period 2500
set io_max_share 0.4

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

# Latest input, 40% of the clock spent in the launching unit
set_input_delay -max $io_max -clock clk_io $inputs
# Earliest input, a register output with no logic, its clock-to-output not credited
set_input_delay -min 0 -clock clk_io $inputs
# Latest output, 40% of the clock left to the capturing unit
set_output_delay -max $io_max -clock clk_io $outputs
# Earliest output, a register input with its hold time taken as zero
set_output_delay -min 0 -clock clk_io $outputs

# The reset input only clears the two flip-flops of the reset synchronizer,
# and its release is retimed there, so it has no timing to meet. The
# synchronized reset that leaves those flip-flops is timed as usual.
set_false_path -from [get_ports rst_ni]
