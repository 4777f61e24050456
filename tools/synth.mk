# Synthesis, timing and layout commands for the flow tools

BUILD ?= build
PYTHON ?= python3

# ASAP7 slow corner (SS, 0.63 V, 100 C) and the macros of the RAM wrappers
SYN_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_VT ?= RVT
SYN_CELL_LIBS = \
	$(SYN_LIB_DIR)/asap7sc7p5t_AO_$(SYN_VT)_SS_nldm_211120.lib.gz \
	$(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_$(SYN_VT)_SS_nldm_220122.lib.gz \
	$(SYN_LIB_DIR)/asap7sc7p5t_OA_$(SYN_VT)_SS_nldm_211120.lib.gz \
	$(SYN_LIB_DIR)/asap7sc7p5t_SEQ_$(SYN_VT)_SS_nldm_220123.lib \
	$(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_$(SYN_VT)_SS_nldm_211120.lib.gz
SYN_MACROS = $(basename $(notdir $(shell cat rtl/macros.f)))
SYN_MACRO_LIBS = $(addprefix $(SYN_LIB_DIR)/,$(addsuffix .lib,$(SYN_MACROS)))

# Cells that the layout platform also leaves out
SYN_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYN_SDC ?= syn/constraints.sdc
SYN_THREADS ?= $(shell nproc)
SYN_EFFORT ?= 2
SYN_ALLOW_MISS ?= 0

# Arrays over this size belong in the RAM wrappers, so a larger one stops the run
SYN_MEMORY_MAX_BITS ?= 4096

# Whole design, and one unit with its own parts and the shared helpers
SYN_TOP ?= arn_top
SYN_FILES ?= $(addprefix rtl/,$(shell cat rtl/arn.f))
SYN_UNITS = csr cmd bt alloc hz app fch qk smx pv mrg
SYN_COMMON = rtl/pkg/arn_pkg.sv $(wildcard rtl/common/*.sv) $(wildcard rtl/units/arn_fp_*.sv)
syn_unit_files = $(SYN_COMMON) rtl/units/arn_$(1).sv $(wildcard rtl/units/arn_$(1)_*.sv)

# Synthesis of one module: $(1) top, $(2) sources, $(3) output folder.
# The run fails when the tool fails, when its result line is missing,
# and, unless SYN_ALLOW_MISS=1, when the clock is missed.
define syn_run
	@mkdir -p $(3)
	@rm -f $(3)/netlist.v $(3)/summary.txt
	@echo "synth: $(1) at the ASAP7 slow corner in $(3)"
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME names no flow installation"; exit 1; }
	SYN_CELL_LIBS="$(SYN_CELL_LIBS)" SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)" \
	  SYN_DONT_USE="$(SYN_DONT_USE)" SYN_EFFORT=$(SYN_EFFORT) SYN_THREADS=$(SYN_THREADS) \
	  SYN_MEMORY_MAX_BITS=$(SYN_MEMORY_MAX_BITS) \
	  gatesyn tools/synth.tcl $(1) $(3) $(SYN_SDC) $(2) \
	  > $(3)/synth.log 2>&1 || { tail -20 $(3)/synth.log; exit 1; }
	@grep -h -e 'FLOW-040' -e 'FLOW-046' $(3)/synth.log | sed 's/^Note: //' > $(3)/summary.txt
	@cat $(3)/summary.txt
	@grep -q 'FLOW-040' $(3)/summary.txt || { echo "synth: no result line in $(3)/synth.log"; exit 1; }
	@if grep -q 'FLOW-040.* missed by' $(3)/summary.txt; then \
	  echo "synth: $(1) misses the clock"; \
	  test "$(SYN_ALLOW_MISS)" = 1; \
	else echo "synth: $(1) meets the clock"; fi
endef

.PHONY: synth $(addprefix synth-,$(SYN_UNITS))

synth:
	$(call syn_run,$(SYN_TOP),$(SYN_FILES),$(BUILD)/syn/$(SYN_TOP))

$(addprefix synth-,$(SYN_UNITS)): synth-%:
	$(call syn_run,arn_$*,$(call syn_unit_files,$*),$(BUILD)/syn/arn_$*)

# Layout of one unit through the stock flow on the router, from the
# synthesized netlist, judged by its own timing: make pnr PNR_UNIT=hz
PNR_UNIT ?= hz
PNR_DIR = $(BUILD)/pnr/arn_$(PNR_UNIT)
PNR_NETLIST = $(BUILD)/syn/arn_$(PNR_UNIT)/netlist.v
PNR_LOGS = $(PNR_DIR)/logs/asap7/arn_$(PNR_UNIT)/base
LAYPNR = $(shell command -v laypnr)

.PHONY: pnr

pnr: SYN_ALLOW_MISS = 1
pnr: synth-$(PNR_UNIT)
	@mkdir -p $(PNR_DIR)
	@echo "pnr: arn_$(PNR_UNIT) through the stock flow in $(PNR_DIR)"
	$(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  DESIGN_NAME=arn_$(PNR_UNIT) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) \
	  SDC_FILE=$(abspath $(SYN_SDC)) \
	  OPENROAD_EXE=$(LAYPNR) \
	  WORK_HOME=$(abspath $(PNR_DIR)) \
	  NUM_CORES=$(SYN_THREADS)
	$(PYTHON) tools/pnr_check.py $(PNR_LOGS)
