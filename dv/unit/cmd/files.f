../../../rtl/macros/fakeregfile_128x64.sv
../../../rtl/pkg/arn_pkg.sv
../../../rtl/common/arn_fifo.sv
../../../rtl/common/arn_skid.sv
../../../rtl/common/arn_rr_arb.sv
../../../rtl/common/arn_ram_sp.sv
../../../rtl/common/arn_ram_1r1w.sv
../../../rtl/units/arn_cmd_wrr.sv
../../../rtl/units/arn_cmd_heads.sv
../../../rtl/units/arn_cmd_fetch.sv
../../../rtl/units/arn_cmd_ctx.sv
../../../rtl/units/arn_cmd_ring.sv
../../../rtl/units/arn_cmd_out.sv
../../../rtl/units/arn_cmd_job.sv
../../../rtl/units/arn_cmd_park.sv
../../../rtl/units/arn_cmd_size.sv
../../../rtl/units/arn_cmd_ctl.sv
../../../rtl/units/arn_cmd.sv
arn_cmd_tb.sv
