# Synthesis, layout and gate-level runs on ASAP7

FLOW_DIR := $(abspath $(BUILD_DIR)/flow)
FLOW_CONFIG := $(abspath syn/config.mk)
FLOW_CORNERS := WC BC
FLOW_CORES ?= 3
ROUTE_CORES ?= $(FLOW_CORES)
PNR_LANES ?= 1
# Code blocks of the full-size synthesis and of the layout
SYNTH_BLOCKS ?= 4
PNR_BLOCKS ?= 2
# Layout of every unit on its own (units) or of the whole top (top)
PNR_SCOPE ?= units
PNR_STOP ?=
PNR_JOBS ?= 2
ifneq ($(filter-out grt,$(PNR_STOP)),)
$(error PNR_STOP must be empty or grt)
endif
ifneq ($(filter-out units top,$(PNR_SCOPE)),)
$(error PNR_SCOPE must be units or top)
endif
ifneq ($(and $(filter units,$(PNR_SCOPE)),$(PNR_STOP)),)
$(error PNR_STOP=grt needs PNR_SCOPE=top)
endif
SYNTH_TIMEOUT ?= 14400
PNR_TIMEOUT ?= 21600
OPENROAD ?= openroad

# Units of kao_top, those of each code block named unit.block
# The largest units come first, so that they start first.
PNR_BLOCK_INDICES := $(shell seq 0 $$(( $(PNR_BLOCKS) - 1 )))
PNR_UNIT_LIST := kao_sched kao_csr $(foreach block,$(PNR_BLOCK_INDICES),kao_window.$(block)) \
  kao_post kao_commit kao_relay kao_dma kao_cnu $(foreach block,$(PNR_BLOCK_INDICES),kao_ingress.$(block)) \
  kao_conv kao_msg kao_reset_sync kao_clk_gate
PNR_UNITS ?= $(PNR_UNIT_LIST)
ifneq ($(filter-out $(PNR_UNIT_LIST),$(PNR_UNITS)),)
$(error PNR_UNITS may name only $(PNR_UNIT_LIST))
endif

# Nickname and folders of one build
# $(1) design, $(2) lanes, $(3) blocks, $(4) code block of a unit
flow_nickname = $(1)$(if $(2),_l$(2))$(if $(3),_b$(3))$(if $(4),_blk$(4))
flow_results = $(FLOW_DIR)/results/asap7/$(1)/base
flow_reports = $(FLOW_DIR)/reports/asap7/$(1)/base
flow_logs = $(FLOW_DIR)/logs/asap7/$(1)/base

# Name and variables of a unit given as unit or unit.block
unit_name = $(basename $(1))
unit_block = $(patsubst .%,%,$(suffix $(1)))
unit_nickname = $(call flow_nickname,$(call unit_name,$(1)),$(PNR_LANES),$(PNR_BLOCKS),$(call unit_block,$(1)))
unit_vars = KAO_LANES=$(PNR_LANES) KAO_BLOCKS=$(PNR_BLOCKS) KAO_UNIT=$(call unit_name,$(1)) \
  $(if $(call unit_block,$(1)),KAO_UNIT_BLOCK=$(call unit_block,$(1)))

# Run the flow with a clean make environment, a short TMPDIR and a real TERM
# yosys-abc hangs on a long TMPDIR with TERM unset or dumb. KAO_DATA_PINS_ONLY
# is dropped from the environment, because an inherited setting would leave
# the reset pins untimed in every layout. make synth passes it on the flow's
# command line instead.
FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u KAO_DATA_PINS_ONLY TMPDIR=/tmp TERM=xterm \
  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(FLOW_CONFIG) WORK_HOME=$(FLOW_DIR) \
  NUM_CORES=$(FLOW_CORES)

