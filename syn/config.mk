# Layout of one top on ASAP7 under the stock flow

LNY_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
LNY_BUILD ?= small

export PLATFORM        = asap7
export DESIGN_NAME     ?= lny_router
export DESIGN_NICKNAME ?= $(DESIGN_NAME)_$(LNY_BUILD)

# Sources: the large list, plus the define for the small build
export VERILOG_FILES        = $(addprefix $(LNY_ROOT)/,$(filter %.sv,$(shell cat $(LNY_ROOT)/rtl/lny_large.f)))
export VERILOG_INCLUDE_DIRS = $(LNY_ROOT)/rtl
export VERILOG_DEFINES      = $(if $(filter small,$(LNY_BUILD)),-DLNY_BUILD_SMALL)
export SYNTH_HDL_FRONTEND   = slang
export SDC_FILE             = $(LNY_ROOT)/syn/constraints.sdc

# Slow corner for timing closure, fast corner for hold
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Register-file macros behind lny_ram. Their Liberty has one corner only,
# so both corners time the macros alike.
REGFILES               = fakeregfile_64x64 fakeregfile_128x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(REGFILES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(REGFILES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60
