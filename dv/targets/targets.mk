# Customer target measurements

TARGETS_DIR ?= $(BUILD_DIR)/targets
TARGETS_JOBS ?= 4
TARGETS_CODES ?= bb72
TARGETS_ROUNDS ?= 20000
TARGETS_TRIALS ?= 400
TARGETS_TRIAL_ROUNDS ?= 50
TARGETS_BATCH ?= 20
TARGETS_TB := $(BUILD_DIR)/test/tb/obj/Vkao_tb_top
TARGETS_PROTOCOL = --codes "$(TARGETS_CODES)" --rounds $(TARGETS_ROUNDS) --trials $(TARGETS_TRIALS) \
  --trial-rounds $(TARGETS_TRIAL_ROUNDS) --batch $(TARGETS_BATCH)

.PHONY: targets targets-score targets-seeds

# Build the top-level testbench, then run and score every experiment
targets:
	@command -v $(PYTHON) >/dev/null || { echo "targets: $(PYTHON) not found on PATH"; exit 1; }
	@echo "== targets: testbench build in $(BUILD_DIR)/test/tb, $(TARGETS_JOBS) parallel runs"
	$(MAKE) -f dv/tests.mk TEST_DIR=$(BUILD_DIR)/test JOBS=$(JOBS) $(TARGETS_TB)
	$(PYTHON) dv/py/kao_targets.py run --tb $(TARGETS_TB) --out $(TARGETS_DIR) \
	  --parallel $(TARGETS_JOBS) $(TARGETS_PROTOCOL)

# Score the experiments of the last run again without running them
targets-score:
	$(PYTHON) dv/py/kao_targets.py score --out $(TARGETS_DIR) $(TARGETS_PROTOCOL)

# List the seeds of the protocol and check them against each other and the other tests
targets-seeds:
	$(PYTHON) dv/py/kao_targets.py seeds $(TARGETS_PROTOCOL)
