../../../rtl/macros/fakeram7_256x256.sv
../../../rtl/macros/fakeram7_2048x39.sv
../../../rtl/macros/fakeram7_256x34.sv
../../../rtl/macros/fakeregfile_128x64.sv
../../../rtl/pkg/arn_pkg.sv
../../../rtl/common/arn_fifo.sv
../../../rtl/common/arn_ram_1r1w.sv
../../../rtl/units/arn_app_recip.sv
../../../rtl/units/arn_app_cvt.sv
../../../rtl/units/arn_app_rd.sv
../../../rtl/units/arn_app_copy.sv
../../../rtl/units/arn_app_wr.sv
../../../rtl/units/arn_app_seg_rd.sv
../../../rtl/units/arn_app_seg_wr.sv
../../../rtl/units/arn_app_seg.sv
../../../rtl/units/arn_app_rd_share.sv
../../../rtl/units/arn_app.sv
arn_app_tb.sv
