`verilator_config
// FIFO occupancy is left open where the instance flow-controls on ready or keeps its own credit
lint_off -rule PINCONNECTEMPTY -file "*/arn_*.sv" -match "*empty reference: 'count_o'"
// The value token buffer is pushed in step with the row buffer beside it, whose count gates the push
lint_off -rule PINCONNECTEMPTY -file "*/arn_pv_in.sv" -match "*empty reference: 'in_ready_o'"
// Output beats are pushed only against the merge's own beat credit, so the writer's ready is not needed
lint_off -rule PINCONNECTEMPTY -file "*/arn_mrg.sv" -match "*empty reference: 'beat_ready_o'"
// The append request is held until the copy reports done, so the copy start needs no ready
lint_off -rule PINCONNECTEMPTY -file "*/arn_app.sv" -match "*empty reference: 'start_ready_o'"
// The synchronizer flops are cleared by the raw reset and clocked by the clock by design
lint_off -rule SYNCASYNCNET -file "*/arn_reset_sync.sv" -match "*'arn_top.u_reset_sync.sync_q'"
// Package constants are shared with the testbench and the register header, so not every one is used in RTL
lint_off -rule UNUSEDPARAM -file "*/arn_pkg.sv"
