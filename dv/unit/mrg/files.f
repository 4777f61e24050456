../../../rtl/pkg/arn_pkg.sv
../../../rtl/common/arn_fifo.sv
../../../rtl/common/arn_skid.sv
../../../rtl/common/arn_pass_gen.sv
../../../rtl/units/arn_fp_csa.sv
../../../rtl/units/arn_mrg_sum.sv
../../../rtl/units/arn_mrg_recip.sv
../../../rtl/units/arn_mrg_cvt.sv
../../../rtl/units/arn_mrg_wr.sv
../../../rtl/units/arn_mrg_rec.sv
../../../rtl/units/arn_mrg_fac.sv
../../../rtl/units/arn_mrg.sv
arn_mrg_tb.sv
