# Equivalence of mutant 32 (an extra turn of the per-ring loop, whose writes fall outside the arrays)
# The mutated line is in the unit top, so the submodules without type parameters
# stay black boxes on both sides and only the top logic is compared

[gold]
read_slang -DSYNTHESIS --blackboxed-module arn_cmd_ctl --blackboxed-module arn_cmd_ctx --blackboxed-module arn_cmd_job --blackboxed-module arn_cmd_out --blackboxed-module arn_cmd_ring --blackboxed-module arn_cmd_wrr {proofs}/macro_stubs.sv {rtl}/pkg/arn_pkg.sv {rtl}/common/arn_fifo.sv {rtl}/common/arn_skid.sv {rtl}/common/arn_rr_arb.sv {rtl}/common/arn_ram_sp.sv {rtl}/common/arn_ram_1r1w.sv {rtl}/units/arn_cmd_wrr.sv {rtl}/units/arn_cmd_heads.sv {rtl}/units/arn_cmd_fetch.sv {rtl}/units/arn_cmd_ctx.sv {rtl}/units/arn_cmd_ring.sv {rtl}/units/arn_cmd_out.sv {rtl}/units/arn_cmd_job.sv {rtl}/units/arn_cmd_park.sv {rtl}/units/arn_cmd_size.sv {rtl}/units/arn_cmd_ctl.sv {gold} --top arn_cmd
prep -top arn_cmd
memory_map
opt -full
opt_clean -purge

[gate]
read_slang -DSYNTHESIS --blackboxed-module arn_cmd_ctl --blackboxed-module arn_cmd_ctx --blackboxed-module arn_cmd_job --blackboxed-module arn_cmd_out --blackboxed-module arn_cmd_ring --blackboxed-module arn_cmd_wrr {proofs}/macro_stubs.sv {rtl}/pkg/arn_pkg.sv {rtl}/common/arn_fifo.sv {rtl}/common/arn_skid.sv {rtl}/common/arn_rr_arb.sv {rtl}/common/arn_ram_sp.sv {rtl}/common/arn_ram_1r1w.sv {rtl}/units/arn_cmd_wrr.sv {rtl}/units/arn_cmd_heads.sv {rtl}/units/arn_cmd_fetch.sv {rtl}/units/arn_cmd_ctx.sv {rtl}/units/arn_cmd_ring.sv {rtl}/units/arn_cmd_out.sv {rtl}/units/arn_cmd_job.sv {rtl}/units/arn_cmd_park.sv {rtl}/units/arn_cmd_size.sv {rtl}/units/arn_cmd_ctl.sv {gate} --top arn_cmd
prep -top arn_cmd
memory_map
opt -full
opt_clean -purge

[strategy sat]
use sat
depth 5
