# Layout settings for ASAP7

# Take DESIGN_NAME, SYNTH_NETLIST_FILES and SDC_FILE from the command line,
# so that every unit goes through the flow from this one file
export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)

# Macros behind the RAM wrappers, as the macro file list names them
ARN_MACROS = $(basename $(notdir $(shell cat $(dir $(DESIGN_CONFIG))../rtl/macros.f)))
export ADDITIONAL_LEFS = $(foreach m,$(ARN_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(ARN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Settings of one unit, where it needs its own (syn/<unit>.mk)
-include $(dir $(DESIGN_CONFIG))$(DESIGN_NAME).mk

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2

# Put the macros' M4 pins on the tracks that reach them, and keep the
# router's M4 to M5 vias out of the macros once the power grid is in
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))place_macros.tcl
export POST_PDN_TCL = $(dir $(DESIGN_CONFIG))macro_via_block.tcl

# Repair hold to 20 ps above zero, a margin for the difference between
# the router's parasitics and sign-off extraction at the fast corner
export HOLD_SLACK_MARGIN ?= 20
