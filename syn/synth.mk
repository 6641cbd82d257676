# Synthesis, layout and gate-level runs on ASAP7

FLOW_DIR := $(abspath $(BUILD_DIR)/flow)
FLOW_CONFIG := $(abspath syn/config.mk)
FLOW_CORNERS := WC BC
FLOW_CORES ?= 3
PNR_LANES ?= 1
SYNTH_TIMEOUT ?= 14400
PNR_TIMEOUT ?= 21600
OPENROAD ?= openroad

# Folders of one build, full size or reduced lanes
flow_nickname = kao_top$(if $(1),_l$(1))
flow_results = $(FLOW_DIR)/results/asap7/$(call flow_nickname,$(1))/base
flow_reports = $(FLOW_DIR)/reports/asap7/$(call flow_nickname,$(1))/base
flow_logs = $(FLOW_DIR)/logs/asap7/$(call flow_nickname,$(1))/base

# Run the flow with a clean make environment, a short TMPDIR and a real TERM
# yosys-abc hangs on a long TMPDIR with TERM unset or dumb.
FLOW = env -u MAKEFLAGS -u MFLAGS TMPDIR=/tmp TERM=xterm \
  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(FLOW_CONFIG) WORK_HOME=$(FLOW_DIR) \
  NUM_CORES=$(FLOW_CORES)

.PHONY: synth pnr tools-flow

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
# $(1) lanes, $(2) report target, $(3) report file, $(4) extra variables
define flow_corner_reports
	@for corner in $(FLOW_CORNERS); do \
	  echo "== flow: $(2) at corner $$corner"; \
	  code=0; $(FLOW) KAO_LANES=$(1) CORNERS=$$corner $(4) $(2) \
	    > $(call flow_logs,$(1))/report_$$corner.log 2>&1 || code=$$?; \
	  if [ $$code -ne 0 ]; then \
	    tail -20 $(call flow_logs,$(1))/report_$$corner.log; echo "flow: $(2) failed at $$corner"; exit 1; \
	  fi; \
	  cp $(call flow_reports,$(1))/$(3) $(call flow_reports,$(1))/$(basename $(3))_$$corner.rpt; \
	done
endef

# Write the ten worst setup and hold paths of one stage at each corner
# $(1) lanes, $(2) design file, $(3) constraints file, $(4) extra variables
define flow_corner_paths
	@for corner in $(FLOW_CORNERS); do \
	  echo "== flow: worst paths of $(2) at corner $$corner"; \
	  rm -f $(call flow_reports,$(1))/paths_max_$$corner.rpt $(call flow_reports,$(1))/paths_min_$$corner.rpt; \
	  code=0; $(FLOW) KAO_LANES=$(1) CORNERS=$$corner $(4) RUN_SCRIPT=$(abspath syn/kao_paths.tcl) \
	    RUN_LOG_NAME_STEM=paths_run_$$corner KAO_PATHS_DESIGN=$(2) KAO_PATHS_SDC=$(3) run \
	    > $(call flow_logs,$(1))/paths_$$corner.log 2>&1 || code=$$?; \
	  if [ $$code -ne 0 ]; then \
	    tail -20 $(call flow_logs,$(1))/paths_$$corner.log; echo "flow: worst paths failed at $$corner"; exit 1; \
	  fi; \
	done
endef

