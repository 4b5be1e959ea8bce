# Layout of one top on ASAP7 under the stock flow

LNY_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
LNY_BUILD ?= small
LNY_TOP   ?= lny_router

export PLATFORM        = asap7
export DESIGN_NAME     = $(LNY_TOP)
export DESIGN_NICKNAME = $(LNY_TOP)_$(LNY_BUILD)

# Sources: the large list, plus the define for the small build. The flow
# takes the synthesized netlist, so these are read only for reference.
export VERILOG_FILES        = $(addprefix $(LNY_ROOT)/,$(filter %.sv,$(shell cat $(LNY_ROOT)/rtl/lny_large.f)))
export VERILOG_INCLUDE_DIRS = $(LNY_ROOT)/rtl
export VERILOG_DEFINES      = $(if $(filter small,$(LNY_BUILD)),-DLNY_BUILD_SMALL)
export SDC_FILE             = $(LNY_ROOT)/syn/constraints.sdc

# Slow corner for setup, fast corner for hold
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

# Per-corner and per-clock slacks, area and counts for the summary
export POST_FINAL_REPORT_TCL = $(LNY_ROOT)/syn/final_report.tcl

# Floorplan, per top
export CORE_UTILIZATION = 45
export PLACE_DENSITY    = 0.60

# Reset flops keep the netlist's one tie cell per value on their unused
# set or reset input, and layout splits the tie nets by place where their
# load needs it, rather than giving every flop a tie cell of its own
export SKIP_REPAIR_TIE_FANOUT = 1

ifeq ($(LNY_TOP),lny_router)
  # Register files in rows at the top and bottom edges, a channel beside
  # every pin edge (macro_rows.tcl)
  export CORE_UTILIZATION     = 35
  export PLACE_DENSITY        = 0.50
  export MACRO_PLACE_HALO     = 4 4
  export POST_MACRO_PLACE_TCL = $(LNY_ROOT)/syn/macro_rows.tcl
endif
ifeq ($(LNY_TOP),lny_switch)
  # At 40 % and 0.55 global routing ran out of tracks at the die edge
  # beside the input buffers' register files
  export CORE_UTILIZATION = 35
  export PLACE_DENSITY    = 0.50
endif
ifeq ($(LNY_TOP),lny_ni)
  # The reorder buffer's 32 register files left 3,407 routing faults at
  # their pin edges when packed 2 um apart, and 580 with a 5 um halo and
  # an M5 track along the inner end of their pins. They now go in rows as
  # in the router, on a die with room for four rows.
  export CORE_UTILIZATION     = 35
  export PLACE_DENSITY        = 0.50
  export MACRO_PLACE_HALO     = 4 4
  export POST_MACRO_PLACE_TCL = $(LNY_ROOT)/syn/macro_rows.tcl
endif
ifeq ($(LNY_TOP),lny_meso)
  # Few cells but hundreds of ports: the die must hold the pins
  export CORE_UTILIZATION = 25
endif
ifeq ($(LNY_TOP),lny_time)
  export CORE_UTILIZATION = 35
endif
