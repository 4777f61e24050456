# Arneb-ATTN build and test entry points

PYTHON ?= python3
BUILD ?= build
SEED ?= 1

include tools/flow.mk
include tools/synth.mk
include tools/gate.mk

RTL_DIR ?= $(CURDIR)/rtl
RTL_FILES = $(addprefix rtl/,$(shell cat rtl/arn.f))

# Simulation suites: top, test modules, Python path, sources and options.
# CI runs them on Verilator, the longest first by their Verilator run times, so
# that make -j starts them first. The longest test modules are split into parts
# (see SPLITS below), so that no suite holds up the end of a run
SUITES = top_random_505 top_random_909 top_random_808 top_resize_pool top_local_1 top_local top_resize_pool_1 \
  top_chunk_1 top_chunk_3 top_chunk_2 top_chunk top_chunk_errors_1 top_chunk_errors_2 top_chunk_errors top_chunk_perf top_random_chunk_1 top_random_chunk_2 top_fork top_accounting top_epoch_load top_epoch_load_2 top_epoch_load_1 top_epoch_load_3 top_cow top_fp8 top_resize_1 top_resize top top_local_2 top_epochs top_gaps top_errors_3 top_resize_3 \
  top_random_global top_random_606 top_resize_2 top_local_3 top_local_4 top_perf top_2 top_rings top_fp8_2 \
  top_1 top_resize_pool_2 top_epochs_1 top_gaps_1 top_errors top_random_404 top_errors_2 top_errors_1 \
  top_fp8_1 top_random_union unit_qk_smx unit_qk_smx_small unit_alloc_hz unit_csr unit_cmd

SUITE_unit_alloc_hz_TOP = arn_alloc_hz_tb
SUITE_unit_alloc_hz_MODULES = test_alloc_hz
SUITE_unit_alloc_hz_PYPATH = $(CURDIR)/dv/unit/alloc_hz:$(CURDIR)/dv
SUITE_unit_alloc_hz_SRC = -F $(CURDIR)/dv/unit/alloc_hz/files.f

SUITE_unit_csr_TOP = arn_csr_tb
SUITE_unit_csr_MODULES = test_csr
SUITE_unit_csr_PYPATH = $(CURDIR)/dv/unit/csr:$(CURDIR)/dv
SUITE_unit_csr_SRC = -F $(CURDIR)/dv/unit/csr/files.f

SUITE_unit_cmd_TOP = arn_cmd_tb
SUITE_unit_cmd_MODULES = test_cmd
SUITE_unit_cmd_PYPATH = $(CURDIR)/dv/unit/cmd:$(CURDIR)/dv
SUITE_unit_cmd_SRC = -F $(CURDIR)/dv/unit/cmd/files.f


SUITE_unit_qk_smx_TOP = arn_qk_smx_tb
SUITE_unit_qk_smx_MODULES = test_qk_smx
SUITE_unit_qk_smx_PYPATH = $(CURDIR)/dv/unit/qk_smx:$(CURDIR)/dv
SUITE_unit_qk_smx_SRC = -F $(CURDIR)/dv/unit/qk_smx/files.f

# The same tests on a top that sets the units to the layout configuration
SUITE_unit_qk_smx_small_TOP = arn_qk_smx_small_tb
SUITE_unit_qk_smx_small_MODULES = test_qk_smx
SUITE_unit_qk_smx_small_PYPATH = $(SUITE_unit_qk_smx_PYPATH)
SUITE_unit_qk_smx_small_SRC = $(SUITE_unit_qk_smx_SRC) $(CURDIR)/dv/unit/qk_smx/arn_qk_smx_small_tb.sv
sim-unit_qk_smx_small sim-verilator-unit_qk_smx_small: export QK_SMX_HEAD_DIM = 16
sim-unit_qk_smx_small sim-verilator-unit_qk_smx_small: export QK_SMX_HEADS_PER_PASS = 1

SUITE_top_TOP = arn_tb_top
SUITE_top_MODULES = test_main,test_review
SUITE_top_PYPATH = $(CURDIR)/dv/top:$(CURDIR)/dv
SUITE_top_SRC = -F $(RTL_DIR)/macros.f -F $(RTL_DIR)/arn.f $(CURDIR)/dv/top/arn_tb_top.sv

