# Coverage of the top-level tests

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
BUILD_DIR ?= build
VERILATOR ?= verilator
PYTHON ?= python3
MAKEFLAGS += --no-print-directory

COV_DIR := $(BUILD_DIR)/cov
COV_TB_DIR := $(COV_DIR)/tb
COV_BIN := $(COV_TB_DIR)/obj/Vkao_tb_top
COV_RUN_DIR := $(COV_DIR)/run
COV_CASE_DIR := $(COV_DIR)/test/cases
COV_MERGED := $(COV_DIR)/merged.dat
COV_REPORT := $(COV_DIR)/report.txt
COV_SOURCES := $(sort $(wildcard dv/coverage/kao_cov_*.sv))
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_KNOWN := dv/known_issues.txt
COV_SCRIPT := dv/coverage/kao_cov_report.py
JOBS ?= 2
COV_JOBS ?= $(JOBS)
COV_TIMEOUT ?= 1800
COV_INSTRUMENT := --coverage-line --coverage-user
COV_MAKE := $(MAKE) -f dv/coverage/coverage.mk BUILD_DIR=$(BUILD_DIR) COV_JOBS=$(COV_JOBS) VERILATOR=$(VERILATOR) PYTHON=$(PYTHON)
VERILATOR_COVERAGE ?= verilator_coverage

# The customer's limits, never lowered
COV_MIN_LINE := 90
COV_MIN_BRANCH := 90
COV_SECTIONS := "Line coverage" "Branch coverage" "Exclusions" "Cover points" "Not reached" "Result"

# Read one setting of the test list, expanded only when a coverage recipe runs
cov_setting = $(shell $(MAKE) -s -f dv/tests.mk -pnq TEST_DIR=$(COV_DIR)/test JOBS=$(COV_JOBS) \
                2>/dev/null | sed -nE 's/^$(1) :?= //p' | head -1)
COV_TB_SOURCES = $(call cov_setting,TB_SOURCES)
COV_TB_FLAGS = $(shell echo '$(call cov_setting,TB_FLAGS)' | sed -E 's/--build-jobs [0-9]+//')
COV_SEEDS = $(call cov_setting,TOP_SEEDS)
COV_CASES = $(call cov_setting,GEN_CASES) $(call cov_setting,BLOCK_CASE_FILES)
COV_MAX_CYCLES = $(call cov_setting,MAX_CYCLES)
COV_ALIASES = $(call cov_setting,TOP_ALIASES)
COV_TESTS = $(foreach entry,$(COV_SEEDS),$(word 1,$(subst :, ,$(entry))))
cov_seed = $(word 2,$(subst :, ,$(filter $(1):%,$(COV_SEEDS))))
cov_alias = $(word $(2),$(subst :, ,$(filter $(1):%,$(COV_ALIAS_LIST))))

# Start the longest runs first, so that the short ones fill the end. The list holds the
# tests that took 10 s or more in a coverage run, longest first. Unlisted tests follow
# in the order of dv/tests.mk.
COV_SLOW_FIRST := cascade_stream round_wrap debug_clear_deadline long_run_debug long_run short_rounds \
                  short_rounds_clear seq_err readout_late debug_back_to_back debug_pair cfg_settle_reload
COV_RUN_ORDER = $(filter $(COV_TESTS),$(COV_SLOW_FIRST)) $(filter-out $(COV_SLOW_FIRST),$(COV_TESTS))

.PHONY: coverage coverage-build coverage-run coverage-report coverage-clean

