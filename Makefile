# Houilles-LVP build targets

SHELL := /bin/bash
ROOT := $(abspath .)
BUILD ?= $(ROOT)/build
RTL_FILES := $(shell cat rtl/hlv.f)
REPLAY_FILES := $(shell cat rtl/hlv_replay.f)
VERILATOR_LINT := verilator --lint-only -Wall -Irtl
YOSYS ?= yosys
FLOW_HOME ?= /opt/orfs/flow

CHECKS := lint test elab formal mutants coverage

.PHONY: ci $(CHECKS) synth budget pnr gls workloads targets model benefit clean

# Run the checks side by side with make -k -j -O ci, as .ci/run does
ci: $(CHECKS)
	@echo "$(words $(CHECKS)) passed, 0 failed"

# Lint both shipped builds: the full-size block and the layout configuration
lint:
	@echo "lint: verilator hlv_top"
	$(VERILATOR_LINT) -f rtl/hlv.f --top-module hlv_top
	@echo "lint: verilator hlv_top_layout"
	$(VERILATOR_LINT) -f rtl/hlv.f syn/hlv_top_layout.sv --top-module hlv_top_layout
	@echo "lint: slang hlv_top"
	slang -q -f rtl/hlv.f --top hlv_top
	@echo "lint: slang hlv_top_layout"
	slang -q -f rtl/hlv.f syn/hlv_top_layout.sv --top hlv_top_layout
	@echo "lint: verilator hlv_replay_top"
	$(VERILATOR_LINT) -f rtl/hlv_replay.f --top-module hlv_replay_top
	@echo "lint: verilator hlv_replay_top_layout"
	$(VERILATOR_LINT) -f rtl/hlv_replay.f syn/hlv_replay_top_layout.sv --top-module hlv_replay_top_layout
	@echo "lint: slang hlv_replay_top"
	slang -q -f rtl/hlv_replay.f --top hlv_replay_top
	@echo "lint: slang hlv_replay_top_layout"
	slang -q -f rtl/hlv_replay.f syn/hlv_replay_top_layout.sv --top hlv_replay_top_layout
	@echo "lint: passed"

test:
	BUILD_DIR=$(BUILD)/test COVERAGE_DIR=$(BUILD)/test/coverage dv/run_all.sh

# Measure over the data that the tests leave
coverage: test
	COVERAGE_DIR=$(BUILD)/test/coverage BUILD_DIR=$(BUILD)/coverage dv/coverage/run.sh

elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -p "\
	  read_verilog -lib syn/macro_stubs.v; \
	  read_slang -D SYNTHESIS -D HLV_MACROS $(RTL_FILES) --top hlv_top; \
	  hierarchy -check -top hlv_top; proc; flatten; opt_clean; \
	  check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; \
	  stat"
	@grep -A3 "Number of cells" $(BUILD)/elab/yosys.log | head -4
	@# The engine's 512-register decoders unroll past slang's default limit
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys_replay.log -p "\
	  read_slang -D SYNTHESIS --unroll-limit=65536 $(REPLAY_FILES) --top hlv_replay_top; \
	  hierarchy -check -top hlv_replay_top; proc; flatten; opt_clean; \
	  check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; \
	  stat"
	@grep -A3 "Number of cells" $(BUILD)/elab/yosys_replay.log | head -4
	@echo "elab: passed"

# Synthesize both tops at full size and fail on a negative slack
# make synth SYNTH_TOPS=hlv_replay_top synthesizes the engine alone.
SYNTH_TOPS ?= hlv_top hlv_replay_top
synth:
	@set -o pipefail; for top in $(SYNTH_TOPS); do \
	  echo "synth: $$top"; \
	  mkdir -p $(BUILD)/synth/$$top && cd $(BUILD)/synth/$$top && \
	  TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
	    DESIGN_NAME=$$top synth && \
	  DESIGN_NAME=$$top HLV_ROOT=$(ROOT) FLOW_HOME=$(FLOW_HOME) \
	    openroad -no_init -exit $(ROOT)/syn/synth_timing.tcl | tee timing.rpt || exit 1; \
	  cd $(ROOT); \
	done

# Derive the unit boundary times and hold times from each block synthesized at
# its layout configuration, into syn/budget_hlv_top.sdc and
# syn/budget_hlv_replay_top.sdc
BUDGET_PREDICTOR_UNITS := hlv_validate hlv_conf hlv_ctx hlv_alloc hlv_vpq hlv_train_queue \
  hlv_train_walk hlv_train_lane hlv_lookup hlv_table
BUDGET_REPLAY_UNITS := hlv_replay_token hlv_replay_rename hlv_replay_window hlv_replay_select \
  hlv_replay_ctx
