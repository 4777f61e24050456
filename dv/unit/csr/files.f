../../../rtl/macros/fakeregfile_128x64.sv
../../../rtl/pkg/arn_pkg.sv
../../../rtl/common/arn_ram_1r1w.sv
../../../rtl/units/arn_csr_grow.sv
../../../rtl/units/arn_csr_need.sv
../../../rtl/units/arn_csr_epoch.sv
../../../rtl/units/arn_csr_bus.sv
../../../rtl/units/arn_csr.sv
arn_csr_tb.sv
