# kaolin-bpd build

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci
MAKEFLAGS += --no-print-directory

BUILD_DIR ?= build
SIM_LIST := rtl/kao_sim.f
SYN_LIST := rtl/kao_syn.f
MACRO_LIST := rtl/asap7/kao_asap7.f
WAIVERS := lint/verilator.vlt
TOP := kao_top

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
JOBS ?= $(shell nproc 2>/dev/null || echo 2)
ELAB_TIMEOUT ?= 1200

SLANG_FLAGS := -q -Werror --error-limit 50

# Modules named in the simulation list
LISTED_FILES := $(shell grep -E '^rtl/.*\.sv$$' $(SIM_LIST))
LISTED_MODULES := $(notdir $(basename $(filter-out %_pkg.sv,$(LISTED_FILES))))

# Lint and elaborate the top once it exists, every module on its own before
# Check the top at each block count of LINT_BLOCKS (a run top:blocks sets KAO_BLOCKS)
LINT_BLOCKS ?= 1 4
ifneq ($(wildcard rtl/$(TOP).sv),)
TOPS ?= $(foreach blocks,$(LINT_BLOCKS),$(TOP):$(blocks))
else
TOPS ?= $(LISTED_MODULES)
endif

# RAM wrapper shapes on the macro path, linted and elaborated on their own
RAM_SHAPES ?= kao_ram_1rw@Depth=2048,Width=128 \
             kao_ram_1rw@Depth=24,Width=512 \
             kao_ram_1rw@Depth=32,Width=576 \
             kao_ram_1rw@Depth=128,Width=144 \
             kao_ram_1r1w@Depth=512,Width=200 \
             kao_ram_1r1w@Depth=32,Width=512 \
             kao_ram_1r1w@Depth=96,Width=520 \
             kao_ram_1r1w@Depth=128,Width=3072
RUNS := $(TOPS) $(RAM_SHAPES)

LINT_DIR := $(BUILD_DIR)/lint
ELAB_DIR := $(BUILD_DIR)/elab

.PHONY: all ci lint elab test test-unit model-check clean help tools-lint tools-elab lint-lists \
        lint-verilator lint-slang

all: ci

# Run every step, then fail if any failed. The top-level tests run in the coverage build,
# which keeps assertions on and gives each test its verdict, and a few again with 1 block.
CI_STEPS := lint elab test-unit coverage formal mutants test-blocks1

# Run the lanes side by side, each lane's steps in order. Coverage has a lane of its own
# because most of its testbench build is one compile on one core. Formal goes early, beside
# that compile, because its proofs have the tightest time limit, and mutants must follow
# test-unit, whose verdicts they reuse. The 1-block tests follow coverage, the shorter lane.
comma := ,
CI_LANES ?= coverage,test-blocks1 lint,elab,formal,test-unit,mutants
CI_LANE_STEPS := $(subst $(comma), ,$(CI_LANES))
CI_DIR := $(BUILD_DIR)/ci

# Run test-unit and the mutants at low priority. They have no tight time limit, and on
# few cores the coverage build and runs and the proofs would otherwise wait for them.
CI_NICE_STEPS ?= test-unit mutants

