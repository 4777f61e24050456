# Tool commands for simulation, elaboration and synthesis

PYTHON ?= python3
COCOTB_VPI = $(shell cocotb-config --lib-name-path vpi icarus)
COCOTB_LIBPYTHON = $(shell $(PYTHON) -m cocotb_tools.config --libpython)
COCOTB_ENTRY = $(shell $(PYTHON) -m cocotb_tools.config --pygpi-entry-point)

MACRO_MODELS = $(addprefix rtl/,$(shell cat rtl/macros.f))

# cocotb on the simulator: $(1) build folder, $(2) top, $(3) test modules,
# $(4) Python path, $(5) sources and options, $(6) seed
define cocotb_sim
	@mkdir -p $(1)
	@rm -f $(1)/results.xml $(1)/exit_code
	@echo "sim: $(2) [$(3)] in $(1)"
	@cd $(1) && COCOTB_TEST_MODULES=$(3) COCOTB_TOPLEVEL=$(2) \
	  COCOTB_RESULTS_FILE=results.xml COCOTB_RANDOM_SEED=$(6) \
	  PYGPI_PYTHON_BIN=$$(which $(PYTHON)) GPI_USERS="$(COCOTB_LIBPYTHON);$(COCOTB_ENTRY)" \
	  PYTHONPATH=$(4) \
	  poppy sim --timescale 1ns/1ps -vpi $(COCOTB_VPI) --seed $(6) --top $(2) $(5) \
	  > sim.log 2>&1; echo $$? > exit_code
endef

# Elaboration check of the whole design
ELAB_CMD = gatesyn lint --top arn_top --rules chip --no-latches \
	$(foreach m,$(MACRO_MODELS),--ours $(m)) $(addprefix rtl/,$(shell cat rtl/arn.f))

# The flow tools that CI needs on the machine
FLOW_TOOLS = poppy gatesyn

check-flow-tools:
	@for tool in $(FLOW_TOOLS); do \
	  command -v $$tool >/dev/null 2>&1 || { echo "missing tool $$tool"; exit 1; }; \
	done
	@echo "flow tools present: $(FLOW_TOOLS)"