coverage:
	@echo "== coverage: started $$(date -u +%H:%M:%S) on $(COV_JOBS) jobs"
	@mkdir -p $(COV_DIR)
	@rm -f $(COV_REPORT) $(COV_DIR)/run.log
	@start=$$(date +%s); status=0; \
	$(COV_MAKE) coverage-build || status=1; \
	if [ $$status -eq 0 ]; then \
	  $(COV_MAKE) coverage-run || status=1; \
	  $(COV_MAKE) coverage-report || status=1; \
	fi; \
	figures=$$(sed -nE 's/^  (line .* cover points hit)$$/\1/p' $(COV_REPORT) 2>/dev/null | head -1); \
	tests=$$(sed -nE 's/^coverage: ([0-9]+ passed, [0-9]+ failed)$$/\1/p' $(COV_DIR)/run.log 2>/dev/null | tail -1); \
	[ $$status -eq 0 ] && verdict=PASS || verdict=FAIL; \
	echo "== coverage: $$verdict, $${figures:-no figures}, tests $${tests:-not run}, $$(( $$(date +%s) - start )) s"; \
	exit $$status

# Build the testbench with line, branch and cover-point counters
coverage-build:
	@command -v $(VERILATOR) >/dev/null || { echo "coverage: $(VERILATOR) not found on PATH"; exit 1; }
	@command -v $(VERILATOR_COVERAGE) >/dev/null || \
	  { echo "coverage: $(VERILATOR_COVERAGE) not found on PATH"; exit 1; }
	@[ -n "$(COV_SOURCES)" ] || { echo "coverage: no cover modules in dv/coverage"; exit 1; }
	@[ -n "$(strip $(COV_TB_SOURCES))" ] || { echo "coverage: no testbench sources from dv/tests.mk"; exit 1; }
	@mkdir -p $(COV_TB_DIR)
	@echo "coverage: building kao_tb_top with $(words $(COV_SOURCES)) cover modules on $(COV_JOBS) jobs"
	@start=$$(date +%s); \
	if ! $(VERILATOR) $(COV_TB_FLAGS) --build-jobs $(COV_JOBS) $(COV_INSTRUMENT) \
	    --Mdir $(COV_TB_DIR)/obj $(COV_TB_SOURCES) $(COV_SOURCES) > $(COV_TB_DIR)/build.log 2>&1 \
	    || [ ! -x $(COV_BIN) ]; then \
	  echo "coverage: build failed, see $(COV_TB_DIR)/build.log"; \
	  grep -m 20 -E "%Error" $(COV_TB_DIR)/build.log || tail -20 $(COV_TB_DIR)/build.log; \
	  rm -f $(COV_BIN); exit 1; \
	fi; \
	echo "coverage: built $(COV_BIN) in $$(( $$(date +%s) - start )) s"

# Run every top-level test with its own seed; a listed known issue is reported and does not fail
coverage-run:
	@[ -x $(COV_BIN) ] || { echo "coverage: $(COV_BIN) missing, run make coverage-build"; exit 1; }
	@[ -n "$(strip $(COV_TESTS))" ] || { echo "coverage: no tests in dv/tests.mk"; exit 1; }
	@$(MAKE) -s -f dv/tests.mk TEST_DIR=$(COV_DIR)/test $(COV_CASES)
	@rm -rf $(COV_RUN_DIR)
	@mkdir -p $(COV_RUN_DIR)
	@echo "coverage: running $(words $(COV_TESTS)) top-level tests on $(COV_JOBS) jobs"
	@$(COV_MAKE) -k -j $(COV_JOBS) $(foreach test,$(COV_RUN_ORDER),$(COV_RUN_DIR)/$(test)/result) \
	  COV_SEED_LIST="$(COV_SEEDS)" COV_ALIAS_LIST="$(COV_ALIASES)" COV_CYCLES=$(COV_MAX_CYCLES) || true
	@passed=0; failed=0; known=0; \
	for test in $(COV_TESTS); do \
	  reason=$$(grep -E "^$$test( |$$)" $(COV_KNOWN) 2>/dev/null | head -1 | cut -s -d' ' -f2- || true); \
	  if [ "$$(cat $(COV_RUN_DIR)/$$test/result 2>/dev/null)" = PASS ]; then \
	    passed=$$((passed + 1)); echo "PASS $$test"; \
	  elif grep -qE "^$$test( |$$)" $(COV_KNOWN) 2>/dev/null; then \
	    known=$$((known + 1)); echo "KNOWN $$test: $$reason (log in $(COV_RUN_DIR)/$$test/run.log)"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL $$test (log in $(COV_RUN_DIR)/$$test/run.log)"; \
	  fi; \
	done; \
	echo "coverage: $$known known failures, left out of the merge"; \
	echo "coverage: $$passed passed, $$((failed + known)) failed" | tee $(COV_DIR)/run.log; \
	[ $$failed -eq 0 ]