# Full-size synthesis and timing
# The flow writes its own copy of the constraints at the end of synthesis, and
# the reports read that copy. Writing it again with KAO_DATA_PINS_ONLY set
# makes sure that the reports leave the reset pins untimed, also when the
# netlist was made without the setting.
synth: tools-flow
	@mkdir -p $(call flow_logs,)
	@echo "== synth: stock flow synthesis of kao_top, log in $(call flow_logs,)/synth.log"
	@code=0; timeout $(SYNTH_TIMEOUT) $(FLOW) KAO_DATA_PINS_ONLY=1 synth > $(call flow_logs,)/synth.log 2>&1 || code=$$?; \
	if [ $$code -eq 124 ]; then echo "synth: not finished within $(SYNTH_TIMEOUT) s"; exit 1; fi; \
	if [ $$code -ne 0 ]; then tail -30 $(call flow_logs,)/synth.log; echo "synth: flow synthesis failed"; exit 1; fi
	@echo "== synth: constraints with the reset pins untimed, log in $(call flow_logs,)/synth_sdc.log"
	@$(FLOW) KAO_DATA_PINS_ONLY=1 do-1_synth > $(call flow_logs,)/synth_sdc.log 2>&1 || \
	  { tail -20 $(call flow_logs,)/synth_sdc.log; echo "synth: constraints not written"; exit 1; }
	$(call flow_corner_reports,,do-synth-report,1_Post_synthesis.rpt,KAO_DATA_PINS_ONLY=1)
	$(call flow_corner_paths,,1_2_yosys.v,1_synth.sdc,KAO_DATA_PINS_ONLY=1)
	@$(PYTHON) syn/flow_report.py synth --reports $(call flow_reports,) --corners $(FLOW_CORNERS)

# Reduced-lane layout through detailed routing
pnr: tools-flow
	@mkdir -p $(call flow_logs,$(PNR_LANES))
	@echo "== pnr: stock flow of kao_top at $(PNR_LANES) lanes, log in $(call flow_logs,$(PNR_LANES))/flow.log"
	@code=0; timeout $(PNR_TIMEOUT) $(FLOW) KAO_LANES=$(PNR_LANES) finish \
	  > $(call flow_logs,$(PNR_LANES))/flow.log 2>&1 || code=$$?; \
	if [ $$code -eq 124 ]; then echo "pnr: not finished within $(PNR_TIMEOUT) s"; exit 1; fi; \
	if [ $$code -ne 0 ]; then tail -30 $(call flow_logs,$(PNR_LANES))/flow.log; echo "pnr: flow failed"; exit 1; fi
	$(call flow_corner_reports,$(PNR_LANES),do-6_report,6_finish.rpt,)
	$(call flow_corner_paths,$(PNR_LANES),6_final.odb,6_final.sdc,KAO_PATHS_SPEF=$(call flow_results,$(PNR_LANES))/6_final.spef)
	@$(PYTHON) syn/flow_report.py pnr --reports $(call flow_reports,$(PNR_LANES)) \
	  --logs $(call flow_logs,$(PNR_LANES)) --corners $(FLOW_CORNERS)