ci:
	@[ "$(sort $(CI_LANE_STEPS))" = "$(sort $(CI_STEPS))" ] && [ $(words $(CI_LANE_STEPS)) -eq $(words $(CI_STEPS)) ] \
	  || { echo "ci: the lanes '$(CI_LANES)' must hold each of $(CI_STEPS) exactly once"; exit 1; }
	@echo "== ci: $(CI_STEPS) on $(JOBS) jobs in lanes $(CI_LANES), started $$(date -u +%H:%M:%S)"
	@rm -rf $(CI_DIR); \
	mkdir -p $(CI_DIR); \
	start=$$(date +%s); \
	run_step() { \
	  local step=$$1 begin result=passed priority=""; \
	  begin=$$(date +%s); \
	  case " $(CI_NICE_STEPS) " in *" $$step "*) priority="nice -n 10" ;; esac; \
	  echo "== ci: $$step started at $$(( begin - start )) s$${priority:+ at low priority}"; \
	  $$priority $(MAKE) $$step JOBS=$(JOBS) CI_START=$$start 2>&1 | tee $(CI_DIR)/$$step.log \
	    | sed -u "s/^/[$$step] /" || result=FAILED; \
	  echo "$$step $$result in $$(( $$(date +%s) - begin )) s, from $$(( begin - start )) s to $$(( $$(date +%s) - start )) s" \
	    > $(CI_DIR)/$$step.result; \
	  echo "== ci: $$(cat $(CI_DIR)/$$step.result)"; \
	}; \
	run_lane() { \
	  for step in $${1//,/ }; do run_step $$step; done; \
	}; \
	for lane in $(CI_LANES); do run_lane $$lane & done; \
	wait; \
	failed=""; \
	for step in $(CI_STEPS); do \
	  [ -f $(CI_DIR)/$$step.result ] || echo "$$step FAILED, it did not finish" > $(CI_DIR)/$$step.result; \
	  echo "ci: $$(cat $(CI_DIR)/$$step.result)"; \
	  grep -q "^$$step passed " $(CI_DIR)/$$step.result || failed="$$failed $$step"; \
	done; \
	echo "ci: the output of each step is in $(CI_DIR)/<step>.log"; \
	if [ -n "$$failed" ]; then \
	  echo "== ci: FAILED ($${failed# }) in $$(( $$(date +%s) - start )) s"; exit 1; \
	fi; \
	echo "== ci: all steps passed in $$(( $$(date +%s) - start )) s"

help:
	@echo "make lint   Verilator -Wall and slang on the simulation and synthesis lists"
	@echo "make elab   Yosys elaboration with latch, loop and driver checks"
	@echo "make test   unit and top-level tests from dv/tests.mk"
	@echo "make coverage  line, branch and cover-point coverage of the top-level tests (build/cov)"
	@echo "make formal    SymbiYosys proofs of formal/kao_*.sby"
	@echo "make mutants   each mutant of dv/mutants/table.tsv against its test"
	@echo "make test-unit  unit tests and the model cross-check"
	@echo "make model-check  reference model against the NumPy decoder on every case in dv/tests/cases"
	@echo "make test-blocks1  a few top-level tests on the 1-block build ($(BUILD_DIR)/test/blocks1)"
	@echo "make ci     $(CI_STEPS), in the lanes $(CI_LANES)"
	@echo "make synth     full-size synthesis and timing at both corners in ASAP7 (outside CI)"
	@echo "make pnr       layout of every unit of the reduced-lane top through detailed routing (outside CI)"
	@echo "make gate      gate-level test and reset check of the reduced-lane netlists (outside CI)"
	@echo "make gate-cells  check of the Verilator cell models against the ASAP7 library cells"
	@echo "make targets   the three performance targets over 20,000 rounds per figure, TARGETS_BLOCKS blocks at once (outside CI)"
	@echo "TOPS=...    override the modules linted and elaborated (now: $(TOPS))"

# Tool checks
tools-lint:
	@for tool in $(VERILATOR) $(SLANG); do \
	  command -v $$tool >/dev/null || { echo "lint: $$tool not found on PATH"; exit 1; }; \
	done

tools-elab:
	@command -v $(YOSYS) >/dev/null || { echo "elab: $(YOSYS) not found on PATH"; exit 1; }
	@command -v $(PYTHON) >/dev/null || { echo "elab: $(PYTHON) not found on PATH"; exit 1; }
	@$(YOSYS) -q -p 'help read_slang' >/dev/null 2>&1 || \
	  { echo "elab: $(YOSYS) has no read_slang command"; exit 1; }

# Lint
lint: lint-lists lint-verilator lint-slang
	@echo "== lint: passed for $(TOPS)"

# Every rtl/kao_*.sv must be named in both file lists, and every listed file must exist
lint-lists:
	@echo "== lint: checking $(SIM_LIST), $(SYN_LIST) and $(MACRO_LIST)"
	@status=0; \
	for file in rtl/kao_*.sv; do \
	  for list in $(SIM_LIST) $(SYN_LIST); do \
	    grep -qxF "$$file" $$list || { echo "lint: $$file is missing from $$list"; status=1; }; \
	  done; \
	done; \
	for file in $$(grep -hE '\.sv$$' $(SIM_LIST) $(SYN_LIST) $(MACRO_LIST)); do \
	  [ -f "$$file" ] || { echo "lint: $$file is listed but does not exist"; status=1; }; \
	done; \
	exit $$status

# Each run is top[@Name=value,...]; the RAM shapes also cover the macro path
lint-verilator: tools-lint
	@mkdir -p $(LINT_DIR)
	@status=0; \
	for run in $(RUNS); do \
	  spec=$${run%%@*}; top=$${spec%%:*}; params=""; defines=""; \
	  [ "$$run" != "$$spec" ] && params=$$(echo "$${run#*@}" | sed 's/^/-G/; s/,/ -G/g'); \
	  [ "$$spec" != "$$top" ] && defines="-DKAO_BLOCKS=$${spec#*:}"; \
	  name=$$(echo "$$run" | tr '@,=:' '____'); \
	  for build in sim syn; do \
	    if [ $$build = sim ]; then lists="-f $(SIM_LIST)"; else lists="-f $(SYN_LIST) -f $(MACRO_LIST)"; fi; \
	    cmd="$(VERILATOR) --lint-only -Wall --top-module $$top $$defines $$params $(WAIVERS) $$lists"; \
	    echo "$$cmd"; \
	    $$cmd > $(LINT_DIR)/verilator_$${build}_$$name.log 2>&1 \
	      || { cat $(LINT_DIR)/verilator_$${build}_$$name.log; status=1; }; \
	  done; \
	done; \
	exit $$status

lint-slang: tools-lint
	@mkdir -p $(LINT_DIR)
	@status=0; \
	for run in $(RUNS); do \
	  spec=$${run%%@*}; top=$${spec%%:*}; params=""; defines=""; \
	  [ "$$run" != "$$spec" ] && params=$$(echo "$${run#*@}" | sed 's/^/-G /; s/,/ -G /g'); \
	  [ "$$spec" != "$$top" ] && defines="-DKAO_BLOCKS=$${spec#*:}"; \
	  name=$$(echo "$$run" | tr '@,=:' '____'); \
	  for build in sim syn; do \
	    if [ $$build = sim ]; then lists="-f $(SIM_LIST)"; else lists="-f $(SYN_LIST) -f $(MACRO_LIST)"; fi; \
	    cmd="$(SLANG) $(SLANG_FLAGS) --top $$top $$defines $$params $$lists"; \
	    echo "$$cmd"; \
	    $$cmd > $(LINT_DIR)/slang_$${build}_$$name.log 2>&1 \
	      || { cat $(LINT_DIR)/slang_$${build}_$$name.log; status=1; }; \
	  done; \
	done; \
	exit $$status

# Elaboration
elab: tools-elab
	@mkdir -p $(ELAB_DIR)
	@status=0; \
	for run in $(RUNS); do \
	  spec=$${run%%@*}; top=$${spec%%:*}; params=""; blocks=""; \
	  [ "$$run" != "$$spec" ] && params=$${run#*@}; \
	  [ "$$spec" != "$$top" ] && blocks=$${spec#*:}; \
	  name=$(ELAB_DIR)/$$(echo "$$run" | tr '@,=:' '____'); \
	  rm -f $$name.log $$name.json; \
	  echo "KAO_ELAB_TOP=$$top KAO_ELAB_BLOCKS=$$blocks KAO_ELAB_PARAMS=$$params KAO_ELAB_NETLIST=$$name.json $(YOSYS) -q -l $$name.log -c lint/elab.tcl"; \
	  KAO_ELAB_TOP=$$top KAO_ELAB_BLOCKS=$$blocks KAO_ELAB_PARAMS=$$params KAO_ELAB_NETLIST=$$name.json \
	    timeout $(ELAB_TIMEOUT) $(YOSYS) -q -l $$name.log -c lint/elab.tcl >/dev/null 2>&1 || code=$$?; \
	  if [ "$${code:-0}" -eq 124 ]; then \
	    echo "elab: yosys did not finish $$run within $(ELAB_TIMEOUT) s"; status=1; \
	  elif [ "$${code:-0}" -ne 0 ]; then \
	    echo "elab: yosys failed for $$run"; tail -20 $$name.log || true; status=1; \
	  fi; \
	  code=0; \
	  $(PYTHON) lint/elab_check.py $$name.log $$name.json || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "== elab: passed"; else echo "== elab: FAILED"; fi; \
	exit $$status

# Tests
# Share the unit testbench objects with the mutant builds through ccache
CCACHE_ENV := $(if $(shell command -v ccache 2>/dev/null),OBJCACHE=ccache \
  CCACHE_DIR=$(abspath $(BUILD_DIR))/ccache CCACHE_BASEDIR=$(CURDIR) CCACHE_NOHASHDIR=1)

test-unit:
	@[ -f dv/tests.mk ] || { echo "test: dv/tests.mk not found"; exit 1; }
	$(CCACHE_ENV) $(MAKE) -f dv/tests.mk unit JOBS=$(JOBS) TEST_DIR=$(BUILD_DIR)/test

test:
	@[ -f dv/tests.mk ] || { echo "test: dv/tests.mk not found"; exit 1; }
	$(MAKE) -f dv/tests.mk test JOBS=$(JOBS) TEST_DIR=$(BUILD_DIR)/test

model-check:
	@[ -f dv/tests.mk ] || { echo "test: dv/tests.mk not found"; exit 1; }
	$(CCACHE_ENV) $(MAKE) -f dv/tests.mk test TESTS=model_check JOBS=$(JOBS) TEST_DIR=$(BUILD_DIR)/test

clean:
	rm -rf $(LINT_DIR) $(ELAB_DIR) $(BUILD_DIR)/test

# Mutants, each applied to a copy of the tree and run against its test
MUTANT_PARALLEL ?= $(JOBS)
MUTANT_BUILD_JOBS ?= 1
MUTANT_TIMEOUT ?= 1800

# Inside make ci, take the unchanged verdict of a unit test from test-unit when it
# passed there after the CI run began and after the last source edit
MUTANT_REUSE := $(if $(CI_START),--reuse $(BUILD_DIR)/test --since $(CI_START))

.PHONY: mutants mutants-check
mutants:
	@command -v $(PYTHON) >/dev/null || { echo "mutants: $(PYTHON) not found on PATH"; exit 1; }
	@command -v $(VERILATOR) >/dev/null || { echo "mutants: $(VERILATOR) not found on PATH"; exit 1; }
	$(CCACHE_ENV) $(PYTHON) dv/mutants/run.py --build $(BUILD_DIR) --parallel $(MUTANT_PARALLEL) \
	  --jobs $(MUTANT_BUILD_JOBS) --timeout $(MUTANT_TIMEOUT) $(MUTANT_REUSE)

mutants-check:
	$(PYTHON) dv/mutants/run.py --check

include dv/coverage/coverage.mk
include dv/tests_blocks1.mk
include formal/formal.mk
include syn/synth.mk
include dv/targets/targets.mk
