../../../rtl/macros/fakeram7_256x256.sv
../../../rtl/macros/fakeram7_2048x39.sv
../../../rtl/macros/fakeram7_256x34.sv
../../../rtl/macros/fakeregfile_128x64.sv
../../../rtl/pkg/arn_pkg.sv
../../../rtl/common/arn_fifo.sv
../../../rtl/common/arn_skid.sv
../../../rtl/common/arn_rr_arb.sv
../../../rtl/common/arn_ram_sp.sv
../../../rtl/units/arn_alloc_stack.sv
../../../rtl/units/arn_alloc_move.sv
../../../rtl/units/arn_alloc_pool.sv
../../../rtl/units/arn_alloc_count.sv
../../../rtl/units/arn_alloc.sv
../../../rtl/units/arn_hz.sv
arn_alloc_hz_tb.sv