budget:
	@mkdir -p $(BUILD)/budget/hlv_top $(BUILD)/budget/hlv_replay_top
	cd $(BUILD)/budget/hlv_top && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(ROOT)/syn/config.mk DESIGN_NAME=hlv_top_layout SYNTH_MINIMUM_KEEP_SIZE=0 synth
	cd $(BUILD)/budget/hlv_replay_top && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(ROOT)/syn/config.mk DESIGN_NAME=hlv_replay_top REPLAY_LAYOUT=1 \
	  SYNTH_MINIMUM_KEEP_SIZE=0 synth
	@set -e; for half in "hlv_top hlv_top_layout $(BUDGET_PREDICTOR_UNITS)" \
	    "hlv_replay_top hlv_replay_top $(BUDGET_REPLAY_UNITS)"; do \
	  set -- $$half; block=$$1; top=$$2; shift 2; \
	  netlist=$(BUILD)/budget/$$block/results/asap7/$$top/base/1_2_yosys.v; \
	  echo "budget: hold margins of $$top"; \
	  BUDGET_NETLIST=$$netlist BUDGET_TOP=$$top BUDGET_UNITS="$$*" \
	    BUDGET_HOLD_OUTPUT=$(BUILD)/budget/$$block/hold.txt HLV_ROOT=$(ROOT) FLOW_HOME=$(FLOW_HOME) \
	    openroad -no_init -exit syn/budget_hold.tcl; \
	  echo "budget: boundary times of $$top"; \
	  BUDGET_NETLIST=$$netlist BUDGET_TOP=$$top BUDGET_UNITS="$$*" \
	    BUDGET_HOLD_DATA=$(BUILD)/budget/$$block/hold.txt \
	    BUDGET_OUTPUT=$(ROOT)/syn/budget_$$block.sdc HLV_ROOT=$(ROOT) FLOW_HOME=$(FLOW_HOME) \
	    openroad -no_init -exit syn/budget.tcl; \
	done

# Lay out each unit at the layout configuration, then check every unit
# The engine's units take HlvReplayCfgLayout through REPLAY_LAYOUT. A unit
# placed once per thread is laid out for each thread, the second time through
# HLV_THREAD. Every list can be emptied, so make pnr PNR_UNITS=
# PNR_THREAD_UNITS= lays out the engine alone.
PNR_UNITS ?= hlv_validate hlv_conf hlv_ctx hlv_alloc hlv_vpq hlv_train_queue hlv_train_walk \
  hlv_train_lane hlv_lookup hlv_table
PNR_THREAD_UNITS ?= hlv_train_queue hlv_train_lane
PNR_REPLAY_UNITS ?= hlv_replay_token hlv_replay_rename hlv_replay_window hlv_replay_select \
  hlv_replay_ctx
pnr:
	@for unit in $(PNR_UNITS); do \
	  echo "pnr: laying out $$unit"; \
	  mkdir -p $(BUILD)/pnr/$$unit; \
	  (cd $(BUILD)/pnr/$$unit && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(ROOT)/syn/config.mk DESIGN_NAME=$$unit > flow.log 2>&1) || \
	    echo "pnr: flow FAILED for $$unit, see $(BUILD)/pnr/$$unit/flow.log"; \
	done
	@for unit in $(PNR_THREAD_UNITS); do \
	  echo "pnr: laying out $${unit} for thread 1"; \
	  mkdir -p $(BUILD)/pnr/$${unit}_thread1; \
	  (cd $(BUILD)/pnr/$${unit}_thread1 && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(ROOT)/syn/config.mk DESIGN_NAME=$$unit HLV_THREAD=1 > flow.log 2>&1) || \
	    echo "pnr: flow FAILED for $${unit} thread 1, see $(BUILD)/pnr/$${unit}_thread1/flow.log"; \
	done
	@for unit in $(PNR_REPLAY_UNITS); do \
	  echo "pnr: laying out $$unit"; \
	  mkdir -p $(BUILD)/pnr/$$unit; \
	  (cd $(BUILD)/pnr/$$unit && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(ROOT)/syn/config.mk DESIGN_NAME=$$unit REPLAY_LAYOUT=1 > flow.log 2>&1) || \
	    echo "pnr: flow FAILED for $$unit, see $(BUILD)/pnr/$$unit/flow.log"; \
	done
	FLOW_HOME=$(FLOW_HOME) syn/pnr_check.sh $(BUILD)/pnr $(PNR_UNITS) \
	  $(addsuffix _thread1,$(PNR_THREAD_UNITS)) $(PNR_REPLAY_UNITS)

gls:
	BUILD_DIR=$(BUILD)/gls FLOW_HOME=$(FLOW_HOME) dv/gls/run.sh

workloads:
	dv/workloads/gen_traces.sh

targets:
	BUILD_DIR=$(BUILD)/trace dv/trace/run.sh

# Mutants run at low priority, so that in make ci the proofs, each one thread
# and the longest path of the run, keep their cores
mutants:
	BUILD_DIR=$(BUILD)/mutants nice -n 10 dv/mutants/run.sh

formal:
	BUILD_DIR=$(BUILD)/formal formal/run.sh

# Murphi models of the replay protocol, outside CI
model:
	BUILD_DIR=$(BUILD)/model model/run.sh

# Replay against refetch on the RISC-V programs, outside CI
benefit:
	BUILD_DIR=$(BUILD)/benefit dv/workloads/benefit.sh

clean:
	rm -rf $(BUILD)
