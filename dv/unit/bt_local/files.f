../../../rtl/pkg/arn_pkg.sv
../../../rtl/units/arn_bt_slot.sv
../../../rtl/units/arn_bt_local.sv
