+incdir+.
../../../rtl/macros/fakeram7_256x256.sv
../../../rtl/macros/fakeram7_2048x39.sv
../../../rtl/macros/fakeram7_256x34.sv
../../../rtl/macros/fakeregfile_128x64.sv
../../../rtl/pkg/arn_pkg.sv
../../../rtl/common/arn_fifo.sv
../../../rtl/common/arn_skid.sv
../../../rtl/common/arn_ram_1r1w.sv
../../../rtl/common/arn_ram_sp.sv
../../../rtl/common/arn_pass_gen.sv
../../../rtl/units/arn_fp_round.sv
../../../rtl/units/arn_fp_csa.sv
../../../rtl/units/arn_fp_mul.sv
../../../rtl/units/arn_qk_fp8.sv
../../../rtl/units/arn_qk_dot.sv
../../../rtl/units/arn_qk_query.sv
../../../rtl/units/arn_qk.sv
../../../rtl/units/arn_smx_exp2_rom.sv
../../../rtl/units/arn_smx_exp2.sv
../../../rtl/units/arn_smx_head.sv
../../../rtl/units/arn_smx_mask.sv
../../../rtl/units/arn_smx.sv
../../../rtl/units/arn_fch_store.sv
arn_qk_smx_tb.sv
