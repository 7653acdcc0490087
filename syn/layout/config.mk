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
LAYOUT_MACRO_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef) $(BLOCK_LEFS)
export ADDITIONAL_LIBS = $(LAYOUT_MACRO_LIBS) $(BLOCK_WC_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(LAYOUT_MACRO_LIBS) $(BLOCK_WC_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(LAYOUT_MACRO_LIBS) $(BLOCK_BC_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = $(or $(PNR_UTILIZATION),50)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = $(or $(PNR_DENSITY),0.60)

# HARDENED BLOCKS
# A unit that a parent run places as a block (PNR_BLOCK=1) keeps its supply
# grid and its signals on M5 and below. The parent's M6 straps reach its M5
# supply pins across it, and the parent's signals pass over it on M6 and M7.
ifeq ($(PNR_BLOCK),1)
export PDN_TCL = $(LAYOUT_DIR)/block_pdn.tcl
export MAX_ROUTING_LAYER = M5
endif

# A run with blocks gets the path stem of each block's abstract in
# PNR_BLOCK_VIEWS (results folder and module), with the LEF, the timing model
# of each corner and the GDS of the routed block beside it.
ifneq ($(strip $(PNR_BLOCK_VIEWS)),)
BLOCK_LEFS = $(addsuffix .lef,$(PNR_BLOCK_VIEWS))
BLOCK_WC_LIBS = $(addsuffix _WC.lib,$(PNR_BLOCK_VIEWS))
BLOCK_BC_LIBS = $(addsuffix _BC.lib,$(PNR_BLOCK_VIEWS))
export ADDITIONAL_GDS = $(foreach view,$(PNR_BLOCK_VIEWS),$(dir $(view))6_final.gds)
export PDN_TCL = $(LAYOUT_DIR)/top_pdn.tcl
export MACRO_ROWS_HALO_X = 5
export MACRO_ROWS_HALO_Y = 5
export MACRO_PLACE_HALO = 5 5
export CORE_MARGIN = 4
endif

# Unit ports run to some thousands of pins, so pins may take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The memory port unit has about 2,600 port bits on a small core, so its pins
# keep a free track between them and use M6 and M7 as well as M4 and M5.
ifeq ($(PNR_RUN),dma_large)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
endif

# Rows keep 10 um from the fakeregfile_128x64 macros of the memory port unit,
# the PE row controller and traceback, because at 2 um the supply via stacks of
# the first M5 straps hemmed in the macro pins. Their register-file macros also
# keep M5 off their pin column (regfile_pins.tcl). Traceback left 360
# violations on M4 at the pin edge of its store macros without this.
ifneq ($(filter $(PNR_RUN),dma_large pea_row_large tbk_large),)
export MACRO_PLACE_HALO = 10 10
export MACRO_ROWS_HALO_X = 10
export MACRO_ROWS_HALO_Y = 10
export POST_MACRO_PLACE_TCL = $(LAYOUT_DIR)/regfile_pins.tcl
endif

# The filter's fakeregfile macros were packed 2 um apart with their pin edges
# facing, and routing left 3,573 violations there in the large build and 1,523
# in the small. Its macros and rows keep 10 um from a pin edge, with M5 off the
# pin column, and 2 um above and below, where no pin leaves, so that the core
# holds them at 40% (35% for the small build, a block on four layers).
ifneq ($(filter $(PNR_RUN),flt_large flt_small),)
export MACRO_PLACE_HALO = 10 2
export MACRO_ROWS_HALO_X = 10
export MACRO_ROWS_HALO_Y = 2
export POST_MACRO_PLACE_TCL = $(LAYOUT_DIR)/regfile_pins.tcl
endif

# The buffer's macros are placed as four stacked lines of bank pairs, with the
# port band in the middle and the pins on the side edges of that band. The core
# is tall enough for a band of free rows between the two lines of each half.
ifneq ($(filter $(PNR_RUN),glb_large glb_small),)
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)/glb_macros.tcl
export PRE_IO_PLACEMENT_TCL = $(LAYOUT_DIR)/glb_pins.tcl
endif
ifeq ($(PNR_RUN),glb_small)
export CORE_ASPECT_RATIO = 1.27
endif
ifeq ($(PNR_RUN),glb_large)
export CORE_ASPECT_RATIO = 3.4
endif

# The reset is timed from clock tree synthesis on, once placement has buffered it.
export PRE_CTS_TCL = $(LAYOUT_DIR)/time_resets.tcl

# The repair and timing report after clock tree synthesis run in the hook that
# follows it, once the port delays are counted from the clock tree.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(LAYOUT_DIR)/port_latency.tcl

# Hold is repaired with a margin, because routed parasitics and the routed
# clock tree end below the estimate.
export HOLD_SLACK_MARGIN = 20

# With 20 ps the path finder, sequencer and PE row controller ended at -14, -4
# and -5 ps of hold at BC after routing, on register pairs of the limit unit,
# FIFOs and windows. They passed with a 60 ps margin before hold was repaired
# after routing, and keep it.
ifneq ($(filter $(PNR_RUN),gpf_large seq_large pea_row_large),)
export HOLD_SLACK_MARGIN = 60
endif

# Hold is repaired once more on the extracted wires of the routed design,
# because the estimate of global routing does not bound the routed hold slack.
export POST_DETAIL_ROUTE_TCL = $(LAYOUT_DIR)/routed_hold.tcl

# Per-corner reports and the count of unrouted nets for the report check.
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/final_checks.tcl

# RUN TIME OF THE SMALL BUILD
# The whole small build has some 880,000 cells and 478 macros. An earlier run
# spent 54 minutes in global placement and ran out of its time in clock tree
# synthesis, so these settings trade some timing repair for a run of about
# four hours on 4 cores.
ifeq ($(PNR_RUN),top_small)
# Timing-driven placement buffers the whole netlist again at every reweighting
# step, and repair after clock tree synthesis corrects the paths anyway.
export GPL_TIMING_DRIVEN = 0

# Each repair pass fixes the worst path and then only the worst 5% of the
# violating endpoints, because a pass over all of them is the longest part of
# floorplan and clock tree repair on a block of this size.
export TNS_END_PERCENT = 5
export SKIP_LAST_GASP = 1

# The router stops after 30 passes to bound its time. Violations left then
# fail the run and are reported.
export DETAILED_ROUTE_END_ITERATION = 30
endif