# Stamp of the flow inputs that the stock flow does not track
# The flow rebuilds a stage when the RTL or the SDC changes, but not when
# config.mk or a hook script changes. A build whose stamp is missing or differs
# is therefore removed before its flow runs. The hash is taken before the flow
# and kept as the stamp only once the flow has passed.
FLOW_INPUTS := syn/config.mk $(addprefix syn/,kao_pdn.tcl kao_tapcell.tcl kao_pdn_check.tcl \
  kao_place_check.tcl kao_grt_report.tcl kao_cts_latency.tcl)
flow_stamp = $(call flow_logs,$(1))/flow_inputs.sha256

# Check the stamp of one build and hash its inputs
# $(1) nickname
define flow_stamp_check
	hash=$$(sha256sum $(FLOW_INPUTS)) || { echo "flow: cannot hash the flow inputs of $(1)"; exit 1; }; \
	if [ ! -d $(call flow_results,$(1)) ]; then \
	  echo "== flow: $(1) has no results yet"; \
	elif [ ! -f $(call flow_stamp,$(1)) ]; then \
	  echo "== flow: $(1) has results but no stamp of its flow inputs, removing its results, logs, reports and objects"; \
	  rm -rf $(foreach kind,results logs reports objects,$(FLOW_DIR)/$(kind)/asap7/$(1)); \
	elif [ "$$hash" != "$$(cat $(call flow_stamp,$(1)))" ]; then \
	  echo "== flow: $(1) was built from other flow inputs, removing its results, logs, reports and objects"; \
	  { printf '%s\n' "$$hash" | diff $(call flow_stamp,$(1)) - || true; } | \
	    sed -n 's/^[<>] [0-9a-f]* *//p' | sort -u | sed 's/^/== flow: changed /'; \
	  rm -rf $(foreach kind,results logs reports objects,$(FLOW_DIR)/$(kind)/asap7/$(1)); \
	else \
	  echo "== flow: $(1) was built from the same flow inputs"; \
	fi; \
	mkdir -p $(call flow_logs,$(1)) && printf '%s\n' "$$hash" > $(call flow_stamp,$(1)).new
endef

# Keep the hash of a build whose flow passed
# $(1) nickname
define flow_stamp_write
	mv $(call flow_stamp,$(1)).new $(call flow_stamp,$(1)) && \
	  echo "== flow: stamp of the flow inputs of $(1) written to $(call flow_stamp,$(1))"
endef

.PHONY: synth pnr tools-flow pnr-top-synth

tools-flow:
	@[ -n "$${FLOW_HOME:-}" ] && [ -f "$${FLOW_HOME}/Makefile" ] || \
	  { echo "flow: FLOW_HOME does not point at OpenROAD flow scripts"; exit 1; }
	@[ -d "$${FLOW_HOME}/platforms/asap7" ] || { echo "flow: no asap7 platform in $$FLOW_HOME"; exit 1; }
	@for tool in $(YOSYS) $(OPENROAD) $(PYTHON); do \
	  command -v $$tool >/dev/null || { echo "flow: $$tool not found on PATH"; exit 1; }; \
	done

# Report the timing of one stage at each corner on its own
# The flow's report script times every corner in one run and prints only the
# worst of them, so it is run once per corner with CORNERS set to that corner.
# The report and its copy are removed first, so that a run that writes no
# report cannot pass off the one of another corner or of an earlier run.
# $(1) nickname, $(2) report target, $(3) report file, $(4) flow variables
define flow_corner_reports
	for corner in $(FLOW_CORNERS); do \
	  echo "== flow: $(1) $(2) at corner $$corner"; \
	  rm -f $(call flow_reports,$(1))/$(3) $(call flow_reports,$(1))/$(basename $(3))_$$corner.rpt; \
	  code=0; $(FLOW) $(4) CORNERS=$$corner $(2) \
	    > $(call flow_logs,$(1))/report_$$corner.log 2>&1 || code=$$?; \
	  if [ $$code -ne 0 ]; then \
	    tail -20 $(call flow_logs,$(1))/report_$$corner.log; echo "flow: $(1) $(2) failed at $$corner"; exit 1; \
	  fi; \
	  cp $(call flow_reports,$(1))/$(3) $(call flow_reports,$(1))/$(basename $(3))_$$corner.rpt || \
	    { echo "flow: $(1) $(2) wrote no $(3) at $$corner"; exit 1; }; \
	done