# A suite that runs on another suite's top, Python path and sources: $(1) the
# new suite, $(2) the suite it follows, $(3) its test modules (those of $(2)
# when empty)
define suite_like
SUITE_$(1)_TOP = $$(SUITE_$(2)_TOP)
SUITE_$(1)_MODULES = $$(or $(3),$$(SUITE_$(2)_MODULES))
SUITE_$(1)_PYPATH = $$(SUITE_$(2)_PYPATH)
SUITE_$(1)_SRC = $$(SUITE_$(2)_SRC)
endef

# Its module list holds a comma, so it is set here rather than through suite_like
SUITE_top_local_TOP = arn_tb_top
SUITE_top_local_MODULES = test_local,test_holds
SUITE_top_local_PYPATH = $(SUITE_top_PYPATH)
SUITE_top_local_SRC = $(SUITE_top_SRC)

$(eval $(call suite_like,top_fp8,top,test_fp8))

$(eval $(call suite_like,top_rings,top,test_rings))

# The random mix runs one suite a seed, so that its long seeds run side by side,
# and a last suite checks what the seeds reached together
RANDOM_FULL_SEEDS = 404 505 606 808 909
RANDOM_SEED_SUITES = $(addprefix top_random_,$(RANDOM_FULL_SEEDS)) top_random_global
RANDOM_SUITES = $(RANDOM_SEED_SUITES) top_random_union

$(foreach s,$(RANDOM_SUITES),$(eval $(call suite_like,$(s),top,test_random)))
$(foreach n,$(RANDOM_FULL_SEEDS),$(eval sim-top_random_$(n) sim-verilator-top_random_$(n): export COCOTB_TEST_FILTER := test_random_full_seed_$(n)))
sim-top_random_global sim-verilator-top_random_global: export COCOTB_TEST_FILTER := test_random_seed_
sim-top_random_union sim-verilator-top_random_union: export COCOTB_TEST_FILTER := test_random_union_of_seeds
sim-top_random_union: $(addprefix sim-,$(RANDOM_SEED_SUITES))
sim-verilator-top_random_union: $(addprefix sim-verilator-,$(RANDOM_SEED_SUITES))

# All of the random suites
sim-top_random: $(addprefix sim-,$(RANDOM_SUITES))
	$(PYTHON) dv/scripts/check_results.py $(BUILD)/sim dv/known_issues.txt $(RANDOM_SUITES)

$(eval $(call suite_like,top_epochs,top,test_epochs))

$(eval $(call suite_like,top_epoch_load,top,test_epoch_load))

$(eval $(call suite_like,top_fork,top,test_fork))

$(eval $(call suite_like,top_cow,top,test_cow_timing))
$(eval $(call suite_like,top_accounting,top,test_accounting))

$(eval $(call suite_like,top_gaps,top,test_gaps))

$(eval $(call suite_like,top_perf,top,test_throughput))

$(eval $(call suite_like,top_resize,top,test_resize))

$(eval $(call suite_like,top_resize_pool,top,test_pool_resize))

$(eval $(call suite_like,top_errors,top,test_errors))

$(eval $(call suite_like,top_chunk,top,test_chunk))

$(eval $(call suite_like,top_chunk_errors,top,test_chunk_errors))

$(eval $(call suite_like,top_chunk_perf,top,test_chunk_perf))

# The random mix with chunk jobs, one suite a seed
RANDOM_CHUNK_SEEDS = 1 2
$(foreach n,$(RANDOM_CHUNK_SEEDS),$(eval $(call suite_like,top_random_chunk_$(n),top,test_random)))
$(foreach n,$(RANDOM_CHUNK_SEEDS),$(eval sim-top_random_chunk_$(n) sim-verilator-top_random_chunk_$(n): export COCOTB_TEST_FILTER := test_random_chunk_seed_$(n)(?!\d)))