# Gate-level runs of the reduced-lane netlists
# Every top-level test of the testbench opens a code of more than 8 lanes, so
# GATE_TEST runs with its generated case replaced by GATE_CASE, a case whose
# Z fits PNR_LANES. Use long_run for the operating mode and long_run_debug for
# debug mode. KAO_GATE leaves out the probe of the issued engine beats, which a
# flat netlist does not have, and a test that needs the probe fails at its start.
# The testbench classes do not compile in Icarus, so the run from X there uses
# kao_gate_run_tb, which plays GATE_CASE with the escalation ring off and checks
# every frame beat against the frames of kao_decode.py.
GATE_DIR := $(abspath $(BUILD_DIR)/gate)
GATE_STAGES ?= synth route
GATE_TEST ?= long_run
GATE_CASE ?= lanes$(PNR_LANES)
GATE_SEED ?= 118
GATE_CYCLES ?= 40000
GATE_RUN_CYCLES ?= 40000
IVERILOG ?= iverilog
VVP ?= vvp
GATE_TIME ?= /usr/bin/time
GATE_PARTS ?= test reset run
GATE_BUILD_MEM ?= 2500
GATE_SEQ_DELAY ?= 0.01
GATE_CELL_LIBS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)
GATE_SEQ_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*SEQ_RVT*.v)
GATE_SEQ_DELAYED := $(GATE_DIR)/cells/$(notdir $(GATE_SEQ_CELLS))
GATE_CELLS := $(GATE_CELL_LIBS) $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_MACROS := $(sort $(wildcard dv/unit/asap7/fake*.sv))
GATE_CELL_MODELS := $(sort $(wildcard dv/unit/asap7/cells/*_ASAP7_75t_R.sv))
GATE_SEQ_MODELLED := $(GATE_DIR)/cells/verilator_$(notdir $(GATE_SEQ_CELLS))
GATE_TB := rtl/kao_pkg.sv dv/model/kao_model_pkg.sv dv/tb/kao_tb_pkg.sv dv/tb/kao_tb_source.sv \
  dv/tb/kao_tb_mem.sv dv/tb/kao_tb_sink.sv dv/tb/kao_tb_top.sv
GATE_FLAGS := --main --exe --assert --timing -Wno-fatal -Wno-lint -Wno-style --x-assign unique \
  --x-initial unique -Irtl -Idv/tb -Idv/tests --top-module kao_tb_top \
  +define+KAO_LANES=$(PNR_LANES) +define+KAO_GATE
GATE_CXX_FLAGS := -j 2 OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# Netlist of a stage, or the reduced-lane RTL as a reference
gate_design = $(if $(filter rtl,$(1)),$(filter-out rtl/kao_pkg.sv,$(shell grep -E '^rtl/.*\.sv$$' $(SIM_LIST))),\
  $(if $(filter synth,$(1)),$(call flow_results,$(PNR_LANES))/1_2_yosys.v,\
  $(call flow_results,$(PNR_LANES))/6_final.v) $(GATE_CELLS) $(GATE_MACROS))

# Sequential cells with a clock-to-output delay of GATE_SEQ_DELAY ns for Icarus
# Without it, a flop that sits more buffers down the clock tree than the flop
# that feeds it samples the new data in the same time step.
gate_seq_cells = [ $(words $(GATE_SEQ_CELLS)) -eq 1 ] && mkdir -p $(GATE_DIR)/cells && \
  sed -E 's/^(\s*)buf \((QN?), /\1buf \#$(GATE_SEQ_DELAY) (\2, /' $(GATE_SEQ_CELLS) > $(GATE_SEQ_DELAYED) && \
  [ $$(grep -c 'buf \#$(GATE_SEQ_DELAY) (Q' $(GATE_SEQ_DELAYED)) -gt 20 ]

# Sequential cells for Verilator
# Verilator turns the table of a sequential cell into blocking updates, so a
# flop on clk_i that samples a flop on the gated engine clock takes its new
# value in the same edge. The Verilator build replaces every sequential cell
# of the netlist with its model in dv/unit/asap7/cells, and fails if a cell
# has no model.
gate_model_cells = $(PYTHON) syn/kao_gate_cells.py --library $(GATE_SEQ_CELLS) --netlist $$netlist \
  --out $(GATE_SEQ_MODELLED) $(GATE_CELL_MODELS) > $$dir/cells.log 2>&1

# Wall time and peak memory of one part, written to $$dir/<part>.time
gate_timed = $(GATE_TIME) -f "%e s, peak %M kB" -o $$dir/$(1).time
gate_took = $$(tail -1 $$dir/$(1).time)

.PHONY: gate

# The parts are the Verilator test (test), the Icarus reset (reset) and the
# Icarus operating run (run). Every part in GATE_PARTS runs even when an earlier
# one failed, and a part that cannot run fails the target. The RTL stage has the
# Verilator test only.
# Verilator runs under a limit of GATE_BUILD_MEM megabytes of address space,
# because it needs 1.6 GB on the 1-lane netlist. The model is compiled in a
# second step without the limit, because the compiler reserves far more
# address space than it uses.
# Both cycle limits are about three times the length of a gate case. A netlist
# runs at some 40 cycles per second in Icarus and 15,000 in Verilator.
gate:
	@[ -f dv/tests/cases/$(GATE_CASE)/image.hex ] || \
	  { echo "gate: no case $(GATE_CASE) for $(PNR_LANES) lanes in dv/tests/cases"; exit 1; }
	@[ -x $(GATE_TIME) ] || { echo "gate: $(GATE_TIME) not found"; exit 1; }
	@[ -n "$(strip $(GATE_PARTS))" ] || { echo "gate: GATE_PARTS is empty"; exit 1; }
	@for part in $(GATE_PARTS); do \
	  case $$part in test|reset|run) ;; *) echo "gate: unknown part $$part in GATE_PARTS"; exit 1;; esac; \
	done
	@mkdir -p $(GATE_DIR)
	@echo "== gate: frames of $(GATE_CASE) from the bit-exact model"
	@$(PYTHON) dv/py/kao_decode.py dv/tests/cases/$(GATE_CASE) --out $(GATE_DIR)/$(GATE_CASE)_frames.txt \
	  --debug 0 --esc 0 > $(GATE_DIR)/$(GATE_CASE)_model.log 2>&1 || \
	  { tail -20 $(GATE_DIR)/$(GATE_CASE)_model.log; echo "gate: reference model failed"; exit 1; }
	@status=0; \
	for stage in $(GATE_STAGES); do \
	  dir=$(GATE_DIR)/$$stage; mkdir -p $$dir/extra; \
	  case $$stage in \
	    rtl) design="$(call gate_design,rtl)";; \
	    synth) design="$(call gate_design,synth)";; \
	    route) design="$(call gate_design,route)";; \
	    *) echo "gate: FAIL unknown stage $$stage"; status=1; continue;; \
	  esac; \
	  set -- $$design; netlist=$$1; missing=""; \
	  for file in $$design; do [ -f $$file ] || missing="$$missing $$file"; done; \
	  if [ $$stage != rtl ] && [ -z "$(GATE_CELL_LIBS)" ]; then missing="$$missing ASAP7 cell models under FLOW_HOME"; fi; \
	  if [ -n "$$missing" ]; then \
	    echo "gate: $$stage: FAIL, nothing run, not found:$$missing"; status=1; continue; \
	  fi; \
	  case " $(GATE_PARTS) " in *" test "*) \
	  echo "== gate: $$stage: building the testbench on $$netlist"; \
	  built=0; ready=1; verilator_design="$$design"; \
	  if [ $$stage != rtl ]; then \
	    mkdir -p $(GATE_DIR)/cells; \
	    if $(gate_model_cells); then \
	      sed -n "s/^cells: /gate: $$stage: /p" $$dir/cells.log; \
	      verilator_design=$$(echo $$design | sed "s#$(GATE_SEQ_CELLS)#$(GATE_SEQ_MODELLED) $(GATE_CELL_MODELS)#"); \
	    else \
	      sed "s/^cells: /gate: $$stage: /" $$dir/cells.log; ready=0; status=1; \
	    fi; \
	  fi; \
	  if [ $$ready = 0 ]; then \
	    echo "gate: $$stage: FAIL testbench build, sequential cells not replaced"; \
	  elif ! ( ulimit -v $$(( $(GATE_BUILD_MEM) * 1024 )); $(call gate_timed,verilate) $(VERILATOR) $(GATE_FLAGS) \
	      --Mdir $$dir/obj $(GATE_TB) $$verilator_design ) > $$dir/build.log 2>&1; then \
	    grep -m 20 "%Error" $$dir/build.log || tail -20 $$dir/build.log; \
	    if grep -qiE "bad_alloc|out of memory|cannot allocate" $$dir/build.log; then \
	      echo "gate: $$stage: Verilator stopped at the limit of $(GATE_BUILD_MEM) MB (GATE_BUILD_MEM)"; \
	    fi; \
	    echo "gate: $$stage: FAIL testbench build in Verilator ($(call gate_took,verilate))"; status=1; \
	  else \
	    echo "gate: $$stage: Verilator done ($(call gate_took,verilate)), compiling the model"; \
	    if $(call gate_timed,compile) env -u MAKEFLAGS -u MFLAGS make -C $$dir/obj -f Vkao_tb_top.mk $(GATE_CXX_FLAGS) \
	        >> $$dir/build.log 2>&1; then \
	      built=1; echo "gate: $$stage: testbench built ($(call gate_took,compile))"; \
	    else \
	      grep -m 20 -iE "error" $$dir/build.log || tail -20 $$dir/build.log; \
	      echo "gate: $$stage: FAIL testbench build in C++ ($(call gate_took,compile))"; status=1; \
	    fi; \
	  fi; \
	  ln -sfn $(abspath dv/tests/cases/$(GATE_CASE)) $$dir/extra/$(GATE_TEST); \
	  echo "== gate: $$stage: test $(GATE_TEST) on case $(GATE_CASE), seed $(GATE_SEED)"; \
	  if [ $$built = 0 ]; then \
	    echo "gate: $$stage: FAIL $(GATE_TEST) on $(GATE_CASE), no testbench to run"; \
	  elif $(call gate_timed,test) $$dir/obj/Vkao_tb_top +test=$(GATE_TEST) +seed=$(GATE_SEED) \
	      +max_cycles=$(GATE_CYCLES) +extra_cases=$$dir/extra +verilator+seed+$(GATE_SEED) \
	      +verilator+rand+reset+2 > $$dir/run.log 2>&1 \
	      && grep -q "^PASS $(GATE_TEST)" $$dir/run.log && ! grep -qE "^FAIL|%Error|%Fatal" $$dir/run.log; then \
	    echo "gate: $$stage: PASS $(GATE_TEST) on $(GATE_CASE) ($(call gate_took,test))"; \
	  else \
	    tail -20 $$dir/run.log; echo "gate: $$stage: FAIL $(GATE_TEST) on $(GATE_CASE)"; status=1; \
	  fi;; \
	    *) echo "gate: $$stage: $(GATE_TEST) not run, test is not in GATE_PARTS";; \
	  esac; \
	  [ $$stage = rtl ] && continue; \
	  if ! { $(gate_seq_cells); }; then \
	    echo "gate: $$stage: FAIL, sequential cells with a delay not made from $(GATE_SEQ_CELLS)"; \
	    status=1; continue; \
	  fi; \
	  icarus_design=$$(echo $$design | sed "s#$(GATE_SEQ_CELLS)#$(GATE_SEQ_DELAYED)#"); \
	  case " $(GATE_PARTS) " in *" reset "*) \
	  echo "== gate: $$stage: reset from X in Icarus Verilog"; \
	  if ! $(call gate_timed,reset_build) $(IVERILOG) -g2012 -Isyn -o $$dir/reset.vvp -s kao_gate_reset_tb \
	      syn/kao_gate_reset_tb.sv $$icarus_design > $$dir/reset_build.log 2>&1; then \
	    tail -20 $$dir/reset_build.log; echo "gate: $$stage: FAIL reset from X, Icarus build failed"; status=1; \
	  elif { $(VVP) -n $$dir/reset.vvp > $$dir/reset.log 2>&1 || true; } \
	      && grep -q "^PASS kao_gate_reset_tb" $$dir/reset.log; then \
	    grep "^reset:" $$dir/reset.log | sed "s/^/gate: $$stage: /"; echo "gate: $$stage: PASS reset from X"; \
	  else \
	    tail -20 $$dir/reset.log; echo "gate: $$stage: FAIL reset from X"; status=1; \
	  fi;; \
	    *) echo "gate: $$stage: reset from X not run, reset is not in GATE_PARTS";; \
	  esac; \
	  case " $(GATE_PARTS) " in *" run "*) ;; \
	    *) echo "gate: $$stage: operating run not run, run is not in GATE_PARTS"; continue;; \
	  esac; \
	  echo "== gate: $$stage: operating run of $(GATE_CASE) from X in Icarus Verilog"; \
	  if ! $(call gate_timed,icarus_build) $(IVERILOG) -g2012 -Isyn -o $$dir/icarus_run.vvp -s kao_gate_run_tb \
	      syn/kao_gate_run_tb.sv $$icarus_design > $$dir/icarus_run_build.log 2>&1; then \
	    tail -20 $$dir/icarus_run_build.log; echo "gate: $$stage: FAIL operating run, Icarus build failed"; \
	    status=1; continue; \
	  fi; \
	  echo "gate: $$stage: Icarus build ($(call gate_took,icarus_build))"; \
	  { $(call gate_timed,icarus_run) $(VVP) -n $$dir/icarus_run.vvp +image=dv/tests/cases/$(GATE_CASE)/image.hex \
	    +rounds=dv/tests/cases/$(GATE_CASE)/rounds.txt +expected=$(GATE_DIR)/$(GATE_CASE)_frames.txt \
	    +cycles=$(GATE_RUN_CYCLES) 2>&1 || echo "vvp exited with status $$?"; } \
	    | tee $$dir/icarus_run.log | sed -u -n "s/^run: /gate: $$stage: /p"; \
	  if grep -q "^PASS kao_gate_run_tb" $$dir/icarus_run.log; then \
	    echo "gate: $$stage: PASS operating run from X ($(call gate_took,icarus_run))"; \
	  else \
	    grep -E "^ERROR|^FAIL|^vvp exited" $$dir/icarus_run.log | head -20; \
	    echo "gate: $$stage: FAIL operating run from X ($(call gate_took,icarus_run))"; status=1; \
	  fi; \
	done; \
	exit $$status

# Check of the Verilator cell models against the library cells
# The library cells in Icarus, with the clock-to-output delay of the gate runs,
# give the reference trace. The models run the same stimulus in Icarus and in
# Verilator, and every output bit that the reference knows must match.
CELL_DIR := $(GATE_DIR)/cells/check
CELL_TB := dv/unit/asap7/cells/kao_cell_check_tb.sv
CELL_FLAGS := --main --exe --timing -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique

.PHONY: gate-cells
gate-cells:
	@[ -n "$(GATE_CELL_MODELS)" ] || { echo "gate-cells: no models in dv/unit/asap7/cells"; exit 1; }
	@mkdir -p $(CELL_DIR)
	@{ $(gate_seq_cells); } || { echo "gate-cells: FAIL, no library cells under FLOW_HOME"; exit 1; }
	@echo "== gate-cells: reference trace from the library cells in Icarus"
	@$(IVERILOG) -g2012 -o $(CELL_DIR)/library.vvp -s kao_cell_check_tb $(CELL_TB) $(GATE_SEQ_DELAYED) \
	  > $(CELL_DIR)/library_build.log 2>&1 || { tail -20 $(CELL_DIR)/library_build.log; exit 1; }
	@$(VVP) -n $(CELL_DIR)/library.vvp > $(CELL_DIR)/library.log
	@echo "== gate-cells: models in Icarus"
	@$(IVERILOG) -g2012 -o $(CELL_DIR)/icarus.vvp -s kao_cell_check_tb $(CELL_TB) $(GATE_CELL_MODELS) \
	  > $(CELL_DIR)/icarus_build.log 2>&1 || { tail -20 $(CELL_DIR)/icarus_build.log; exit 1; }
	@$(VVP) -n $(CELL_DIR)/icarus.vvp > $(CELL_DIR)/icarus.log
	@echo "== gate-cells: models in Verilator"
	@$(VERILATOR) $(CELL_FLAGS) --top-module kao_cell_check_tb --build -j 2 \
	  --Mdir $(CELL_DIR)/obj $(CELL_TB) $(GATE_CELL_MODELS) > $(CELL_DIR)/verilator_build.log 2>&1 || \
	  { tail -20 $(CELL_DIR)/verilator_build.log; exit 1; }
	@$(CELL_DIR)/obj/Vkao_cell_check_tb +verilator+seed+$(GATE_SEED) +verilator+rand+reset+2 \
	  > $(CELL_DIR)/verilator.log
	@$(PYTHON) dv/py/kao_cell_check.py $(CELL_DIR)/library.log $(CELL_DIR)/icarus.log $(CELL_DIR)/verilator.log
