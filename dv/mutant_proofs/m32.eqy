# Equivalence of mutant 32 (an extra turn of the per-ring loop, whose writes fall outside the arrays)

[gold]
read_slang -DSYNTHESIS {rtl}/pkg/arn_pkg.sv {rtl}/common/arn_fifo.sv {rtl}/common/arn_skid.sv {rtl}/common/arn_rr_arb.sv {rtl}/common/arn_ram_sp.sv {rtl}/common/arn_ram_1r1w.sv {rtl}/macros/fakeram7_256x256.sv {rtl}/macros/fakeram7_2048x39.sv {rtl}/macros/fakeram7_256x34.sv {rtl}/macros/fakeregfile_128x64.sv {rtl}/units/arn_cmd_wrr.sv {rtl}/units/arn_cmd_fetch.sv {rtl}/units/arn_cmd_ctx.sv {rtl}/units/arn_cmd_ring.sv {rtl}/units/arn_cmd_out.sv  {gold} --top arn_cmd
prep -flatten -top arn_cmd
memory_map
opt -full
opt_clean -purge

[gate]
read_slang -DSYNTHESIS {rtl}/pkg/arn_pkg.sv {rtl}/common/arn_fifo.sv {rtl}/common/arn_skid.sv {rtl}/common/arn_rr_arb.sv {rtl}/common/arn_ram_sp.sv {rtl}/common/arn_ram_1r1w.sv {rtl}/macros/fakeram7_256x256.sv {rtl}/macros/fakeram7_2048x39.sv {rtl}/macros/fakeram7_256x34.sv {rtl}/macros/fakeregfile_128x64.sv {rtl}/units/arn_cmd_wrr.sv {rtl}/units/arn_cmd_fetch.sv {rtl}/units/arn_cmd_ctx.sv {rtl}/units/arn_cmd_ring.sv {rtl}/units/arn_cmd_out.sv  {gate} --top arn_cmd
prep -flatten -top arn_cmd
memory_map
opt -full
opt_clean -purge

[strategy sat]
use sat
depth 5
