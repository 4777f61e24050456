# Arneb-ATTN build and test entry points

PYTHON ?= python3
BUILD ?= build
SEED ?= 1

include tools/flow.mk

RTL_FILES = $(addprefix rtl/,$(shell cat rtl/arn.f))

# Simulation suites: top, test modules, Python path, sources and options
SUITES = top

SUITE_top_TOP = arn_tb_top
SUITE_top_MODULES = test_main
SUITE_top_PYPATH = $(CURDIR)/dv/top:$(CURDIR)/dv
SUITE_top_SRC = -F $(CURDIR)/rtl/macros.f -F $(CURDIR)/rtl/arn.f $(CURDIR)/dv/top/arn_tb_top.sv

.PHONY: all lint lint-verilator lint-slang test elab model clean $(addprefix sim-,$(SUITES))

all: lint test elab

lint: lint-verilator lint-slang

lint-verilator:
	@echo "lint: Verilator -Wall on arn_top"
	verilator --lint-only -Wall lint/verilator.vlt $(MACRO_MODELS) $(RTL_FILES) --top-module arn_top

lint-slang:
	@echo "lint: slang on arn_top"
	slang --top arn_top $(MACRO_MODELS) $(RTL_FILES)

$(addprefix sim-,$(SUITES)): sim-%:
	$(call cocotb_sim,$(CURDIR)/$(BUILD)/sim/$*,$(SUITE_$*_TOP),$(SUITE_$*_MODULES),$(SUITE_$*_PYPATH),$(SUITE_$*_SRC),$(SEED))

test: $(addprefix sim-,$(SUITES))
	$(PYTHON) dv/scripts/check_results.py $(BUILD)/sim dv/known_issues.txt $(SUITES)

elab:
	@echo "elab: whole design, no latches, loops, undriven or multiply driven nets"
	$(ELAB_CMD)

model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)
