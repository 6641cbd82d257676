# Top-level tests on the 1-block build

# Pick tests whose checks depend on the block count: the two-record escalation queue, the
# context of a store error, the 96-cycle iteration, the absent banks and a block restart
BLOCKS1_TESTS ?= smoke_bb72_x full_size_rate last_windows_deadline dma_errors store_err_fifo \
                 corr_bb72 blocks_staggered blocks_load_refused
BLOCKS1_DIR := $(BUILD_DIR)/test/blocks1

.PHONY: test-blocks1

test-blocks1:
	@[ -f dv/tests.mk ] || { echo "test-blocks1: dv/tests.mk not found"; exit 1; }
	@echo "== test-blocks1: $(words $(BLOCKS1_TESTS)) top-level tests with 1 block, started $$(date -u +%H:%M:%S)"
	@start=$$(date +%s); status=0; \
	$(MAKE) -f dv/tests.mk test TB_BLOCKS=1 TESTS="$(BLOCKS1_TESTS)" JOBS=$(JOBS) TEST_DIR=$(BLOCKS1_DIR) \
	  || status=1; \
	[ $$status -eq 0 ] && verdict=passed || verdict=FAILED; \
	echo "== test-blocks1: $$verdict in $$(( $$(date +%s) - start )) s"; \
	exit $$status
