# Houilles-LVP flow configuration

export PLATFORM = asap7
export DESIGN_NAME ?= hlv_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export HLV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export SDC_FILE = $(HLV_ROOT)/syn/constraint.sdc

# The selective-replay engine has a file list of its own and no macros
# It keeps its default configuration unless REPLAY_LAYOUT is set.
ifneq ($(filter hlv_replay%,$(DESIGN_NAME)),)
export VERILOG_FILES = $(addprefix $(HLV_ROOT)/,$(shell cat $(HLV_ROOT)/rtl/hlv_replay.f))
export VERILOG_DEFINES = -D SYNTHESIS
# The 512-register decoders unroll past slang's default limit
# Instance caching makes the eight register banks one module, so ABC maps the
# bank once. Without it read_slang gives every instance a module of its own.
export SYNTH_SLANG_ARGS = --unroll-limit=65536 --disable-instance-caching=false
ifneq ($(REPLAY_LAYOUT),)
export VERILOG_TOP_PARAMS = Cfg hlv_replay_pkg::HlvReplayCfgLayout
endif
else
export VERILOG_FILES = $(addprefix $(HLV_ROOT)/,$(shell cat $(HLV_ROOT)/rtl/hlv.f)) \
                       $(HLV_ROOT)/syn/hlv_top_layout.sv
export VERILOG_DEFINES = -D SYNTHESIS -D HLV_MACROS

# Lay out every unit at the layout configuration
# hlv_top keeps its default configuration for the full-size synthesis, and a
# unit without a Cfg parameter ignores the override.
ifneq ($(DESIGN_NAME),hlv_top)
export VERILOG_TOP_PARAMS = Cfg hlv_pkg::HlvCfgLayout
endif
endif

# Lay out a unit placed once per thread with the parameters of another thread
# Its results go to a folder of their own, named after the thread.
ifneq ($(HLV_THREAD),)
export VERILOG_TOP_PARAMS += Thread $(HLV_THREAD)
export DESIGN_NICKNAME = $(DESIGN_NAME)_thread$(HLV_THREAD)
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

# Repair timing with a margin
# Detailed routing moves the slack of placement and global routing by a few
# picoseconds either way, so the repair aims 10 ps past zero.
export SETUP_SLACK_MARGIN ?= 10
export HOLD_SLACK_MARGIN ?= 10

# Repair timing after the clock tree in a hook of our own
# The hook may use the hold buffer cells, which the platform keeps unused, for
# the delay chains of the inputs that a block port can reach.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(HLV_ROOT)/syn/hlv_cts_repair.tcl

# Space the unit pins one track apart, because the unit interfaces are wide
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Give three units more room
# At 40% hlv_train_lane and hlv_train_walk have more ports than pin slots, and
# hlv_lookup leaves global routing congested. At 20% hlv_train_walk, which has
# 2,280 ports and few cells, still leaves two spacing violations between its
# pins.
ifeq ($(DESIGN_NAME),hlv_train_lane)
export CORE_UTILIZATION = 30
endif
ifeq ($(DESIGN_NAME),hlv_train_walk)
export CORE_UTILIZATION = 15
endif
ifeq ($(DESIGN_NAME),hlv_lookup)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
endif

# Keep two tracks between the pins of the units with few ports
# On one track of spacing the pin placer put clk_i and rst_ni of
# hlv_replay_select and hlv_replay_token side by side on M4, and clk_i of
# hlv_alloc between line_change_i[25] and [26] on M5, and the router kept a
# metal spacing violation between their wires in every iteration.
# hlv_replay_ctx has as few pins and takes the same setting.
ifneq ($(filter hlv_alloc hlv_replay_select hlv_replay_token hlv_replay_ctx,$(DESIGN_NAME)),)
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
endif

# Place the register-file macros of hlv_table in groups of four
# The table has no flops, so its ports are timed from the clock at a macro and
# every input goes straight to a macro pin. Each group of four faces a pin
# channel and a row gap where its eight clock pins meet. The platform cuts the
# rows 1 um around every macro, so the channels keep rows for the clock leaf
# and the repeaters of wires that cross the array. At 35% the core leaves a
# ring of about 15 um around the array for the port buffers.
ifeq ($(DESIGN_NAME),hlv_table)
export CORE_UTILIZATION = 35
export MACRO_PLACEMENT_TCL = $(HLV_ROOT)/syn/hlv_table_macros.tcl
export MACRO_ROWS_HALO_X = 1
export MACRO_ROWS_HALO_Y = 1
export IO_CONSTRAINTS = $(HLV_ROOT)/syn/hlv_table_io.tcl
export PRE_CTS_TCL = $(HLV_ROOT)/syn/hlv_table_cts.tcl

# Aim the hold repair 20 ps past zero
# The inputs run across the macro array, whose wires change most from
# placement to routing parasitics.
export HOLD_SLACK_MARGIN = 20
endif
