# Arneb-ATTN timing constraints

# Times are in picoseconds, the unit of the ASAP7 libraries
set clock_period 2500
set io_max_share 0.4
set io_min 0

# Engine clock, 400 MHz
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Port budgets
set io_max [expr {$clock_period * $io_max_share}]
set_input_delay -max $io_max -clock clk_i [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk_i [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk_i [all_outputs]
set_output_delay -min $io_min -clock clk_i [all_outputs]

# The reset input only clears the two flip-flops of the reset synchronizer,
# and its release is retimed there, so it has no timing to meet. The
# synchronized reset that leaves those flip-flops is timed as usual.
set_false_path -from [get_ports rst_ni]
