[tasks]
prove
cover
reserve

[options]
prove: mode prove
prove: depth 1
cover: mode cover
reserve: mode cover
reserve: depth 34
# The tracker's release is the deepest cover, reached at step 18 with the pick registered ahead of
# the request stage. The depth leaves two steps to spare.
cover: depth 21

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS -D FORMAL -I . --top arn_alloc_hz_fv arn_pkg.sv arn_fifo.sv arn_skid.sv arn_rr_arb.sv arn_ram_sp.sv arn_alloc_stack.sv arn_alloc_move.sv arn_alloc_pool.sv arn_alloc_count.sv arn_alloc.sv arn_hz.sv arn_alloc_hz_fv.sv
cover: read_slang -D SYNTHESIS -D FORMAL -D FV_COVER -I . --top arn_alloc_hz_fv arn_pkg.sv arn_fifo.sv arn_skid.sv arn_rr_arb.sv arn_ram_sp.sv arn_alloc_stack.sv arn_alloc_move.sv arn_alloc_pool.sv arn_alloc_count.sv arn_alloc.sv arn_hz.sv arn_alloc_hz_fv.sv
reserve: read_slang -D SYNTHESIS -D FORMAL -D FV_RESERVE -I . --top arn_alloc_hz_fv arn_pkg.sv arn_fifo.sv arn_skid.sv arn_rr_arb.sv arn_ram_sp.sv arn_alloc_stack.sv arn_alloc_move.sv arn_alloc_pool.sv arn_alloc_count.sv arn_alloc.sv arn_hz.sv arn_alloc_hz_fv.sv
prep -top arn_alloc_hz_fv
memory_map

[files]
../../rtl/pkg/arn_pkg.sv
../../rtl/common/arn_fifo.sv
../../rtl/common/arn_skid.sv
../../rtl/common/arn_rr_arb.sv
../../rtl/common/arn_ram_sp.sv
../../rtl/units/arn_alloc_stack.sv
../../rtl/units/arn_alloc_move.sv
../../rtl/units/arn_alloc_pool.sv
../../rtl/units/arn_alloc_count.sv
../../rtl/units/arn_alloc.sv
../../rtl/units/arn_hz.sv
arn_alloc_hz_fv.sv
arn_alloc_hz_fv_inv.svh