# Parts of the longest suites. Part N of suite S runs the tests that SPLIT_S_N
# names, and S itself runs every other test of its modules, so that a new test
# always runs somewhere. A test filter given in the environment (as the mutant
# runs give) takes the place of these, so `make sim-S` then runs the named tests
# of all of S's modules
SPLIT_top_gaps_1 = test_gap_resize_fp8_layers
SPLIT_top_errors_1 = test_remap_header_read_error test_remap_entry_read_error
SPLIT_top_errors_2 = test_remap_entry_write_error test_remap_header_write_error
SPLIT_top_errors_3 = test_grow_remap_read_error test_remap_other_table_errors test_open_walk_errors test_fork_walk_errors
SPLIT_top_fp8_1 = test_fp8_head_counts_mixed test_random_landing
SPLIT_top_fp8_2 = test_fp8_random_mix test_fp8_local_layers test_late_page_bf16
SPLIT_top_resize_1 = test_window_commit_fences
SPLIT_top_resize_2 = test_fork_waits_for_remap
SPLIT_top_resize_3 = test_r3_shrink_old_jobs_queued test_s5_shrink_bubble
SPLIT_top_local_1 = test_local_positions test_local_long_history test_local_window_limits
SPLIT_top_local_2 = test_local_random
SPLIT_top_local_3 = test_local_four_rings test_local_window_32768 test_local_reservation_retry
SPLIT_top_local_4 = test_local_slide_reuse
SPLIT_top_1 = test_s2_interleaved_read_beats test_long_history
SPLIT_top_2 = test_latency_cold test_latency_cold_no_slower_than_release test_interleaved_sequences test_s2_interleaved_sys_beats test_s3_two_closes test_r1_slow_sys_fast_kv test_latency_warm
SPLIT_top_epochs_1 = test_commit_ack_output_traffic
SPLIT_top_epoch_load_1 = test_commit_ack_under_load_slow_writes
SPLIT_top_epoch_load_2 = test_epoch_change_no_bubble_under_load
SPLIT_top_epoch_load_3 = test_shrink_remap_no_bubble_shared_lines
SPLIT_top_resize_pool_1 = test_m2_resize_back_and_forth
SPLIT_top_resize_pool_2 = test_r11_ack_every_change
SPLIT_top_chunk_1 = test_chunk_vs_tokens_global_fp8
SPLIT_top_chunk_2 = test_chunk_vs_tokens_global_bf16 test_chunk_vs_tokens_local_fp8
SPLIT_top_chunk_3 = test_chunk_vs_tokens_local_bf16 test_chunk_positions test_chunk_crosses_sinks test_chunk_after_fork
SPLIT_top_chunk_errors_1 = test_p5_slides_tracker_full
SPLIT_top_chunk_errors_2 = test_p2_read_error_first_pass test_p4_resize_race
SPLITS = $(patsubst SPLIT_%,%,$(filter SPLIT_%,$(.VARIABLES)))

# A filter that matches a test's full name (module.test) for the names given
empty :=
space := $(empty) $(empty)
names_regex = \.($(subst $(space),|,$(strip $(1))))(?!\w)

split_base = $(patsubst %_$(lastword $(subst _, ,$(1))),%,$(1))
$(foreach p,$(SPLITS),$(eval $(call suite_like,$(p),$(call split_base,$(p)))))
$(foreach p,$(SPLITS),$(eval sim-$(p) sim-verilator-$(p): export COCOTB_TEST_FILTER ?= $$(call names_regex,$$(SPLIT_$(p)))))
split_bases = $(sort $(foreach p,$(SPLITS),$(call split_base,$(p))))
parts_of = $(foreach p,$(SPLITS),$(if $(filter $(1),$(call split_base,$(p))),$(p)))
$(foreach b,$(split_bases),$(eval sim-$(b) sim-verilator-$(b): export COCOTB_TEST_FILTER ?= ^(?!.*$$(call names_regex,$$(foreach p,$$(call parts_of,$(b)),$$(SPLIT_$$(p)))))))

# Suites outside CI, on the simulator or on Verilator: each job of a
# 32,768-token window reads 1,026 pages
LONG_SUITES = top_local_long

$(eval $(call suite_like,top_local_long,top,test_local_long))

$(eval $(call suite_like,top_perf_long,top,test_throughput_long))
LONG_SUITES += top_perf_long

# Window and pool changes under traffic whose suites keep shorter tests in CI
$(eval $(call suite_like,top_resize_long,top,test_resize_long))
LONG_SUITES += top_resize_long

$(eval $(call suite_like,top_gaps_long,top,test_gaps_long))
LONG_SUITES += top_gaps_long