endef

# Write the ten worst setup and hold paths of one stage at each corner
# $(1) nickname, $(2) design file, $(3) constraints file, $(4) flow variables
define flow_corner_paths
	for corner in $(FLOW_CORNERS); do \
	  echo "== flow: worst paths of $(1) $(2) at corner $$corner"; \
	  rm -f $(call flow_reports,$(1))/paths_max_$$corner.rpt $(call flow_reports,$(1))/paths_min_$$corner.rpt; \
	  code=0; $(FLOW) $(4) CORNERS=$$corner RUN_SCRIPT=$(abspath syn/kao_paths.tcl) \
	    RUN_LOG_NAME_STEM=paths_run_$$corner KAO_PATHS_DESIGN=$(2) KAO_PATHS_SDC=$(3) run \
	    > $(call flow_logs,$(1))/paths_$$corner.log 2>&1 || code=$$?; \
	  if [ $$code -ne 0 ]; then \
	    tail -20 $(call flow_logs,$(1))/paths_$$corner.log; echo "flow: $(1) worst paths failed at $$corner"; exit 1; \
	  fi; \
	done
endef

# Full-size synthesis and timing
# The flow writes its own copy of the constraints at the end of synthesis, and
# the reports read that copy. Writing it again with KAO_DATA_PINS_ONLY set
# makes sure that the reports leave the reset pins untimed, also when the
# netlist was made without the setting.
SYNTH_NAME := $(call flow_nickname,kao_top,,$(SYNTH_BLOCKS))
SYNTH_VARS := KAO_BLOCKS=$(SYNTH_BLOCKS) KAO_DATA_PINS_ONLY=1

synth: tools-flow
	@$(call flow_stamp_check,$(SYNTH_NAME))
	@echo "== synth: stock flow synthesis of kao_top, log in $(call flow_logs,$(SYNTH_NAME))/synth.log"
	@code=0; timeout $(SYNTH_TIMEOUT) $(FLOW) $(SYNTH_VARS) synth > $(call flow_logs,$(SYNTH_NAME))/synth.log 2>&1 || code=$$?; \
	if [ $$code -eq 124 ]; then echo "synth: not finished within $(SYNTH_TIMEOUT) s"; exit 1; fi; \
	if [ $$code -ne 0 ]; then tail -30 $(call flow_logs,$(SYNTH_NAME))/synth.log; echo "synth: flow synthesis failed"; exit 1; fi
	@echo "== synth: constraints with the reset pins untimed, log in $(call flow_logs,$(SYNTH_NAME))/synth_sdc.log"
	@$(FLOW) $(SYNTH_VARS) do-1_synth > $(call flow_logs,$(SYNTH_NAME))/synth_sdc.log 2>&1 || \
	  { tail -20 $(call flow_logs,$(SYNTH_NAME))/synth_sdc.log; echo "synth: constraints not written"; exit 1; }
	@$(call flow_stamp_write,$(SYNTH_NAME))
	@$(call flow_corner_reports,$(SYNTH_NAME),do-synth-report,1_Post_synthesis.rpt,$(SYNTH_VARS))
	@$(call flow_corner_paths,$(SYNTH_NAME),1_2_yosys.v,1_synth.sdc,$(SYNTH_VARS))
	@$(PYTHON) syn/flow_report.py synth --reports $(call flow_reports,$(SYNTH_NAME)) --corners $(FLOW_CORNERS)

