# Layout of one unit of the small build, or of a top, in the OpenROAD flow on ASAP7.
# DESIGN_NAME and SYNTH_NETLIST_FILES come from the make call.

LAYOUT_DIR := $(patsubst %/,%,$(dir $(realpath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM = asap7
export DESIGN_NAME ?= ly_tbcrc
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(LAYOUT_DIR)/constraints.sdc

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros of the wrappers
LAYOUT_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeram_64x22 fakeram_256x64 fakeram7_64x256
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 5 5

# Floorplan
#
# Units with thousands of interface pins are sized by their pin count, not by
# their cells, so these get a square die of their own (side in um, about 0.1 um
# of edge for each pin).
export PLACE_DENSITY ?= 0.60
LAYOUT_DIE_ly_sched = 200
LAYOUT_DIE_ly_reg = 170
LAYOUT_DIE_ly_jobq = 190
LAYOUT_DIE_ly_mem = 80
LAYOUT_DIE_ly_result_mux = 30
# The whole small top, or the reduced top (one context, four UEs) of the file
# list rtl/ly_reduced.f, as LAYOUT_BUILD says
LAYOUT_BUILD ?= small
LAYOUT_DIE_ly_top_small = 1000
LAYOUT_DIE_ly_top_reduced = 800
LAYOUT_DIE_ly_top = $(LAYOUT_DIE_ly_top_$(LAYOUT_BUILD))
LAYOUT_DIE = $(LAYOUT_DIE_$(DESIGN_NAME))

# The context banks are mostly macros (198), which stand in columns of their
# own hook. Each slice of bits faces a channel of standard cells between its two
# banks' columns, and each channel holds two slices, one above the other, on a
# die of 895 by 312 um. The channels share the room by the square of the macro
# pins that face them (LAYOUT_CHANNEL_POWER), about 32 um beside the one-port
# macros and 14 um beside the register files, and 6 um above and below the
# columns (LAYOUT_MACRO_MARGIN_Y) take the ports' wires to them. With 18 and 12 um
# channels and no such room, global routing stayed over capacity beside the
# middle one-port macros, and on a square die of 666 um the clock tree was 29
# levels deep. The timing-driven passes of global placement took 25 minutes
# without moving the few cells, so they are off. The clock tree is built
# balanced (tools/layout.mk), and the ports see the clock latency of a neighbour
# on the slice's tree at each corner (see the SDC). The fast corner's 250 ps is
# the slow corner's soonest arrival (475 ps) scaled by the ratio of the clock
# buffers' delays at the two corners (0.52). The routed tree reaches its
# registers after 326 to 393 ps at the fast corner, so the fast corner's input
# hold gets less credit than its tree gives. Hold is repaired with a margin of 100 ps,
# because the routed tree comes out about 80 ps earlier than its estimate at
# global routing, and outputs repaired to the usual 20 ps missed hold by 57 ps at
# the fast corner once routed. Setup is repaired with a margin of 80 ps, because
# the inputs' hold buffers cost the slow corner's input paths about 40 ps more
# once routed (-40.2 ps with the usual 20 ps). A hold margin of 120 ps ran out of
# buffers in clock-tree synthesis.
LAYOUT_DIE_SIZE_ly_ctx = 895 312
LAYOUT_PORT_LATENCY_ly_ctx = 525
LAYOUT_PORT_LATENCY_EARLY_ly_ctx = 250
LAYOUT_HOLD_MARGIN_ly_ctx = 100
LAYOUT_SETUP_MARGIN_ly_ctx = 80
export LAYOUT_PORT_LATENCY = $(LAYOUT_PORT_LATENCY_$(DESIGN_NAME))
export LAYOUT_PORT_LATENCY_EARLY = $(LAYOUT_PORT_LATENCY_EARLY_$(DESIGN_NAME))
LAYOUT_MACRO_COLUMNS = ly_ctx
ifneq ($(filter $(DESIGN_NAME),$(LAYOUT_MACRO_COLUMNS)),)
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)/macro_columns.tcl
endif
ifeq ($(DESIGN_NAME),ly_ctx)
export GPL_TIMING_DRIVEN = 0
export LAYOUT_MACRO_MARGIN_Y = 6
export LAYOUT_CHANNEL_POWER = 2
endif

LAYOUT_DIE_SIZE = $(or $(LAYOUT_DIE_SIZE_$(DESIGN_NAME)),$(if $(LAYOUT_DIE),$(LAYOUT_DIE) $(LAYOUT_DIE)))
ifneq ($(LAYOUT_DIE_SIZE),)
export DIE_AREA = 0 0 $(LAYOUT_DIE_SIZE)
export CORE_AREA = 2 2 $(shell echo $$(( $(word 1,$(LAYOUT_DIE_SIZE)) - 2 ))) $(shell echo $$(( $(word 2,$(LAYOUT_DIE_SIZE)) - 2 )))
else
export CORE_UTILIZATION ?= $(or $(LAYOUT_UTILIZATION_$(DESIGN_NAME)),30)
endif

# The small top is sized by its 646 RAM macros, which its own hook stands in
# columns, and keeps standard cells a little further from their pin edges. Its
# global placement runs without the timing- and routability-driven passes,
# because on its 600,000 cells these took over 40 minutes without easing the
# congested spots. Repair after clock-tree synthesis met setup and hold without
# them. At 740 um the global router still finds the die too congested.
ifeq ($(DESIGN_NAME),ly_top)
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)/ly_top_macros.tcl
export MACRO_ROWS_HALO_X = 3
export PLACE_DENSITY = 0.32
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0
endif

# Timing repair
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = $(or $(LAYOUT_HOLD_MARGIN_$(DESIGN_NAME)),20)
export SETUP_SLACK_MARGIN = $(or $(LAYOUT_SETUP_MARGIN_$(DESIGN_NAME)),20)

# Settings in the router's own options
include $(LAYOUT_DIR)/../tools/layout.mk

# Hooks
export PRE_CTS_TCL = $(LAYOUT_DIR)/timing_reset.tcl
export POST_CTS_TCL = $(LAYOUT_DIR)/repair_hold.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/final_report.tcl
