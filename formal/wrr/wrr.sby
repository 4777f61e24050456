[tasks]
prove

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top arn_cmd_wrr_fv arn_cmd_wrr.sv arn_cmd_wrr_fv.sv
prep -top arn_cmd_wrr_fv

[files]
../../rtl/units/arn_cmd_wrr.sv
arn_cmd_wrr_fv.sv
