# Equivalence of mutant 18 (an extra turn of the per-head loop, which writes nothing)

[gold]
read_slang -DSYNTHESIS {rtl}/pkg/arn_pkg.sv {rtl}/common/arn_fifo.sv {rtl}/common/arn_skid.sv {gold} --top arn_mrg_sum
prep -flatten -top arn_mrg_sum
memory_map
opt -full
opt_clean -purge

[gate]
read_slang -DSYNTHESIS {rtl}/pkg/arn_pkg.sv {rtl}/common/arn_fifo.sv {rtl}/common/arn_skid.sv {gate} --top arn_mrg_sum
prep -flatten -top arn_mrg_sum
memory_map
opt -full
opt_clean -purge

[strategy sat]
use sat
depth 5
