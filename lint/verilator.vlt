`verilator_config
// Unused result count of the write-order FIFO in the sys multiplexer is left open by design
lint_off -rule PINCONNECTEMPTY
// The reset synchronizer's flops are clocked by the clock and cleared by the raw reset by design
lint_off -rule SYNCASYNCNET -file "*/arn_reset_sync.sv"
// Assertions disable on the asynchronous reset, which Verilator reports as a synchronous use
lint_off -rule SYNCASYNCNET
// Package constants are shared with the testbench and the register header, so not every one is used in RTL
lint_off -rule UNUSEDPARAM -file "*/arn_pkg.sv"
