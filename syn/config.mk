export PLATFORM = asap7
export DESIGN_NAME ?= bw_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
export SDC_FILE = $(SYN_DIR)bw_top.sdc
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# ELEMENTS AND PARENTS
# An element (LAYOUT_ELEMENT=1) is laid out to become a macro of its parent. Its grid and ring stop at
# M5, where its power pins are, and its signals stay at M5 and below, so the parent can run its own M6
# stripes over it and connect to the element's M5 grid there.
ifeq ($(LAYOUT_ELEMENT),1)
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MIN_ROUTING_LAYER = M2
export MAX_ROUTING_LAYER = M5
endif

# A parent names the abstract folders of its elements in LAYOUT_ABSTRACTS. Each folder holds one
# element's LEF, its Liberty models at WC and BC, and its GDS.
ABSTRACT_LEFS = $(foreach dir,$(LAYOUT_ABSTRACTS),$(wildcard $(dir)/*.lef))
ABSTRACT_GDS = $(foreach dir,$(LAYOUT_ABSTRACTS),$(wildcard $(dir)/*.gds))
ABSTRACT_LIBS_WC = $(foreach dir,$(LAYOUT_ABSTRACTS),$(wildcard $(dir)/*_WC.lib))
ABSTRACT_LIBS_BC = $(foreach dir,$(LAYOUT_ABSTRACTS),$(wildcard $(dir)/*_BC.lib))
ifneq ($(strip $(LAYOUT_ABSTRACTS)),)
export PDN_TCL = $(abspath $(SYN_DIR))/pdn_parent.tcl
export LAYOUT_ELEMENT_CELLS = $(basename $(notdir $(ABSTRACT_LEFS)))
export ADDITIONAL_LEFS += $(ABSTRACT_LEFS)
export ADDITIONAL_GDS += $(ABSTRACT_GDS)
endif

# The automatic macro placer took 6 minutes on the 56 macros of bw_spm and foresaw 4,575 wires too
# many in the passages between them, so that unit places them in fixed columns with a channel on the
# pin side of each.
MACRO_PLACEMENT_bw_spm = $(abspath $(SYN_DIR))/macro_columns.tcl

# The 64 elements of bw_mx stand in a grid as in the RTL's array, with 10 um channels between them.
# The automatic placer left channels of uneven width, some of which the power grid could not reach.
MACRO_PLACEMENT_bw_mx = $(abspath $(SYN_DIR))/macro_grid.tcl
# The eight pipelines of bw_ggu stand in a 3 by 3 grid with 40 um channels, wide enough for the
# dispatch and collector cells between them.
MACRO_PLACEMENT_bw_ggu = $(abspath $(SYN_DIR))/macro_grid.tcl
MACRO_GRID_CHANNEL_bw_ggu = 40
# The ten probe lanes of bw_tile stand in the same grid.
MACRO_PLACEMENT_bw_tile = $(abspath $(SYN_DIR))/macro_grid.tcl
export MACRO_GRID_CHANNEL = $(or $(MACRO_GRID_CHANNEL_$(DESIGN_NAME)),10)
export MACRO_PLACEMENT_TCL = $(MACRO_PLACEMENT_$(DESIGN_NAME))

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(ABSTRACT_LIBS_WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(ABSTRACT_LIBS_BC)

# FLOORPLAN
# bw_mx at 40 percent had a die of 587 um and a clock tree of 496 to 734 ps at WC. At 60 percent the
# die is 480 um and every input needs less hold padding.
UTILIZATION_bw_mx = 60
UTILIZATION_bw_ggu = 55
# bw_smp at 40 percent had a core of 860 um a side, with 32 RAMs and five elements, and a clock tree
# of 667 to 1,056 ps at WC.
UTILIZATION_bw_smp = 60
# bw_spm at 40 percent had a die of 723 um and a clock tree of 809 to 836 ps at WC. At 50 percent the
# die is about 645 um, and the macro columns still leave about 250 um in the middle for the arbiter
# and the response crossbar, which a higher utilization would squeeze into a region too narrow to route.
UTILIZATION_bw_spm = 50
# The macros of bw_vec (its eight elements and 18 RAMs) take about half of its core at 60 percent.
UTILIZATION_bw_vec = 60
export CORE_UTILIZATION ?= $(or $(UTILIZATION_$(DESIGN_NAME)),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55

# HOLD REPAIR CAP
# Hold repair stops at 20 percent of the instances in added buffers. Where the unit's tree is much
# longer than the 40 ps that the minimum input delays count from, every input needs padding of about
# the tree's latency, which runs past that cap, so such a unit names a higher one and the hooks go on
# with the same margin.
HOLD_BUFFER_PERCENT_bw_mx = 50
HOLD_BUFFER_PERCENT_bw_ggu = 50
HOLD_BUFFER_PERCENT_bw_tile = 50
HOLD_BUFFER_PERCENT_bw_smp = 50
HOLD_BUFFER_PERCENT_bw_spm = 50
HOLD_BUFFER_PERCENT_bw_vec = 50
ifneq ($(HOLD_BUFFER_PERCENT_$(DESIGN_NAME)),)
export HOLD_BUFFER_PERCENT = $(HOLD_BUFFER_PERCENT_$(DESIGN_NAME))
export POST_CTS_TCL = $(abspath $(SYN_DIR))/hold_cts.tcl
export POST_GLOBAL_ROUTE_TCL = $(abspath $(SYN_DIR))/hold_grt.tcl
endif

# TIMING REPAIR
# Hold is repaired 20 ps past zero, because the repair after global routing is timed on estimated
# wires and the detailed routes at BC came out up to 29 ps shorter in delay.
export HOLD_SLACK_MARGIN = 20
export TNS_END_PERCENT = 100

# REPORTS
# Per-corner slack, area and unrouted nets for the layout table.
export POST_FINAL_REPORT_TCL = $(abspath $(SYN_DIR))/pnr_report.tcl