# Synthesis of the reduced-lane top for the gate-level runs
PNR_TOP_NAME := $(call flow_nickname,kao_top,$(PNR_LANES),$(PNR_BLOCKS))
PNR_TOP_VARS := KAO_LANES=$(PNR_LANES) KAO_BLOCKS=$(PNR_BLOCKS)
PNR_TOP_PASSED = $(call flow_logs,$(PNR_TOP_NAME))/synth_passed

pnr-top-synth: tools-flow
	@$(call flow_stamp_check,$(PNR_TOP_NAME))
	@echo "== pnr: stock flow synthesis of kao_top at $(PNR_LANES) lanes and $(PNR_BLOCKS) blocks for make gate, log in $(call flow_logs,$(PNR_TOP_NAME))/synth.log"
	@code=0; timeout $(SYNTH_TIMEOUT) $(FLOW) $(PNR_TOP_VARS) synth > $(call flow_logs,$(PNR_TOP_NAME))/synth.log 2>&1 || code=$$?; \
	if [ $$code -eq 124 ]; then echo "pnr: synthesis of kao_top not finished within $(SYNTH_TIMEOUT) s"; exit 1; fi; \
	if [ $$code -ne 0 ]; then tail -30 $(call flow_logs,$(PNR_TOP_NAME))/synth.log; echo "pnr: synthesis of kao_top failed"; exit 1; fi
	@$(call flow_stamp_write,$(PNR_TOP_NAME))
	@touch $(PNR_TOP_PASSED)

ifeq ($(PNR_SCOPE),units)
# Layout of every unit on its own, PNR_JOBS at a time
# Each unit runs the whole flow, its corner reports and its summary, and
# records whether it passed. A unit that fails does not stop the others. The
# summary fails unless every unit of PNR_UNIT_LIST passed, so a run of a subset
# named in PNR_UNITS always ends in a failed summary.
PNR_UNIT_TARGETS := $(addprefix pnr-unit-,$(PNR_UNITS))
.PHONY: $(PNR_UNIT_TARGETS)

pnr: tools-flow
	@rm -f $(foreach unit,$(PNR_UNITS),$(call flow_logs,$(call unit_nickname,$(unit)))/pnr_result.json) $(PNR_TOP_PASSED)
	@echo "== pnr: $(words $(PNR_UNITS)) units of kao_top at $(PNR_LANES) lanes and $(PNR_BLOCKS) blocks, $(PNR_JOBS) at a time"
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(PNR_UNIT_TARGETS) pnr-top-synth || true
	@$(PYTHON) syn/flow_report.py units --results \
	  $(foreach unit,$(PNR_UNITS),$(call flow_logs,$(call unit_nickname,$(unit)))/pnr_result.json) \
	  --units $(PNR_UNIT_LIST) --synth $(PNR_TOP_PASSED)

$(PNR_UNIT_TARGETS): pnr-unit-%: tools-flow
	@$(call flow_stamp_check,$(call unit_nickname,$*))
	@echo "== pnr: $* started, log in $(call flow_logs,$(call unit_nickname,$*))/flow.log"
	@code=0; timeout $(PNR_TIMEOUT) sh -c '$(FLOW) $(call unit_vars,$*) grt && \
	  $(FLOW) $(call unit_vars,$*) NUM_CORES=$(ROUTE_CORES) finish' \
	  > $(call flow_logs,$(call unit_nickname,$*))/flow.log 2>&1 || code=$$?; \
	if [ $$code -eq 124 ]; then echo "pnr: $* not finished within $(PNR_TIMEOUT) s"; exit 1; fi; \
	if [ $$code -ne 0 ]; then tail -30 $(call flow_logs,$(call unit_nickname,$*))/flow.log; echo "pnr: $* flow failed"; exit 1; fi
	@$(call flow_stamp_write,$(call unit_nickname,$*))
	@$(call flow_corner_reports,$(call unit_nickname,$*),do-6_report,6_finish.rpt,$(call unit_vars,$*))
	@$(call flow_corner_paths,$(call unit_nickname,$*),6_final.odb,6_final.sdc,$(call unit_vars,$*) KAO_PATHS_SPEF=$(call flow_results,$(call unit_nickname,$*))/6_final.spef)
	@$(PYTHON) syn/flow_report.py pnr --name $* --reports $(call flow_reports,$(call unit_nickname,$*)) \
	  --logs $(call flow_logs,$(call unit_nickname,$*)) --corners $(FLOW_CORNERS) \
	  > $(call flow_logs,$(call unit_nickname,$*))/pnr_summary.log 2>&1; code=$$?; \
	sed 's/^/[$*] /' $(call flow_logs,$(call unit_nickname,$*))/pnr_summary.log; exit $$code

