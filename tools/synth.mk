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
# Exceptions read after SYN_SDC for the full top only
SYN_SDC_TOP ?= syn/constraints_top.sdc
SYN_THREADS ?= $(shell nproc)
SYN_EFFORT ?= 2
SYN_ALLOW_MISS ?= 0

# Arrays over this size belong in the RAM wrappers, so a larger one stops the run
SYN_MEMORY_MAX_BITS ?= 4096

# Unit runs keep the stages for the equivalence check of their layout
SYN_UNIT_STAGES ?= $(abspath $(BUILD)/syn/arn_$*/stages)

# Configuration of the synthesized top: empty for the design's own default.
# A unit's layout configuration comes from syn/units.mk (SYN_CFG_<unit>).
include syn/units.mk
SYN_CFG ?=
syn_cfg_of = $(if $(SYN_CFG),$(SYN_CFG),$(SYN_CFG_$(1)))
syn_cfg_flag = $(if $(call syn_cfg_of,$(1)),-G CFG=arn_pkg::$(call syn_cfg_of,$(1)))

# Whole design, and one unit with its own parts and the shared helpers
SYN_TOP ?= arn_top
SYN_FILES ?= $(addprefix rtl/,$(shell cat rtl/arn.f))
# The glue block sys (arn_sys, the m_axi_sys multiplexer at the top's
# settings) is synthesized and laid out like a unit.
SYN_UNITS = csr cmd bt alloc hz app fch qk smx pv mrg sys
SYN_GLUE = sys
SYN_COMMON = rtl/pkg/arn_pkg.sv $(wildcard rtl/common/*.sv) $(wildcard rtl/units/arn_fp_*.sv)
syn_unit_files = $(SYN_COMMON) $(if $(filter $(1),$(SYN_GLUE)),rtl/top/arn_$(1).sv,rtl/units/arn_$(1).sv $(wildcard rtl/units/arn_$(1)_*.sv))

# Synthesis of one module: $(1) top, $(2) sources, $(3) output folder,
# $(4) the folder for the stages that guide the equivalence checker, if any,
# $(5) the configuration (a CFG_* name of the package), if not the default,
# $(6) the exceptions of the full top, if any.
# The run fails when the tool fails, when its result line is missing,
# and, unless SYN_ALLOW_MISS=1, when the clock is missed.
define syn_run
	@mkdir -p $(3)
	@rm -f $(3)/netlist.v $(3)/summary.txt
	@echo "synth: $(1) at the ASAP7 slow corner in $(3)"
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME names no flow installation"; exit 1; }
	SYN_CELL_LIBS="$(SYN_CELL_LIBS)" SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)" \
	  SYN_DONT_USE="$(SYN_DONT_USE)" SYN_EFFORT=$(SYN_EFFORT) SYN_THREADS=$(SYN_THREADS) \
	  SYN_MEMORY_MAX_BITS=$(SYN_MEMORY_MAX_BITS) SYN_STAGES=$(4) SYN_CFG=$(5) SYN_SDC_TOP=$(6) \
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
	$(call syn_run,$(SYN_TOP),$(SYN_FILES),$(BUILD)/syn/$(SYN_TOP),,$(SYN_CFG),$(SYN_SDC_TOP))

$(addprefix synth-,$(SYN_UNITS)): synth-%:
	$(call syn_run,arn_$*,$(call syn_unit_files,$*),$(BUILD)/syn/arn_$*,$(SYN_UNIT_STAGES),$(call syn_cfg_of,$*))

# Layout of one unit through the stock flow on the router, from the
# synthesized netlist, judged by its own timing: make pnr PNR_UNIT=hz
PNR_UNIT ?= hz
PNR_DIR = $(BUILD)/pnr/arn_$(PNR_UNIT)
PNR_NETLIST = $(BUILD)/syn/arn_$(PNR_UNIT)/netlist.v
PNR_LOGS = $(PNR_DIR)/logs/asap7/arn_$(PNR_UNIT)/base
PNR_REPORTS = $(PNR_DIR)/reports/asap7/arn_$(PNR_UNIT)/base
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
	$(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  DESIGN_NAME=arn_$(PNR_UNIT) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) \
	  SDC_FILE=$(abspath $(SYN_SDC)) \
	  OPENROAD_EXE=$(LAYPNR) \
	  WORK_HOME=$(abspath $(PNR_DIR)) \
	  NUM_CORES=$(SYN_THREADS) \
	  run RUN_SCRIPT=$(CURDIR)/syn/corner_slack.tcl > $(PNR_DIR)/corner_slack.log 2>&1
	$(PYTHON) tools/pnr_check.py $(PNR_LOGS) $(PNR_REPORTS)/6_corner_slack.txt

# Equivalence of the routed netlist of one unit with its RTL, guided by the
# stages of the unit's synthesis: make eqcheck PNR_UNIT=hz. The checker
# refuses inputs in its own folder, so they go one folder below it.
EQ_DIR = $(BUILD)/eq/arn_$(PNR_UNIT)
EQ_ROUTED = $(PNR_DIR)/results/asap7/arn_$(PNR_UNIT)/base/6_final.v
EQ_STAGES = $(BUILD)/syn/arn_$(PNR_UNIT)/stages
EQ_WALL ?= 3600
EQ_PHYSICAL = TAPCELL* FILLER* DECAP*

# Findings of gatesyn ref after which an x of the reference is a don't-care
# (golden_x: dont_care). A read past the end of an array that a reduced
# configuration leaves short gives x in the reference and any value in the
# netlist, and under golden_x: free the netlist would have to match every
# value, which the checker cannot decide. The x that a multiplexer's unused
# default leaves (x Const) is not among them, so such a job keeps the
# stricter golden_x: free. EQ_GOLDEN_X=free or dont_care sets it by hand.
EQ_X_FINDINGS = x Index|undriven|full_case|parallel_case
EQ_GOLDEN_X ?=

.PHONY: eqcheck

eqcheck:
	@test -f $(EQ_ROUTED) || { echo "eqcheck: no routed netlist $(EQ_ROUTED)"; exit 1; }
	@test -d $(EQ_STAGES) || { echo "eqcheck: no synthesis stages in $(EQ_STAGES)"; exit 1; }
	@rm -rf $(EQ_DIR)
	@mkdir -p $(EQ_DIR)/in
	@echo "eqcheck: arn_$(PNR_UNIT), routed netlist against the RTL in $(EQ_DIR)"
	gatesyn ref --top arn_$(PNR_UNIT) $(call syn_cfg_flag,$(PNR_UNIT)) $(addprefix --lib ,$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)) \
	  --ignore-assertions --findings $(EQ_DIR)/in/findings.txt -o $(EQ_DIR)/in/ref.v \
	  $(call syn_unit_files,$(PNR_UNIT)) > $(EQ_DIR)/ref.log 2>&1 || { tail -20 $(EQ_DIR)/ref.log; exit 1; }
	@x_lines=$$(grep -E '^($(EQ_X_FINDINGS)) ' $(EQ_DIR)/in/findings.txt); \
	  if [ -n "$(EQ_GOLDEN_X)" ]; then \
	    echo "eqcheck: golden_x is $(EQ_GOLDEN_X), as given"; echo $(EQ_GOLDEN_X) > $(EQ_DIR)/golden_x; \
	  elif [ -n "$$x_lines" ]; then \
	    echo "eqcheck: the reference names x, so golden_x is dont_care:"; echo "$$x_lines" | sed 's/^/  /'; \
	    grep '^warning ' $(EQ_DIR)/in/findings.txt | sed 's/^/  /'; \
	    echo dont_care > $(EQ_DIR)/golden_x; \
	  else echo free > $(EQ_DIR)/golden_x; fi
	cp $(EQ_ROUTED) $(EQ_DIR)/in/net.v
	cp -r $(EQ_STAGES) $(EQ_DIR)/in/stages
	@{ \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: arn_$(PNR_UNIT)"; \
	  echo "verilog_design2_top: arn_$(PNR_UNIT)"; \
	  echo "liberty_files: [$$(for f in $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS); do printf "'%s', " $$f; done | sed 's/, $$//')]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $$(cat $(EQ_DIR)/golden_x)"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "ignored_cells: [$$(for c in $(EQ_PHYSICAL); do printf "'%s', " "$$c"; done | sed 's/, $$//')]"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(EQ_WALL)"; \
	  echo "threads: $(SYN_THREADS)"; \
	  echo "report_json: report.json"; \
	} > $(EQ_DIR)/job.yaml
	cd $(EQ_DIR) && eqcheck --config job.yaml > eqcheck.log 2>&1; code=$$?; \
	  tail -5 eqcheck.log; echo "eqcheck: arn_$(PNR_UNIT) exit $$code"; test $$code = 0
