[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS -D FORMAL --top arn_fch_ready_fv arn_pkg.sv arn_fifo.sv arn_fch_ready.sv arn_fch_ready_fv.sv
cover: read_slang -D SYNTHESIS -D FORMAL -D FV_COVER --top arn_fch_ready_fv arn_pkg.sv arn_fifo.sv arn_fch_ready.sv arn_fch_ready_fv.sv
prep -top arn_fch_ready_fv
memory_map
opt -fast

[files]
../../rtl/pkg/arn_pkg.sv
../../rtl/common/arn_fifo.sv
../../rtl/units/arn_fch_ready.sv
arn_fch_ready_fv.sv
