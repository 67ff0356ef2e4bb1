# Bzura layout configuration for ASAP7

export PLATFORM = asap7
export DESIGN_NAME ?= bza_awc_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Name the synthesis build of the unit's block
UNIT_SYN_LIST ?= rtl/bza_awc_syn.f
SYN_FILE_LIST := $(PROJECT_DIR)/$(UNIT_SYN_LIST)
export VERILOG_FILES = $(addprefix $(PROJECT_DIR)/,$(shell sed -e '/^[[:space:]]*+/d' \
	-e '/^[[:space:]]*$$/d' $(SYN_FILE_LIST)))
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl/include
export SDC_FILE = $(PROJECT_DIR)/syn/bza.sdc
export SYNTH_MEMORY_MAX_BITS = 4096

# Add the RAM macros
# The read-recovery block's sense buffer also uses the one-port macro.
RAM_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeram7_256x256
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Add the units placed as blocks
# The Makefile names the abstract, timing models and GDS of each block that
# an earlier layout made.
export ADDITIONAL_LEFS += $(UNIT_BLOCK_LEFS)
export ADDITIONAL_GDS = $(UNIT_BLOCK_GDS)

# Keep the grid of a block below M6
# A block's own grid stops at M5, so the grid of the unit around it can cross
# it on M6 and drop to its M5 pins. The platform's grid for such a unit joins
# no register file, so it is extended from the plain grid here.
ifneq ($(UNIT_BLOCK_LEFS),)
export PDN_TCL = $(PROJECT_DIR)/syn/pdn_blocks.tcl
endif
ifeq ($(UNIT_IS_BLOCK),1)
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
endif

# Time the slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(UNIT_BLOCK_WC_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(UNIT_BLOCK_BC_LIBS)

# Size the floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55

# Leave room at the register-file pins
# Each register file has over 200 pins on M4 along its left edge. The
# register files are placed in columns by script, each facing a 14 um
# channel, and the halo keeps cells out of the channels. The units with the
# most of them get a larger core, so that the columns fit inside it and leave
# room for the logic on the right.
export MACRO_PLACE_HALO = 8 2
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/syn/macro_columns.tcl
ifneq ($(filter $(DESIGN_NAME),bza_shadow_map bza_gc_table),)
export CORE_UTILIZATION = 28
endif
ifeq ($(DESIGN_NAME),bza_gc_erase)
export CORE_UTILIZATION = 25
endif

# Fit four one-port macros in a column
# bza_rr_sense has 16 macros of 84 um, which are nearly all of its area. At
# the default utilization its core is 343 um high, a column holds only three
# and the sixth column leaves no room for the logic.
ifeq ($(DESIGN_NAME),bza_rr_sense)
export CORE_UTILIZATION = 35
endif

# Leave room for the decoder's lanes between its 53 register files
# bza_rr_ldpc takes its 64 check-node lanes as blocks, which the macro placer
# places with their halos between the register-file columns. With every
# column on the left, the router stopped after four passes with 6,774 DRC
# violations and unrouted nets, nearly all on M6 over the columns, so the
# columns face the middle from both sides.
ifeq ($(DESIGN_NAME),bza_rr_ldpc)
export CORE_UTILIZATION = 25
export MACRO_COLUMNS_FACING = 1

# Repair hold with a margin for the router's detours
# The posterior register files need about 300 ps of hold at their write-data
# pins. Repaired to 0 ps before routing, one of them ended 20 ps short.
export HOLD_SLACK_MARGIN = 30
endif

# Give the hold repair more buffers where it ran out
# The decoder, the journal writer and the apply engine have the most input
# and register-file paths to repair, and at the default limit their layouts
# kept up to 72 ps of hold short at the fast corner.
HOLD_BUFFER_UNITS = bza_journal_wr bza_rr_ldpc bza_apply
ifneq ($(filter $(DESIGN_NAME),$(HOLD_BUFFER_UNITS)),)
export HOLD_BUFFER_PERCENT = 45
export PRE_CTS_TCL = $(PROJECT_DIR)/syn/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PROJECT_DIR)/syn/hold_buffers.tcl
endif

# Stop the router after 20 passes
# The units that route close in under 10 passes. A layout still open after
# 20 fails there rather than running the default 64 passes.
export DETAILED_ROUTE_END_ITERATION = 20

# Report each corner and the wiring after the final timing
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/syn/pnr_final.tcl
