# Arneb-ATTN timing exceptions of the full top

# At the top, rst_ni reaches only the two flip-flops of the reset
# synchronizer, whose release is retimed there, so it has no timing to
# meet. The synchronized reset that leaves them is timed as usual. Read
# this file after constraints.sdc and only for arn_top, because in every
# other block rst_ni is that synchronized reset.
set_false_path -from [get_ports rst_ni]
