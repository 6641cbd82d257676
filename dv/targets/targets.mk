# Customer target measurements

TARGETS_BLOCKS ?= 1
TARGETS_DIR ?= $(BUILD_DIR)/targets$(if $(filter-out 1,$(TARGETS_BLOCKS)),_blocks$(TARGETS_BLOCKS))
TARGETS_JOBS ?= 4
TARGETS_CODES ?= bb72
TARGETS_ROUNDS ?= 20000
TARGETS_TRIALS ?= 400
TARGETS_TRIAL_ROUNDS ?= 50
TARGETS_BATCH ?= 20
TARGETS_CORRELATED ?= 0
TARGETS_TB := $(BUILD_DIR)/test/tb/obj/Vkao_tb_top

# Runs at other block counts, read for the largest count that meets a missed figure
TARGETS_COMPARE ?= $(wildcard $(BUILD_DIR)/targets $(BUILD_DIR)/targets_blocks*)
TARGETS_PROTOCOL = --codes "$(TARGETS_CODES)" --rounds $(TARGETS_ROUNDS) --trials $(TARGETS_TRIALS) \
  --trial-rounds $(TARGETS_TRIAL_ROUNDS) --batch $(TARGETS_BATCH) --correlated $(TARGETS_CORRELATED) \
  --blocks $(TARGETS_BLOCKS) --compare $(TARGETS_COMPARE)

.PHONY: targets targets-score targets-seeds targets-benefit targets-benefit-score targets-benefit-model \
  targets-benefit-calibrate

# Build the top-level testbench, then run and score every experiment
targets:
	@command -v $(PYTHON) >/dev/null || { echo "targets: $(PYTHON) not found on PATH"; exit 1; }
	@echo "== targets: testbench build in $(BUILD_DIR)/test/tb, $(TARGETS_BLOCKS) block(s) running, $(TARGETS_JOBS) parallel runs"
	$(MAKE) -f dv/tests.mk TEST_DIR=$(BUILD_DIR)/test JOBS=$(JOBS) $(TARGETS_TB)
	$(PYTHON) dv/py/kao_targets.py run --tb $(TARGETS_TB) --out $(TARGETS_DIR) \
	  --parallel $(TARGETS_JOBS) $(TARGETS_PROTOCOL)

# Score the experiments of the last run again without running them
targets-score:
	$(PYTHON) dv/py/kao_targets.py score --out $(TARGETS_DIR) $(TARGETS_PROTOCOL)

# List the seeds of the protocol and check them against each other and the other tests
targets-seeds:
	$(PYTHON) dv/py/kao_targets.py seeds $(TARGETS_PROTOCOL)

# Decode the same Y-correlated samples with correlated mode set and clear
targets-benefit:
	@echo "== targets-benefit: testbench build in $(BUILD_DIR)/test/tb, $(TARGETS_JOBS) parallel runs"
	$(MAKE) -f dv/tests.mk TEST_DIR=$(BUILD_DIR)/test JOBS=$(JOBS) $(TARGETS_TB)
	$(PYTHON) dv/py/kao_targets.py benefit --tb $(TARGETS_TB) --out $(TARGETS_DIR)/benefit \
	  --parallel $(TARGETS_JOBS) $(TARGETS_PROTOCOL)

targets-benefit-score:
	$(PYTHON) dv/py/kao_targets.py benefit-score --out $(TARGETS_DIR)/benefit $(TARGETS_PROTOCOL)

# The same protocol on the bit-exact NumPy decoder, without the testbench and without cuts
targets-benefit-model:
	$(PYTHON) dv/py/kao_targets.py benefit-model --parallel $(TARGETS_JOBS) $(TARGETS_PROTOCOL)

# Mode-clear failures of the benefit samples at candidate rates, on the bit-exact model
targets-benefit-calibrate:
	$(PYTHON) dv/py/kao_targets.py benefit-calibrate --parallel $(TARGETS_JOBS) --codes "$(TARGETS_CODES)" \
	  --trial-rounds $(TARGETS_TRIAL_ROUNDS)
