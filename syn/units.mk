# Configuration of each unit's layout, a CFG_* name of arn_pkg. A unit past
# the layout rule's cell count is laid out at CFG_LAYOUT, with fewer
# sequences, layers, slots, table lines, heads a pass and dimensions; a unit
# left empty is laid out at the design's default configuration. csr has its
# own CFG_LAYOUT_CSR, whose scale tables stay in register-file macros, and
# fch its own CFG_LAYOUT_FCH, whose partial-word RAMs stay in macros too.
SYN_CFG_csr = CFG_LAYOUT_CSR
SYN_CFG_cmd = CFG_LAYOUT
SYN_CFG_bt = CFG_LAYOUT
SYN_CFG_alloc =
SYN_CFG_hz =
SYN_CFG_app = CFG_LAYOUT
SYN_CFG_fch = CFG_LAYOUT_FCH
SYN_CFG_qk = CFG_LAYOUT
SYN_CFG_smx =
SYN_CFG_pv = CFG_LAYOUT
SYN_CFG_mrg = CFG_LAYOUT
SYN_CFG_sys =