# One test; the result file holds PASS only for a clean run that wrote its database
$(COV_RUN_DIR)/%/result:
	@mkdir -p $(@D)
	@seed=$(word 2,$(subst :, ,$(filter $*:%,$(COV_SEED_LIST)))); \
	test=$(or $(call cov_alias,$*,2),$*); \
	cases=$(COV_CASE_DIR)$(if $(call cov_alias,$*,3),/$(call cov_alias,$*,3)); \
	start=$$(date +%s); \
	if timeout $(COV_TIMEOUT) $(COV_BIN) +test=$$test +seed=$$seed +max_cycles=$(COV_CYCLES) \
	    +extra_cases=$$cases +verilator+seed+$$seed +verilator+rand+reset+2 \
	    +verilator+coverage+file+$(@D)/coverage.dat > $(@D)/run.log 2>&1 \
	    && grep -q "^PASS $$test" $(@D)/run.log \
	    && ! grep -qE "^FAIL|%Error|%Fatal" $(@D)/run.log \
	    && [ -s $(@D)/coverage.dat ]; then \
	  echo PASS > $@; \
	else \
	  echo FAIL > $@; \
	fi; \
	line=$$(grep -m 1 -E "^(PASS|FAIL)" $(@D)/run.log || grep -m 1 -E "%Error|%Fatal" $(@D)/run.log \
	  || echo "no result line"); \
	echo "coverage: $* seed $$seed: $$line ($$(( $$(date +%s) - start )) s)"

# Merge the databases of the passing tests and check the figures
coverage-report:
	@files=""; runs=""; \
	for test in $(COV_TESTS); do \
	  if [ "$$(cat $(COV_RUN_DIR)/$$test/result 2>/dev/null)" = PASS ]; then \
	    files="$$files $(COV_RUN_DIR)/$$test/coverage.dat"; \
	    runs="$$runs --run $$test=$(COV_RUN_DIR)/$$test/coverage.dat"; \
	  else \
	    echo "coverage: $$test left out of the merge because it did not pass"; \
	  fi; \
	done; \
	[ -n "$$files" ] || { echo "coverage: no passing test to merge"; exit 1; }; \
	rm -f $(COV_MERGED); \
	$(VERILATOR_COVERAGE) --write $(COV_MERGED) $$files > $(COV_DIR)/merge.log 2>&1 \
	  || { cat $(COV_DIR)/merge.log; echo "coverage: merge failed"; exit 1; }; \
	rm -rf $(COV_DIR)/annotated; \
	$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotated $(COV_MERGED) >> $(COV_DIR)/merge.log 2>&1 \
	  || { cat $(COV_DIR)/merge.log; echo "coverage: annotation failed"; exit 1; }; \
	echo "coverage: merged $$(echo $$files | wc -w) databases into $(COV_MERGED)"; \
	status=0; \
	$(PYTHON) $(COV_SCRIPT) $(COV_MERGED) --exclusions $(COV_EXCLUSIONS) \
	  --min-line $(COV_MIN_LINE) --min-branch $(COV_MIN_BRANCH) $$runs > $(COV_REPORT) 2>&1 \
	  || status=1; \
	cat $(COV_REPORT); \
	for section in $(COV_SECTIONS); do \
	  grep -qx "== $$section" $(COV_REPORT) || { echo "coverage: report section $$section missing"; status=1; }; \
	done; \
	echo "coverage: report in $(COV_REPORT), annotated sources in $(COV_DIR)/annotated"; \
	exit $$status

coverage-clean:
	rm -rf $(COV_DIR)/tb $(COV_RUN_DIR) $(COV_DIR)/test $(COV_DIR)/annotated $(COV_MERGED) $(COV_REPORT)
