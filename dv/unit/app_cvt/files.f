../../../rtl/pkg/arn_pkg.sv
../../../rtl/units/arn_app_recip.sv
../../../rtl/units/arn_app_cvt.sv
arn_app_cvt_tb.sv
