# Formal proofs with SymbiYosys

FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_PROOFS ?= post_fifo dma dma_progress ingress window window_release
FORMAL_TIMEOUT ?= 480
FORMAL_JOBS ?= 4
SBY ?= sby

.PHONY: formal tools-formal

tools-formal:
	@for tool in $(SBY) $(YOSYS) yosys-abc yices-smt2 bitwuzla boolector; do \
	  command -v $$tool >/dev/null || { echo "formal: $$tool not found on PATH"; exit 1; }; \
	done
	@$(YOSYS) -q -p 'help read_slang' >/dev/null 2>&1 || \
	  { echo "formal: $(YOSYS) has no read_slang command"; exit 1; }

# Shrink the lanes and the detector FIFO for the proofs
$(FORMAL_DIR)/small/kao_pkg.sv: rtl/kao_pkg.sv syn/formal.mk
	@mkdir -p $(dir $@)
	@sed -E -e 's/(Lanes = )64;/\12;/' \
	  -e 's/(FifoRounds = )64;/\18;/' \
	  -e 's/(FifoAddrW = )6;/\13;/' \
	  -e 's/(FifoLevelW = )7;/\14;/' \
	  -e "s/(WatermarkReset = )7'd48;/\1FifoLevelW'(6);/" $< > $@
	@for name in 'Lanes = 2;' 'FifoRounds = 8;' 'FifoAddrW = 3;' 'FifoLevelW = 4;' "FifoLevelW'(6);"; do \
	  grep -qF "$$name" $@ || { echo "formal: could not shrink kao_pkg ($$name)"; rm -f $@; exit 1; }; \
	done

# Run every proof in parallel, each with its own time limit
formal: tools-formal $(FORMAL_DIR)/small/kao_pkg.sv
	@mkdir -p $(FORMAL_DIR)
	@echo "== formal: $(FORMAL_PROOFS)"
	@for proof in $(FORMAL_PROOFS); do rm -f $(FORMAL_DIR)/$$proof.rc $(FORMAL_DIR)/$$proof.log; done
	@start=$$(date +%s); \
	printf '%s\n' $(FORMAL_PROOFS) | xargs -P $(FORMAL_JOBS) -I{} sh -c '\
	  echo "formal: {} started"; \
	  timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_DIR)/{} formal/kao_{}.sby \
	    > $(FORMAL_DIR)/{}.log 2>&1; \
	  echo $$? > $(FORMAL_DIR)/{}.rc; \
	  echo "formal: {} finished, $$(grep -h "DONE" $(FORMAL_DIR)/{}.log | tail -1 | sed "s/.*DONE/DONE/")"' ; \
	passed=0; failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  rc=$$(cat $(FORMAL_DIR)/$$proof.rc 2>/dev/null || echo 1); \
	  if [ "$$rc" = 0 ] && grep -q 'DONE (PASS, rc=0)' $(FORMAL_DIR)/$$proof.log; then \
	    passed=$$((passed + 1)); echo "formal: $$proof PASS"; \
	  else \
	    failed=$$((failed + 1)); \
	    if [ "$$rc" = 124 ]; then echo "formal: $$proof did not finish within $(FORMAL_TIMEOUT) s"; \
	    else echo "formal: $$proof FAIL (rc $$rc)"; grep -h 'summary:' $(FORMAL_DIR)/$$proof.log | tail -8; fi; \
	  fi; \
	done; \
	echo "== formal: $$passed passed, $$failed failed in $$(( $$(date +%s) - start )) s"; \
	[ $$failed -eq 0 ]
