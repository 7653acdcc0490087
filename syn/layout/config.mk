# Layout settings for the stock flow on ASAP7. The make target pnr sets the run
# (PNR_TOP, PNR_RUN, PNR_NETLIST and the floorplan figures) in the environment.

LAYOUT_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
PROJECT_DIR := $(abspath $(LAYOUT_DIR)/../..)

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_RUN)

# DESIGN
# Synthesis runs before the flow, so the flow starts from its netlist.
export VERILOG_FILES = $(PNR_NETLIST)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(LAYOUT_DIR)/hsl_layout.sdc

# MACROS
# Every SRAM and register file that the RAM wrapper can map to, as modelled in rtl/models.
LAYOUT_MACROS := $(sort $(basename $(notdir $(wildcard $(PROJECT_DIR)/rtl/models/fake*.v))))
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = $(or $(PNR_UTILIZATION),50)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = $(or $(PNR_DENSITY),0.60)

# Unit ports run to some thousands of pins, so pins may take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The reset is timed from clock tree synthesis on, once placement has buffered it.
export PRE_CTS_TCL = $(LAYOUT_DIR)/time_resets.tcl

# Hold is repaired with a margin, because routed parasitics end below the estimate.
export HOLD_SLACK_MARGIN = 20

# Per-corner reports and the count of unrouted nets for the report check.
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/final_checks.tcl
