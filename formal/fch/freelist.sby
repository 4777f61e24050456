[tasks]
prove

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top arn_fch_freelist_fv arn_fch_freelist.sv arn_fch_freelist_fv.sv
prep -top arn_fch_freelist_fv

[files]
../../rtl/units/arn_fch_freelist.sv
arn_fch_freelist_fv.sv