else ifeq ($(PNR_STOP),grt)
# Layout of the whole reduced-lane top through global routing
pnr: tools-flow
	@$(call flow_stamp_check,$(PNR_TOP_NAME))
	@echo "== pnr: stock flow of kao_top at $(PNR_LANES) lanes through global routing, log in $(call flow_logs,$(PNR_TOP_NAME))/flow.log"
	@code=0; timeout $(PNR_TIMEOUT) $(FLOW) $(PNR_TOP_VARS) grt \
	  > $(call flow_logs,$(PNR_TOP_NAME))/flow.log 2>&1 || code=$$?; \
	if [ $$code -eq 124 ]; then echo "pnr: not finished within $(PNR_TIMEOUT) s"; exit 1; fi; \
	if [ $$code -ne 0 ]; then tail -30 $(call flow_logs,$(PNR_TOP_NAME))/flow.log; echo "pnr: flow failed"; exit 1; fi
	@$(call flow_stamp_write,$(PNR_TOP_NAME))
	@$(PYTHON) syn/flow_report.py grt --reports $(call flow_reports,$(PNR_TOP_NAME)) \
	  --logs $(call flow_logs,$(PNR_TOP_NAME)) --corners $(FLOW_CORNERS)
else
# Layout of the whole reduced-lane top through detailed routing
# The stages from detailed routing on run with ROUTE_CORES threads and the
# earlier ones with FLOW_CORES. The router's memory follows the routing done,
# not its thread count, so fewer threads only make it slower.
pnr: tools-flow
	@$(call flow_stamp_check,$(PNR_TOP_NAME))
	@echo "== pnr: stock flow of kao_top at $(PNR_LANES) lanes, log in $(call flow_logs,$(PNR_TOP_NAME))/flow.log"
	@code=0; timeout $(PNR_TIMEOUT) sh -c '$(FLOW) $(PNR_TOP_VARS) grt && \
	  $(FLOW) $(PNR_TOP_VARS) NUM_CORES=$(ROUTE_CORES) finish' \
	  > $(call flow_logs,$(PNR_TOP_NAME))/flow.log 2>&1 || code=$$?; \
	if [ $$code -eq 124 ]; then echo "pnr: not finished within $(PNR_TIMEOUT) s"; exit 1; fi; \
	if [ $$code -ne 0 ]; then tail -30 $(call flow_logs,$(PNR_TOP_NAME))/flow.log; echo "pnr: flow failed"; exit 1; fi
	@$(call flow_stamp_write,$(PNR_TOP_NAME))
	@$(call flow_corner_reports,$(PNR_TOP_NAME),do-6_report,6_finish.rpt,$(PNR_TOP_VARS))
	@$(call flow_corner_paths,$(PNR_TOP_NAME),6_final.odb,6_final.sdc,$(PNR_TOP_VARS) KAO_PATHS_SPEF=$(call flow_results,$(PNR_TOP_NAME))/6_final.spef)
	@$(PYTHON) syn/flow_report.py pnr --reports $(call flow_reports,$(PNR_TOP_NAME)) \
	  --logs $(call flow_logs,$(PNR_TOP_NAME)) --corners $(FLOW_CORNERS)