$(eval $(call suite_like,top_chunk_perf_long,top,test_chunk_perf_long))
LONG_SUITES += top_chunk_perf_long

# The simulator's share of make test: the smoke set of the mutant runs
# (TOP_SMOKE in dv/scripts/mutants.py) and a short test of each top-level suite,
# in a suite named after the suite it comes from. The unit suites, the read-rate
# suite and the pool-resize suite have no test short enough on the simulator
# for CI, so they run there in make regress only
EVENT_top = test_s3_two_opens
EVENT_top_local = test_close_read_error
EVENT_top_fp8 = test_fp8_append_corners
EVENT_top_rings = test_rings_weighted_backpressure
EVENT_top_random = test_random_seed_202
EVENT_top_epochs = test_commit_ack_idle
EVENT_top_fork = test_s3_fork_and_close
EVENT_top_cow = test_cow_timing_fp8
EVENT_top_accounting = test_cold_table_reads_lead
EVENT_top_gaps = test_gap_fork_bad_param
EVENT_top_resize = test_s4_commit_during_open
EVENT_top_errors = test_slide_entry_write_error
EVENT_LISTS = $(patsubst EVENT_%,%,$(filter EVENT_top%,$(.VARIABLES)))
SHORT_SUITES = $(addsuffix _short,$(EVENT_LISTS))
# The longest first, as for SUITES: make test starts them before the Verilator suites
EVENT_SUITES = top_smoke top_random_short top_resize_short \
  $(filter-out top_random_short top_resize_short,$(SHORT_SUITES))

$(eval $(call suite_like,top_random_short,top,test_random))
$(foreach b,$(filter-out top_random,$(EVENT_LISTS)),$(eval $(call suite_like,$(b)_short,$(b))))
$(foreach b,$(EVENT_LISTS),$(eval sim-$(b)_short: export COCOTB_TEST_FILTER = $$(call names_regex,$$(EVENT_$(b)))))

SMOKE_FILTER = $(shell $(PYTHON) -c 'import sys; sys.path[:0] = ["dv/scripts"]; import mutants; print(mutants.TOP_SMOKE)')
$(eval $(call suite_like,top_smoke,top))
sim-top_smoke: export COCOTB_TEST_FILTER = $(or $(SMOKE_FILTER),$(error no smoke set read from dv/scripts/mutants.py))

.PHONY: sim-top_random all lint lint-verilator lint-slang test regress elab mutants model formal clean sim-top-verilator sim-verilator coverage-verilator coverage $(addprefix sim-,$(SUITES) $(LONG_SUITES) $(EVENT_SUITES)) $(addprefix sim-verilator-,$(SUITES)) $(addprefix sim-verilator-,$(LONG_SUITES))

all: lint test elab

lint: lint-verilator lint-slang

lint-verilator:
	@echo "lint: Verilator -Wall on arn_top"
	verilator --lint-only -Wall lint/verilator.vlt $(MACRO_MODELS) $(RTL_FILES) --top-module arn_top

lint-slang:
	@echo "lint: slang on arn_top"
	slang --top arn_top $(MACRO_MODELS) $(RTL_FILES)

$(addprefix sim-,$(sort $(SUITES) $(LONG_SUITES) $(EVENT_SUITES))): sim-%:
	$(call cocotb_sim,$(CURDIR)/$(BUILD)/sim/$*,$(SUITE_$*_TOP),$(SUITE_$*_MODULES),$(SUITE_$*_PYPATH),$(SUITE_$*_SRC),$(SEED))

# The suites on Verilator from a random start, with assertions and line and
# branch coverage. Suites of one top share its model, which is built first.
# Coverage counts the shipped RTL (rtl/macros holds simulation models of the
# macros), and the suites on the top-level testbench sample the test plan's
# cover points
COVERAGE_PREFIXES = rtl/units rtl/common rtl/top rtl/pkg
COVERAGE_EXCLUSIONS = dv/coverage_exclusions.txt
COVER_SUITES = $(foreach s,$(SUITES),$(if $(filter arn_tb_top,$(SUITE_$(s)_TOP)),$(s)))
VERILATOR_TOPS = $(sort $(foreach s,$(SUITES),$(SUITE_$(s)_TOP)))
first_suite_of = $(firstword $(foreach s,$(SUITES),$(if $(filter $(1),$(SUITE_$(s)_TOP)),$(s))))

