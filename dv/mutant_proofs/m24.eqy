# Equivalence of mutant 24 (two more bits in the beat FIFO, which nothing reads)

[gold]
read_slang -DSYNTHESIS {rtl}/pkg/arn_pkg.sv {rtl}/common/arn_fifo.sv {rtl}/common/arn_skid.sv {gold} --top arn_mrg_wr
prep -flatten -top arn_mrg_wr
memory_map
opt -full
opt_clean -purge

[gate]
read_slang -DSYNTHESIS {rtl}/pkg/arn_pkg.sv {rtl}/common/arn_fifo.sv {rtl}/common/arn_skid.sv {gate} --top arn_mrg_wr
prep -flatten -top arn_mrg_wr
memory_map
opt -full
opt_clean -purge

[strategy sat]
use sat
depth 5