endif

# Gate-level runs of the reduced-lane netlists
# Every top-level test of the testbench opens a code of more than 8 lanes, so
# GATE_TEST runs with its generated case replaced by GATE_CASE, a case whose
# Z fits PNR_LANES. Use long_run for the operating mode and long_run_debug for
# debug mode. The test drives block 0 and leaves the other blocks idle.
# KAO_GATE leaves out the probe of the issued engine beats, which a flat
# netlist does not have, and a test that needs the probe fails at its start.
# The testbench classes do not compile in Icarus, so the run from X there uses
# kao_gate_run_tb, which plays the stream of every block of GATE_CASE at once
# with the escalation ring off and checks every frame beat of each block against
# the frames of kao_decode.py for that block. A case for more than one block
# holds a stream per block under block<b>/. GATE_DEBUG=1 runs it in debug mode,
# with CTRL.DEBUG kept in the RUN and STOP writes of every bank. GATE_CORR set to
# a phase-2 cap runs it on a case of its own, written by syn/kao_gate_corr.py
# into GATE_DIR: the image of GATE_CASE with correlated mode set and a
# Y-correlated stream per block on which the model commits at least one
# phase-2 decision in every block.
# The parts are the Verilator test (test), the Icarus reset (reset) and the
# Icarus operating run (run). Icarus cannot read the RTL, so the RTL stage runs
# the Icarus parts on the RTL as Yosys writes it after elaboration, with no
# mapping to cells. The stages synth and route run 1_2_yosys.v and 6_final.v
# of the layout of PNR_LANES and PNR_BLOCKS. The stage grt is
# for a layout whose detailed routing did not finish. It writes the netlist of
# 5_1_grt.odb with OpenROAD, tap cells left out, and runs it like
# route. The stages of a layout go into a folder of GATE_DIR named as its flow
# results (kao_top_l1_b2). Both cycle limits are about three times the length
# of a gate case. The synthesized netlist at two blocks runs at some 9 cycles
# per second in Icarus and 7,000 in Verilator.
GATE_DIR := $(abspath $(BUILD_DIR)/gate)
GATE_RESULTS = $(call flow_results,$(PNR_TOP_NAME))
GATE_STAGES ?= $(if $(filter units,$(PNR_SCOPE)),synth,synth route)
GATE_TEST ?= long_run
GATE_CASE ?= lanes$(PNR_LANES)$(if $(filter-out 1,$(PNR_BLOCKS)),_b$(PNR_BLOCKS))
GATE_SEED ?= 118
GATE_CYCLES ?= 40000
GATE_RUN_CYCLES ?= 40000
GATE_DEBUG ?= 0
GATE_CORR ?= 0
IVERILOG ?= iverilog
VVP ?= vvp
GATE_TIME ?= /usr/bin/time
GATE_PARTS ?= test reset run
GATE_BUILD_MEM ?= 3000
GATE_SEQ_DELAY ?= 0.01

# Hand the settings to the script
GATE_VARS := GATE_DIR GATE_RESULTS GATE_STAGES GATE_TEST GATE_CASE GATE_SEED GATE_CYCLES \
  GATE_RUN_CYCLES GATE_DEBUG GATE_CORR GATE_PARTS GATE_BUILD_MEM GATE_SEQ_DELAY GATE_TIME IVERILOG VVP VERILATOR \
  YOSYS PYTHON PNR_LANES PNR_BLOCKS SIM_LIST FLOW_HOME OPENROAD
GATE_ENV = env $(foreach name,$(GATE_VARS),$(name)='$($(name))')

.PHONY: gate gate-cells
gate:
	@$(GATE_ENV) syn/kao_gate.sh gate

# Check of the Verilator cell models against the library cells
gate-cells:
	@$(GATE_ENV) syn/kao_gate.sh cells
