# Formal proofs with SymbiYosys

FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_FILES := $(sort $(wildcard formal/kao_*.sby))
FORMAL_NAMES := $(patsubst formal/kao_%.sby,%,$(FORMAL_FILES))

# Start the longest proofs first, so that the short ones fill the end. The list holds
# the proofs that took over 60 s when run alone, longest first. Unlisted proofs follow
# by name.
FORMAL_SLOW_FIRST := secded_64 dma_progress window secded_48
FORMAL_PROOFS ?= $(filter $(FORMAL_NAMES),$(FORMAL_SLOW_FIRST)) $(filter-out $(FORMAL_SLOW_FIRST),$(FORMAL_NAMES))
FORMAL_TIMEOUT ?= 900
FORMAL_JOBS ?= $(JOBS)
FORMAL_SOLVERS := yosys-abc yices-smt2 bitwuzla boolector
FORMAL_KNOWN := dv/known_issues.txt
SBY ?= sby

# The proof files read the reduced package from this path, whatever BUILD_DIR is
FORMAL_SMALL_PKG := build/formal/small/kao_pkg.sv

.PHONY: formal tools-formal

tools-formal:
	@for tool in $(SBY) $(YOSYS) $(FORMAL_SOLVERS); do \
	  command -v $$tool >/dev/null || { echo "formal: $$tool not found on PATH"; exit 1; }; \
	done
	@$(YOSYS) -q -p 'help read_slang' >/dev/null 2>&1 || \
	  { echo "formal: $(YOSYS) has no read_slang command"; exit 1; }
	@[ -n "$(FORMAL_FILES)" ] || { echo "formal: no proof files in formal/"; exit 1; }

# Shrink the lanes and the detector FIFO for the proofs
$(FORMAL_SMALL_PKG): rtl/kao_pkg.sv formal/formal.mk
	@mkdir -p $(dir $@)
	@sed -E -e 's/^(`define KAO_LANES )64$$/\12/' \
	  -e 's/(FifoRounds = )64;/\18;/' \
	  -e 's/(FifoAddrW = )6;/\13;/' \
	  -e 's/(FifoLevelW = )7;/\14;/' \
	  -e "s/(WatermarkReset = )7'd48;/\1FifoLevelW'(6);/" $< > $@
	@for name in '`define KAO_LANES 2' 'FifoRounds = 8;' 'FifoAddrW = 3;' 'FifoLevelW = 4;' \
	    "FifoLevelW'(6);"; do \
	  grep -qF "$$name" $@ || { echo "formal: could not shrink kao_pkg ($$name)"; rm -f $@; exit 1; }; \
	done

# Run every proof file, each with its own time limit
# A proof listed in the known issues fails without failing the target, but only on a
# counterexample. A time-out or a tool error still fails it.
formal: tools-formal $(FORMAL_SMALL_PKG)
	@mkdir -p $(FORMAL_DIR)
	@echo "== formal: $(words $(FORMAL_PROOFS)) proofs, $(FORMAL_JOBS) at a time, $(FORMAL_TIMEOUT) s each"
	@for proof in $(FORMAL_PROOFS); do \
	  [ -f formal/kao_$$proof.sby ] || { echo "formal: formal/kao_$$proof.sby not found"; exit 1; }; \
	  rm -f $(FORMAL_DIR)/$$proof.rc $(FORMAL_DIR)/$$proof.log $(FORMAL_DIR)/$$proof.time; \
	done
	@start=$$(date +%s); \
	printf '%s\n' $(FORMAL_PROOFS) | xargs -P $(FORMAL_JOBS) -I{} sh -c '\
	  echo "formal: {} started"; \
	  begin=$$(date +%s); \
	  timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_DIR)/{} formal/kao_{}.sby \
	    > $(FORMAL_DIR)/{}.log 2>&1; \
	  echo $$? > $(FORMAL_DIR)/{}.rc; \
	  echo $$(( $$(date +%s) - begin )) > $(FORMAL_DIR)/{}.time; \
	  echo "formal: {} finished in $$(cat $(FORMAL_DIR)/{}.time) s, \
	$$(grep -h "DONE" $(FORMAL_DIR)/{}.log | tail -1 | sed "s/.*DONE/DONE/")"'; \
	passed=0; failed=0; known=0; \
	for proof in $(sort $(FORMAL_PROOFS)); do \
	  file=formal/kao_$$proof.sby; \
	  mode=$$(sed -nE 's/^mode[[:space:]]+([a-z]+).*/\1/p' $$file | head -1); \
	  depth=$$(sed -nE 's/^depth[[:space:]]+([0-9]+).*/\1/p' $$file | head -1); \
	  case "$$mode" in \
	    prove) kind="proved by k-induction, depth $${depth:-20}" ;; \
	    bmc) kind="bounded only, depth $${depth:-20}" ;; \
	    *) kind="mode $${mode:-unset}" ;; \
	  esac; \
	  rc=$$(cat $(FORMAL_DIR)/$$proof.rc 2>/dev/null || echo none); \
	  if [ "$$rc" = 0 ] && grep -q 'DONE (PASS, rc=0)' $(FORMAL_DIR)/$$proof.log \
	      && { [ "$$mode" = prove ] || [ "$$mode" = bmc ]; }; then \
	    passed=$$((passed + 1)); echo "formal: PASS $$proof ($$kind)"; \
	  elif grep -q 'DONE (FAIL, rc=2)' $(FORMAL_DIR)/$$proof.log 2>/dev/null \
	      && grep -qE "^formal/kao_$$proof.sby( |$$)" $(FORMAL_KNOWN); then \
	    known=$$((known + 1)); \
	    echo "formal: KNOWN $$proof (counterexample, rc $$rc): $$(grep -E "^formal/kao_$$proof.sby " $(FORMAL_KNOWN) | head -1 | cut -d' ' -f2-)"; \
	    grep -h 'summary: .*failed assertion' $(FORMAL_DIR)/$$proof.log | tail -1; \
	  else \
	    failed=$$((failed + 1)); \
	    if [ "$$rc" = 124 ]; then echo "formal: FAIL $$proof (no answer within $(FORMAL_TIMEOUT) s)"; \
	    else echo "formal: FAIL $$proof ($$kind, rc $$rc, log in $(FORMAL_DIR)/$$proof.log)"; \
	      grep -h 'summary:\|ERROR' $(FORMAL_DIR)/$$proof.log 2>/dev/null | tail -8; fi; \
	  fi; \
	done; \
	echo "formal: $$passed passed, $$((failed + known)) failed, $$known of them known issues"; \
	if [ $$failed -eq 0 ]; then verdict=PASS; else verdict=FAIL; fi; \
	echo "== formal: $$verdict, $$passed of $$((passed + failed + known)) proofs in $$(( $$(date +%s) - start )) s"; \
	[ $$failed -eq 0 ]
