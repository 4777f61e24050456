# Equivalence of mutant 30 (an extra turn of the partial-product loop, whose row falls outside the array)

[gold]
read_slang -DSYNTHESIS {rtl}/pkg/arn_pkg.sv {rtl}/units/arn_fp_round.sv {rtl}/units/arn_fp_csa.sv {gold} --top arn_fp_mul
prep -flatten -top arn_fp_mul
memory_map
opt -full
opt_clean -purge

[gate]
read_slang -DSYNTHESIS {rtl}/pkg/arn_pkg.sv {rtl}/units/arn_fp_round.sv {rtl}/units/arn_fp_csa.sv {gate} --top arn_fp_mul
prep -flatten -top arn_fp_mul
memory_map
opt -full
opt_clean -purge

[strategy sat]
use sat
depth 5
