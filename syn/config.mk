# Bzura-AWC layout configuration for ASAP7

export PLATFORM = asap7
export DESIGN_NAME ?= bza_awc_top
export DESIGN_NICKNAME ?= bza_awc

PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Name the synthesis build
SYN_FILE_LIST := $(PROJECT_DIR)/rtl/bza_awc_syn.f
export VERILOG_FILES = $(addprefix $(PROJECT_DIR)/,$(shell sed -e '/^[[:space:]]*+/d' \
	-e '/^[[:space:]]*$$/d' $(SYN_FILE_LIST)))
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl/include
export SDC_FILE = $(PROJECT_DIR)/syn/bza_awc.sdc
export SYNTH_MEMORY_MAX_BITS = 4096

# Add the register-file macros
RAM_MACROS = fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Time the slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Size the floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2