.PHONY: $(addprefix verilator-model-,$(VERILATOR_TOPS))
$(addprefix verilator-model-,$(VERILATOR_TOPS)): verilator-model-%:
	$(PYTHON) dv/top/run_verilator.py build $(CURDIR)/$(BUILD)/verilator $* -- $(SUITE_$(call first_suite_of,$*)_SRC)

.SECONDEXPANSION:
$(addprefix sim-verilator-,$(SUITES) $(LONG_SUITES)): sim-verilator-%: verilator-model-$$(SUITE_$$*_TOP)
	$(PYTHON) dv/top/run_verilator.py run $(CURDIR)/$(BUILD)/verilator $* $(SUITE_$*_TOP) \
	  $(SUITE_$*_MODULES) $(SUITE_$*_PYPATH) $(SEED) -- $(SUITE_$*_SRC)

sim-top-verilator: sim-verilator-top

sim-verilator: $(addprefix sim-verilator-,$(SUITES))
	$(PYTHON) dv/scripts/check_results.py $(BUILD)/verilator dv/known_issues.txt $(SUITES)

# Every suite on Verilator with coverage, and the simulator's share, then the
# result check of both. The simulator's suites come first in the list, because
# they run several times longer than the Verilator suites, but its top-level
# suites wait for the Verilator model of arn_tb_top, so that the model's compile,
# which every top-level Verilator suite waits for, gets the free job slots first
test: $(addprefix sim-,$(EVENT_SUITES)) $(addprefix sim-verilator-,$(SUITES))
	@status=0; \
	$(PYTHON) dv/scripts/check_results.py $(BUILD)/verilator dv/known_issues.txt $(SUITES) || status=1; \
	$(PYTHON) dv/scripts/check_results.py $(BUILD)/sim dv/known_issues.txt $(EVENT_SUITES) || status=1; \
	exit $$status

ifneq ($(filter test,$(MAKECMDGOALS)),)
$(addprefix sim-,$(filter top%,$(EVENT_SUITES))): | $(addprefix verilator-model-,$(filter arn_tb_top,$(VERILATOR_TOPS)))
endif

# Line, branch and cover-point coverage of the Verilator runs of make test,
# which must already be in BUILD; a missing suite fails the target
coverage:
	$(PYTHON) dv/top/run_verilator.py coverage $(CURDIR)/$(BUILD)/verilator $(SUITES) \
	  --prefix $(COVERAGE_PREFIXES) --exclusions $(COVERAGE_EXCLUSIONS) --cover $(COVER_SUITES) \
	  --known dv/known_issues.txt

coverage-verilator: coverage

# Every suite of make test on the simulator, outside CI, before each release
regress: $(addprefix sim-,$(SUITES))
	$(PYTHON) dv/scripts/check_results.py $(BUILD)/sim dv/known_issues.txt $(SUITES)

# The top of a suite, for scripts
suite-top-%:
	@echo $(SUITE_$*_TOP)

# Units whose drawn mutants are all killed, proved equivalent or waived; their share runs in CI
MUTANT_UNITS = alloc,hz,qk,smx,app,bt,cmd,csr,fch,mrg,pv
MUTANT_JOBS ?= 6

# MUTANT_IDS adds rows by id, so MUTANT_UNITS= MUTANT_IDS=5,9 runs those two alone
MUTANT_IDS ?=

mutants:
	$(PYTHON) dv/scripts/mutants.py run --units=$(MUTANT_UNITS) --ids=$(MUTANT_IDS) --jobs $(MUTANT_JOBS)

# Formal proofs at small sizes, each as <folder>/<sby file>:<task> under formal/
FORMAL_PROOFS = alloc_hz/alloc_hz.sby:prove alloc_hz/alloc_hz.sby:cover wrr/wrr.sby:prove \
	fch/ready.sby:prove fch/ready.sby:cover fch/freelist.sby:prove

formal:
	bash formal/run_proofs.sh $(CURDIR)/$(BUILD)/formal $(FORMAL_PROOFS)

elab:
	@echo "elab: whole design, no latches, loops, undriven or multiply driven nets"
	$(ELAB_CMD)

model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)
