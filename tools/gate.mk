# Gate-level runs of the synthesized top on the simulator, outside CI

# Netlist of arn_top at the simulation configuration, built when missing
GATE_CFG = CFG_SIM
GATE_DIR = $(BUILD)/gate
GATE_NETLIST = $(GATE_DIR)/syn/arn_top/netlist.v
GATE_SYN_THREADS ?= 3

# ASAP7 cell models without timing, the macro models and the netlist. One
# build thread, because the default build of the netlist ran out of memory.
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_SIM_OPTS ?= --build-threads 1 --threads 1
GATE_SRC = $(GATE_SIM_OPTS) -nospecify -DARN_NETLIST $(addprefix -v ,$(GATE_CELLS)) \
	-F $(RTL_DIR)/macros.f $(abspath $(GATE_NETLIST)) $(CURDIR)/dv/top/arn_tb_top.sv
GATE_RTL_SRC = -F $(RTL_DIR)/macros.f -F $(RTL_DIR)/arn.f $(CURDIR)/dv/top/arn_tb_top.sv
GATE_PYPATH = $(CURDIR)/dv/gate:$(CURDIR)/dv/top:$(CURDIR)/dv
GATE_BENCH = $(GATE_DIR)/bench
GATE_SUITES = gate_top_rtl gate_top gate_reset
GATE_SEED ?= 1
GATE_TIME = /usr/bin/time -f "wall %e s, peak memory %M kB" -o time.txt

# A cocotb run on arn_tb_top: $(1) suite, $(2) test module, $(3) sources and options
define gate_cocotb
	@mkdir -p $(GATE_DIR)/sim/$(1)
	@rm -f $(GATE_DIR)/sim/$(1)/results.xml $(GATE_DIR)/sim/$(1)/exit_code
	@echo "gate: $(1) [$(2)] in $(GATE_DIR)/sim/$(1)"
	@cd $(GATE_DIR)/sim/$(1) && COCOTB_TEST_MODULES=$(2) COCOTB_TOPLEVEL=arn_tb_top \
	  COCOTB_RESULTS_FILE=results.xml COCOTB_RANDOM_SEED=$(GATE_SEED) \
	  PYGPI_PYTHON_BIN=$$(which $(PYTHON)) GPI_USERS="$(COCOTB_LIBPYTHON);$(COCOTB_ENTRY)" \
	  PYTHONPATH=$(GATE_PYPATH) $(GATE_TIME) \
	  poppy sim --timescale 1ns/1ps -vpi $(COCOTB_VPI) --seed $(GATE_SEED) --top arn_tb_top $(3) \
	  > sim.log 2>&1; echo $$? > exit_code
	@echo "gate: $(1) $$(cat $(GATE_DIR)/sim/$(1)/time.txt)"
endef

# A testbench beside arn_tb_top that needs no VPI, judged from its log: $(1) suite,
# $(2) its module, $(3) its source, $(4) the design's sources and options, $(5) test name
define gate_plain
	@mkdir -p $(GATE_DIR)/sim/$(1)
	@rm -f $(GATE_DIR)/sim/$(1)/results.xml $(GATE_DIR)/sim/$(1)/exit_code
	@echo "gate: $(1) [$(2)] in $(GATE_DIR)/sim/$(1)"
	@cd $(GATE_DIR)/sim/$(1) && $(GATE_TIME) \
	  poppy sim --timescale 1ns/1ps --seed $(GATE_SEED) $(4) $(abspath $(3)) \
	  --top arn_tb_top --top $(2) > sim.log 2>&1; echo $$? > exit_code
	@echo "gate: $(1) $$(cat $(GATE_DIR)/sim/$(1)/time.txt)"
	@$(PYTHON) dv/gate/log_results.py $(GATE_DIR)/sim/$(1) $(1) $(2).$(5) "PASS $(2)"
endef

.PHONY: gate gate-top gate-top-vpi gate-record gate-reset gate-rtl gate-netlist gate-bench

$(GATE_NETLIST):
	$(MAKE) synth SYN_CFG=$(GATE_CFG) BUILD=$(GATE_DIR) SYN_THREADS=$(GATE_SYN_THREADS) SYN_ALLOW_MISS=1

# The netlist must come from a run at the simulation configuration
gate-netlist: $(GATE_NETLIST)
	@grep -q "at configuration arn_pkg::$(GATE_CFG)$$" $(GATE_DIR)/syn/arn_top/synth.log || \
	  { echo "gate: $(GATE_NETLIST) was not synthesized at $(GATE_CFG)"; exit 1; }
	@echo "gate: netlist of arn_top at $(GATE_CFG), $$(grep -h FLOW-040 $(GATE_DIR)/syn/arn_top/summary.txt)"

gate-bench:
	$(PYTHON) dv/gate/replay.py bench $(GATE_BENCH)

# The top-level test on the RTL with its ports recorded, then the recording
# replayed on the netlist
gate-record: gate-bench
	$(call gate_cocotb,gate_top_rtl,test_gate,$(GATE_RTL_SRC) $(abspath $(GATE_BENCH))/arn_gate_recorder.sv --top arn_gate_recorder)

gate-top: gate-netlist gate-record
	@mkdir -p $(GATE_DIR)/sim/gate_top
	cp $(GATE_DIR)/sim/gate_top_rtl/ports.txt $(GATE_DIR)/sim/gate_top/ports.txt
	$(call gate_plain,gate_top,arn_gate_replay_tb,$(GATE_BENCH)/arn_gate_replay_tb.sv,$(GATE_SRC),replay_of_test_gate)

# The top-level test under cocotb on the netlist itself, which needs more memory
gate-top-vpi: gate-netlist
	$(call gate_cocotb,gate_top_vpi,test_gate,$(GATE_SRC))
	$(PYTHON) dv/scripts/check_results.py $(GATE_DIR)/sim dv/known_issues.txt gate_top_vpi

gate-reset: gate-netlist
	$(call gate_plain,gate_reset,arn_gate_reset_tb,dv/gate/arn_gate_reset_tb.sv,$(GATE_SRC),reset_from_unknown)

gate: gate-top gate-reset
	$(PYTHON) dv/scripts/check_results.py $(GATE_DIR)/sim dv/known_issues.txt $(GATE_SUITES)

# Both tests on the RTL, the top-level test by its replay, for comparison with the netlist
gate-rtl: gate-record
	@mkdir -p $(GATE_DIR)/sim/gate_top_replay_rtl
	cp $(GATE_DIR)/sim/gate_top_rtl/ports.txt $(GATE_DIR)/sim/gate_top_replay_rtl/ports.txt
	$(call gate_plain,gate_top_replay_rtl,arn_gate_replay_tb,$(GATE_BENCH)/arn_gate_replay_tb.sv,$(GATE_RTL_SRC),replay_of_test_gate)
	$(call gate_plain,gate_reset_rtl,arn_gate_reset_tb,dv/gate/arn_gate_reset_tb.sv,$(GATE_RTL_SRC),reset_from_unknown)
	$(PYTHON) dv/scripts/check_results.py $(GATE_DIR)/sim dv/known_issues.txt gate_top_rtl gate_top_replay_rtl gate_reset_rtl
