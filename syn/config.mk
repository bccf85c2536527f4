# Houilles-LVP flow configuration

export PLATFORM = asap7
export DESIGN_NAME ?= hlv_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

HLV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export VERILOG_FILES = $(addprefix $(HLV_ROOT)/,$(shell cat $(HLV_ROOT)/rtl/hlv.f)) \
                       $(HLV_ROOT)/syn/hlv_top_layout.sv
export VERILOG_DEFINES = -D SYNTHESIS -D HLV_MACROS
export SDC_FILE = $(HLV_ROOT)/syn/constraint.sdc

# Lay out every unit at the layout configuration
# hlv_top keeps its default configuration for the full-size synthesis, and a
# unit without a Cfg parameter ignores the override.
ifneq ($(DESIGN_NAME),hlv_top)
export VERILOG_TOP_PARAMS = Cfg hlv_pkg::HlvCfgLayout
endif

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL ?= 1
export ADDER_MAP_FILE :=

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Register-file macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55

# Space the unit pins one track apart, because the unit interfaces are wide
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Give four units more room
# At 40% hlv_train_lane and hlv_train_walk have more ports than pin slots,
# hlv_lookup leaves global routing congested, and the macros of hlv_table need
# the space of their channels. At 20% hlv_train_walk, which has 2,280 ports and
# few cells, still leaves two spacing violations between its pins.
ifneq ($(filter $(DESIGN_NAME),hlv_train_lane hlv_table),)
export CORE_UTILIZATION = 30
endif
ifeq ($(DESIGN_NAME),hlv_train_walk)
export CORE_UTILIZATION = 15
endif
ifeq ($(DESIGN_NAME),hlv_lookup)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
endif

# Open channels between the register-file macros
# The platform cuts the rows 2 um around every macro, so macros 4 um apart left
# the repeaters of wires that cross the array no legal site.
ifeq ($(DESIGN_NAME),hlv_table)
export MACRO_PLACE_HALO = 4 2
export MACRO_ROWS_HALO_X = 1
export MACRO_ROWS_HALO_Y = 1
endif
