# Arneb-ATTN build and test entry points

PYTHON ?= python3
BUILD ?= build
SEED ?= 1

include tools/flow.mk
include tools/synth.mk

RTL_DIR ?= $(CURDIR)/rtl
RTL_FILES = $(addprefix rtl/,$(shell cat rtl/arn.f))

# Simulation suites: top, test modules, Python path, sources and options
# The longest suites come first, so that make -j starts them first
SUITES = top_resize top_resize_pool top_random top unit_alloc_hz unit_qk_smx top_local top_fp8 top_rings top_epochs top_fork top_perf

SUITE_unit_alloc_hz_TOP = arn_alloc_hz_tb
SUITE_unit_alloc_hz_MODULES = test_alloc_hz
SUITE_unit_alloc_hz_PYPATH = $(CURDIR)/dv/unit/alloc_hz:$(CURDIR)/dv
SUITE_unit_alloc_hz_SRC = -F $(CURDIR)/dv/unit/alloc_hz/files.f

SUITE_unit_qk_smx_TOP = arn_qk_smx_tb
SUITE_unit_qk_smx_MODULES = test_qk_smx
SUITE_unit_qk_smx_PYPATH = $(CURDIR)/dv/unit/qk_smx:$(CURDIR)/dv
SUITE_unit_qk_smx_SRC = -F $(CURDIR)/dv/unit/qk_smx/files.f

SUITE_top_TOP = arn_tb_top
SUITE_top_MODULES = test_main,test_review
SUITE_top_PYPATH = $(CURDIR)/dv/top:$(CURDIR)/dv
SUITE_top_SRC = -F $(RTL_DIR)/macros.f -F $(RTL_DIR)/arn.f $(CURDIR)/dv/top/arn_tb_top.sv

SUITE_top_local_TOP = arn_tb_top
SUITE_top_local_MODULES = test_local
SUITE_top_local_PYPATH = $(CURDIR)/dv/top:$(CURDIR)/dv
SUITE_top_local_SRC = $(SUITE_top_SRC)

SUITE_top_fp8_TOP = arn_tb_top
SUITE_top_fp8_MODULES = test_fp8
SUITE_top_fp8_PYPATH = $(CURDIR)/dv/top:$(CURDIR)/dv
SUITE_top_fp8_SRC = $(SUITE_top_SRC)

SUITE_top_rings_TOP = arn_tb_top
SUITE_top_rings_MODULES = test_rings
SUITE_top_rings_PYPATH = $(SUITE_top_PYPATH)
SUITE_top_rings_SRC = $(SUITE_top_SRC)

SUITE_top_random_TOP = arn_tb_top
SUITE_top_random_MODULES = test_random
SUITE_top_random_PYPATH = $(SUITE_top_PYPATH)
SUITE_top_random_SRC = $(SUITE_top_SRC)

SUITE_top_epochs_TOP = arn_tb_top
SUITE_top_epochs_MODULES = test_epochs
SUITE_top_epochs_PYPATH = $(SUITE_top_PYPATH)
SUITE_top_epochs_SRC = $(SUITE_top_SRC)

SUITE_top_fork_TOP = arn_tb_top
SUITE_top_fork_MODULES = test_fork
SUITE_top_fork_PYPATH = $(SUITE_top_PYPATH)
SUITE_top_fork_SRC = $(SUITE_top_SRC)

SUITE_top_perf_TOP = arn_tb_top
SUITE_top_perf_MODULES = test_throughput
SUITE_top_perf_PYPATH = $(SUITE_top_PYPATH)
SUITE_top_perf_SRC = $(SUITE_top_SRC)

SUITE_top_resize_TOP = arn_tb_top
SUITE_top_resize_MODULES = test_resize
SUITE_top_resize_PYPATH = $(SUITE_top_PYPATH)
SUITE_top_resize_SRC = $(SUITE_top_SRC)

SUITE_top_resize_pool_TOP = arn_tb_top
SUITE_top_resize_pool_MODULES = test_pool_resize
SUITE_top_resize_pool_PYPATH = $(SUITE_top_PYPATH)
SUITE_top_resize_pool_SRC = $(SUITE_top_SRC)

# Suites outside CI: each job of a 32,768-token window reads 1,026 pages
LONG_SUITES = top_local_long

SUITE_top_local_long_TOP = arn_tb_top
SUITE_top_local_long_MODULES = test_local_long
SUITE_top_local_long_PYPATH = $(CURDIR)/dv/top:$(CURDIR)/dv
SUITE_top_local_long_SRC = $(SUITE_top_SRC)

SUITE_top_perf_long_TOP = arn_tb_top
SUITE_top_perf_long_MODULES = test_throughput_long
SUITE_top_perf_long_PYPATH = $(SUITE_top_PYPATH)
SUITE_top_perf_long_SRC = $(SUITE_top_SRC)
LONG_SUITES += top_perf_long

.PHONY: all lint lint-verilator lint-slang test elab mutants model clean sim-top-verilator sim-verilator coverage-verilator $(addprefix sim-,$(SUITES) $(LONG_SUITES)) $(addprefix sim-verilator-,$(SUITES))

all: lint test elab

lint: lint-verilator lint-slang

lint-verilator:
	@echo "lint: Verilator -Wall on arn_top"
	verilator --lint-only -Wall lint/verilator.vlt $(MACRO_MODELS) $(RTL_FILES) --top-module arn_top

lint-slang:
	@echo "lint: slang on arn_top"
	slang --top arn_top $(MACRO_MODELS) $(RTL_FILES)

$(addprefix sim-,$(SUITES) $(LONG_SUITES)): sim-%:
	$(call cocotb_sim,$(CURDIR)/$(BUILD)/sim/$*,$(SUITE_$*_TOP),$(SUITE_$*_MODULES),$(SUITE_$*_PYPATH),$(SUITE_$*_SRC),$(SEED))

# The suites on Verilator from a random start, with assertions and line and
# branch coverage (outside CI: each build takes minutes)
COVERAGE_PREFIXES = rtl/units rtl/common

$(addprefix sim-verilator-,$(SUITES)): sim-verilator-%:
	$(PYTHON) dv/top/run_verilator.py run $(CURDIR)/$(BUILD)/verilator $* $(SUITE_$*_TOP) \
	  $(SUITE_$*_MODULES) $(SUITE_$*_PYPATH) $(SEED) -- $(SUITE_$*_SRC)

sim-top-verilator: sim-verilator-top

sim-verilator: $(addprefix sim-verilator-,$(SUITES))
	$(PYTHON) dv/scripts/check_results.py $(BUILD)/verilator dv/known_issues.txt $(SUITES)

coverage-verilator:
	$(PYTHON) dv/top/run_verilator.py coverage $(CURDIR)/$(BUILD)/verilator $(SUITES) --prefix $(COVERAGE_PREFIXES)

test: $(addprefix sim-,$(SUITES))
	$(PYTHON) dv/scripts/check_results.py $(BUILD)/sim dv/known_issues.txt $(SUITES)

# Units whose drawn mutants are all killed, proved equivalent or waived; their share runs in CI
MUTANT_UNITS = alloc,hz,qk,smx,app,bt,cmd,csr,fch,mrg,pv
MUTANT_JOBS ?= 6

mutants:
	$(PYTHON) dv/scripts/mutants.py run --units $(MUTANT_UNITS) --jobs $(MUTANT_JOBS)

elab:
	@echo "elab: whole design, no latches, loops, undriven or multiply driven nets"
	$(ELAB_CMD)

model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)
