# Equivalence of mutant 31 (the reset value of the read-half flag, which every read sets before use)

[gold]
read_slang -DSYNTHESIS {proofs}/macro_stubs.sv {rtl}/pkg/arn_pkg.sv {rtl}/common/arn_fifo.sv {rtl}/common/arn_skid.sv {rtl}/common/arn_rr_arb.sv {rtl}/common/arn_ram_sp.sv {rtl}/common/arn_ram_1r1w.sv {rtl}/units/arn_csr_epoch.sv {gold} --top arn_csr
prep -flatten -top arn_csr
memory_map
opt -full
opt_clean -purge

[gate]
read_slang -DSYNTHESIS {proofs}/macro_stubs.sv {rtl}/pkg/arn_pkg.sv {rtl}/common/arn_fifo.sv {rtl}/common/arn_skid.sv {rtl}/common/arn_rr_arb.sv {rtl}/common/arn_ram_sp.sv {rtl}/common/arn_ram_1r1w.sv {rtl}/units/arn_csr_epoch.sv {gate} --top arn_csr
prep -flatten -top arn_csr
memory_map
opt -full
opt_clean -purge

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
