# Unit and top-level tests

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

VERILATOR ?= verilator
PYTHON ?= python3
JOBS ?= 2
SEED ?= 1
TEST_DIR ?= build/test
KNOWN_ISSUES := dv/known_issues.txt

# Compile the unit models with light C++ optimisation. Every unit test runs for about
# a second, so the build dominates, in test-unit and in each mutant run alike.
UNIT_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# Build the largest benches with no optimisation at all. Their build takes less than half
# the processor time at -O0 and their runs still take seconds.
UNIT_OPT_NONE := -MAKEFLAGS "OPT_FAST=-O0"

# Compile each generated C++ file on its own, so that a mutant build recompiles only the
# files its change reaches and takes the rest from the test-unit objects in ccache.
# Verilator otherwise groups the files by the number of build jobs, which differs
# between test-unit and the mutant builds.
UNIT_GROUPS ?= 0

VERILATOR_FLAGS := --binary --assert --timing -Wall -Wno-fatal --x-assign unique --x-initial unique \
                   -Irtl -Idv/unit --build-jobs $(JOBS) --output-groups $(UNIT_GROUPS) \
                   $(if $(UNIT_OPT),-MAKEFLAGS "$(UNIT_OPT)")

# Unit tests
UNIT_TESTS := model_selftest shift ram ram_asap7 secded cnu msg msg_asap7 ingress window csr csr_settle dma commit conv post sched sched_blocks4 relay
UNIT_TESTS += window_blocks4 ingress_blocks4
UNIT_TESTS += csr_blocks4 csr_settle_blocks4

# The reference model's own checks, built with the lint warnings of the model runner off
model_selftest_TOP := kao_model_selftest
model_selftest_SOURCES := rtl/kao_pkg.sv dv/model/kao_model_pkg.sv dv/model/kao_model_selftest.sv
model_selftest_FLAGS := -Wno-lint -Wno-style

shift_TOP := kao_shift_tb
shift_SOURCES := rtl/kao_shift.sv dv/unit/kao_shift_tb.sv
shift_FLAGS :=

RAM_SOURCES := rtl/kao_ram_1rw.sv rtl/kao_ram_1r1w.sv dv/unit/kao_ram_1rw_check.sv \
               dv/unit/kao_ram_1r1w_check.sv dv/unit/kao_ram_tb.sv

ram_TOP := kao_ram_tb
ram_SOURCES := $(RAM_SOURCES)
ram_FLAGS :=

secded_TOP := kao_secded_tb
secded_SOURCES := rtl/kao_pkg.sv rtl/kao_secded_enc.sv rtl/kao_secded_dec.sv rtl/kao_parity.sv \
                  dv/unit/kao_secded_check.sv dv/unit/kao_parity_check.sv dv/unit/kao_secded_tb.sv
secded_FLAGS :=

cnu_TOP := kao_cnu_tb
cnu_SOURCES := rtl/kao_pkg.sv rtl/kao_cnu.sv dv/unit/kao_cnu_tb.sv
cnu_FLAGS :=

msg_TOP := kao_msg_tb
msg_SOURCES := rtl/kao_pkg.sv rtl/kao_ram_1r1w.sv rtl/kao_parity.sv rtl/kao_msg.sv dv/unit/kao_msg_tb.sv
msg_FLAGS :=

# The macro build puts the store on register-file tiles with buffered control copies
msg_asap7_TOP := kao_msg_tb
msg_asap7_SOURCES := $(msg_SOURCES) $(sort $(wildcard dv/unit/asap7/*.sv))
msg_asap7_FLAGS := -DKAO_ASAP7
msg_asap7_ARGS := +verilator+rand+reset+2

ingress_TOP := kao_ingress_tb
ingress_SOURCES := rtl/kao_pkg.sv rtl/kao_ram_1rw.sv rtl/kao_secded_enc.sv rtl/kao_secded_dec.sv \
                   rtl/kao_ingress.sv dv/unit/kao_ingress_tb.sv
ingress_FLAGS :=

window_TOP := kao_window_tb
window_SOURCES := rtl/kao_pkg.sv rtl/kao_ram_1rw.sv rtl/kao_secded_enc.sv rtl/kao_secded_dec.sv \
                  rtl/kao_shift.sv rtl/kao_ingress.sv \
                  rtl/kao_window_patch.sv rtl/kao_window_store.sv rtl/kao_window.sv \
                  dv/unit/kao_window_tb.sv
window_FLAGS :=

ingress_blocks4_TOP := $(ingress_TOP)
ingress_blocks4_SOURCES := $(ingress_SOURCES)
ingress_blocks4_FLAGS := $(ingress_FLAGS) -DKAO_BLOCKS=4

window_blocks4_TOP := $(window_TOP)
window_blocks4_SOURCES := $(window_SOURCES)
window_blocks4_FLAGS := $(window_FLAGS) -DKAO_BLOCKS=4

CSR_SOURCES := rtl/kao_pkg.sv rtl/kao_csr_parser.sv rtl/kao_csr_checker.sv rtl/kao_csr_loader.sv \
               rtl/kao_csr_block.sv rtl/kao_csr.sv

csr_TOP := kao_csr_tb
csr_SOURCES := $(CSR_SOURCES) dv/unit/kao_csr_tb.sv
# Turn off the gate optimization of Verilator for this bench. It took over four fifths of
# the conversion time, which every kao_csr mutant pays again, and the C++ it leaves is no larger.
csr_FLAGS := $(UNIT_OPT_NONE) -fno-gate

# The settle phase against the real steering, in a bench of its own to keep both builds short
csr_settle_TOP := kao_csr_settle_tb
csr_settle_SOURCES := $(CSR_SOURCES) rtl/kao_sched_steer.sv dv/unit/kao_csr_settle_tb.sv
csr_settle_FLAGS := $(UNIT_OPT_NONE)

csr_blocks4_TOP := $(csr_TOP)
csr_blocks4_SOURCES := $(csr_SOURCES)
csr_blocks4_FLAGS := $(csr_FLAGS) -DKAO_BLOCKS=4

csr_settle_blocks4_TOP := $(csr_settle_TOP)
csr_settle_blocks4_SOURCES := $(csr_settle_SOURCES)
csr_settle_blocks4_FLAGS := $(csr_settle_FLAGS) -DKAO_BLOCKS=4

dma_TOP := kao_dma_tb
dma_SOURCES := rtl/kao_pkg.sv rtl/kao_ram_1rw.sv rtl/kao_secded_enc.sv rtl/kao_secded_dec.sv \
               rtl/kao_dma_queue.sv rtl/kao_dma.sv dv/unit/kao_dma_tb.sv
dma_FLAGS :=

UNIT_TESTS += dma_blocks4
dma_blocks4_TOP := $(dma_TOP)
dma_blocks4_SOURCES := $(dma_SOURCES)
dma_blocks4_FLAGS := $(dma_FLAGS) -DKAO_BLOCKS=4

commit_TOP := kao_commit_tb
commit_SOURCES := rtl/kao_pkg.sv rtl/kao_ram_1rw.sv rtl/kao_secded_enc.sv rtl/kao_secded_dec.sv \
                  rtl/kao_commit_frames.sv rtl/kao_commit.sv dv/unit/kao_commit_tb.sv
commit_FLAGS :=

UNIT_TESTS += commit_blocks4
commit_blocks4_TOP := $(commit_TOP)
commit_blocks4_SOURCES := $(commit_SOURCES)
commit_blocks4_FLAGS := $(commit_FLAGS) -DKAO_BLOCKS=4

post_TOP := kao_post_tb
post_SOURCES := rtl/kao_pkg.sv rtl/kao_post_pkg.sv rtl/kao_ram_1r1w.sv rtl/kao_parity.sv rtl/kao_shift.sv rtl/kao_post_fifo.sv \
                rtl/kao_post_fwd.sv rtl/kao_post_back.sv rtl/kao_post.sv \
                rtl/kao_msg.sv dv/unit/kao_post_tb.sv
# Bound loop unrolling, which otherwise makes the generated model too large to compile
post_FLAGS := --unroll-count 4

sched_TOP := kao_sched_tb
SCHED_SOURCES := rtl/kao_pkg.sv rtl/kao_sched_pkg.sv rtl/kao_sched_arb.sv rtl/kao_sched_steer.sv \
                 rtl/kao_sched_board.sv rtl/kao_sched_corr.sv rtl/kao_sched_ctx.sv rtl/kao_sched.sv
sched_SOURCES := $(SCHED_SOURCES) dv/unit/kao_sched_tb.sv
sched_FLAGS :=

sched_blocks4_TOP := kao_sched_tb
sched_blocks4_SOURCES := $(sched_SOURCES)
sched_blocks4_FLAGS := -DKAO_BLOCKS=4

relay_TOP := kao_relay_tb
relay_SOURCES := rtl/kao_pkg.sv rtl/kao_ram_1rw.sv rtl/kao_adder_tree.sv rtl/kao_secded_enc.sv \
                 rtl/kao_secded_dec.sv rtl/kao_relay_table.sv rtl/kao_relay_corr.sv \
                 rtl/kao_relay_weight.sv rtl/kao_relay_pass.sv rtl/kao_relay_check.sv \
                 rtl/kao_relay.sv dv/unit/kao_relay_tb.sv
relay_FLAGS := $(UNIT_OPT_NONE)

UNIT_TESTS += relay_blocks4
relay_blocks4_TOP := $(relay_TOP)
relay_blocks4_SOURCES := $(relay_SOURCES)
relay_blocks4_FLAGS := $(relay_FLAGS) -DKAO_BLOCKS=4

conv_TOP := kao_conv_tb
conv_SOURCES := rtl/kao_pkg.sv rtl/kao_conv.sv dv/unit/kao_conv_tb.sv
conv_FLAGS :=

# The engine units again with four blocks time-sliced on them
UNIT_TESTS += post_blocks4 msg_blocks4 msg_asap7_blocks4 conv_blocks4 cnu_blocks4
$(foreach unit,post msg msg_asap7 conv cnu,\
  $(eval $(unit)_blocks4_TOP := $($(unit)_TOP)) \
  $(eval $(unit)_blocks4_SOURCES := $($(unit)_SOURCES)) \
  $(eval $(unit)_blocks4_FLAGS := $($(unit)_FLAGS) -DKAO_BLOCKS=4) \
  $(eval $(unit)_blocks4_ARGS := $($(unit)_ARGS)))

ram_asap7_TOP := kao_ram_tb
ram_asap7_SOURCES := $(RAM_SOURCES) $(sort $(wildcard dv/unit/asap7/*.sv))
ram_asap7_FLAGS := -DKAO_ASAP7
ram_asap7_ARGS := +verilator+rand+reset+2

# Top-level tests, each with its own fixed seed
TOP_SEEDS := smoke_bb72_x:101 bb72_z:102 bb108:103 hgp:104 full_size:105 mixed_beats:106 \
             short_rounds:107 all_zero:108 stop_after_4k3:109 min1_eq_min2:110 saturated:111 \
             backpressure:112 nostall_overflow:113 seq_err:114 bad_images:115 dma_errors:116 \
             reset_mid_traffic:117 long_run:118 commands:119 flip_after_converge:120 \
             hgp_cascade:121 fifo_last_window:122 last_windows_deadline:123 stop_flush_deadline:124 \
             round_wrap:125 bb72_x_op:126 bb72_z_op:127 bb108_op:128 hgp_op:129 full_size_op:130 \
             full_size_rate:131 mixed_beats_z:132 watermark_leg:133 round0_before_run:134 \
             residual_first:135 residual_first_op:136 converged_patch:137 converged_patch_op:138 \
             last_window_late:139 last_window_late_op:140 wm_negative:141 wm_negative_op:142 \
             restart_cut_fallback:143 row_mask_forward:144 stop_after_last_flag:145 \
             cascade_stream:150 long_run_debug:160 debug_pair:171 debug_last_deadline:172 \
             debug_back_to_back:173 debug_held_toggle:174 debug_stall:175 cfg_settle_late:176 \
             cfg_settle_reload:177 debug_clear_deadline:178 \
             short_rounds_clear:179 mixed_beats_overlap:180 flip_in_flight:181 backpressure_1004:1004 \
             two_cuts:182 two_cuts_leg:183 readout_late:184 debug_share:185 \
             stop_latency_sweep:186 stop_last_round_read:187 \
             ecc_fifo:201 ecc_check_bit:202 ecc_prior:203 ecc_strength:204 ecc_obs:205 ecc_solution:206 \
             store_err_fifo:211 store_err_obs:212 store_err_obs_ring_off:213 store_err_last:214 \
             store_err_best:215 store_err_post:216 store_err_msg:217 \
             store_err_prior:218 store_err_strength:219 store_err_line_post:220 \
             store_err_line_msg:221 ecc_fifo_twice:207 store_err_fifo_data:222 \
             store_err_msg_abandoned:223 esc_queue_ecc:224 esc_queue_uncorr:225 esc_queue_fill:226 \
             empty_layer_msg:227 empty_layer_msg_cap6:228 empty_row_msg:229 \
             corr_bb72:301 corr_bb72_op:302 corr_bb72_z:303 corr_deadline:304 corr_bb72_quiet:305 \
             corr_hgp:306 corr_hgp_z:307 corr_watermark:308 \
             corr_late_readout:320 corr_copy_cut:321 corr_wait_deadline:322 \
             corr_wait_watermark:323 corr_phase2_watermark:324 corr_phase2_deadline:325 \
             corr_deadline_share:326 corr_stop_copy_wait:327 corr_stop_partner_wait:328 \
             corr_reset_copy:329 corr_load_mode:330 corr_full_rate:331 \
             corr_lower:340 corr_kept:341 corr_rescue:342 corr_cap:343 corr_skip_zero_partner:344 \
             corr_skip_no_paired:345 corr_skip_readout:346 corr_skip_unequal:347 corr_skip_round0:348 \
             corr_err_phase1:349 corr_err_copy:350 corr_ecc_cond:351 corr_err_cond:352 \
             corr_ecc_prior:353 corr_err_prior:354 corr_long_bb72:355 corr_long_bb72_debug:356 \
             corr_long_hgp:357 corr_long_hgp_debug:358 corr_zero_token_cut:359 \
             corr_cut_no_phase2:360 corr_wmark_no_phase2:361 \
             blocks_streams:401 blocks_streams_debug:402 blocks_streams_corr:403 \
             blocks_same_stream:404 blocks_staggered:405 blocks_seq_err:406 blocks_overflow:407 \
             blocks_consumer_stall:408 blocks_watermark:409 blocks_latency:410 blocks_rate:411 \
             blocks_escalation:412 blocks_load_refused:413 blocks_reset:414 smoke_bb72_x_block3:415 \
             blocks_store_err:416 blocks_wmark_zero:417 blocks_wmark_stagger:418
TOP_TESTS := $(foreach entry,$(TOP_SEEDS),$(word 1,$(subst :, ,$(entry))))
seed_of = $(word 2,$(subst :, ,$(filter $(1):%,$(TOP_SEEDS))))

# Entries that run another test on generated cases of their own (entry:test:case folder)
TOP_ALIASES := backpressure_1004:backpressure:bb72_120_1004
alias_field = $(word $(2),$(subst :, ,$(filter $(1):%,$(TOP_ALIASES))))
test_of = $(or $(call alias_field,$(1),2),$(1))
cases_of = $(GEN_DIR)$(if $(call alias_field,$(1),3),/$(call alias_field,$(1),3))

TB_DIR := $(TEST_DIR)/tb
TB_BIN := $(TB_DIR)/obj/Vkao_tb_top
TB_SOURCES := $(shell grep -E '^rtl/.*\.sv$$' rtl/kao_sim.f) dv/model/kao_model_pkg.sv \
              dv/tb/kao_tb_if.sv dv/tb/kao_tb_pkg.sv dv/tb/kao_tb_source.sv dv/tb/kao_tb_sink.sv \
              dv/tb/kao_tb_mem.sv dv/tb/kao_tb_top.sv
TB_INCLUDES := $(wildcard dv/tests/*.sv) dv/tb/kao_tb_blocks.svh rtl/kao_assert.svh
TB_BUILD_MK := dv/tb/kao_tb_build.mk

# Compile each generated C++ file on its own. Verilator otherwise groups the files by the
# number of build jobs, and on few jobs the test program shares a group with the model and
# the RTL, which then cannot be compiled at -O0 apart from them.
TB_FLAGS := --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style --x-assign unique \
            --x-initial unique -Irtl -Idv/tb -Idv/tests --build-jobs $(JOBS) --output-groups 0 \
            --top-module kao_tb_top -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 -f $(CURDIR)/$(TB_BUILD_MK)"

# Number of code blocks of the testbench build (1 to 4). The binary is rebuilt when it changes.
TB_BLOCKS ?= 4
TB_FLAGS += -DKAO_BLOCKS=$(TB_BLOCKS)
TB_BLOCKS_STAMP := $(TB_DIR)/blocks.txt

# Compile the store tests of correlated mode only against RTL that has the mode's stores
TB_FLAGS += $(if $(filter rtl/kao_relay_corr.sv,$(TB_SOURCES)),+define+KAO_TB_CORR_RTL)
MAX_CYCLES ?= 4000000

# Cases made at test time from the stimulus generator
GEN_DIR := $(TEST_DIR)/cases
GEN_CASES := $(GEN_DIR)/long_run/rounds.txt $(GEN_DIR)/bb72_120/rounds.txt \
             $(GEN_DIR)/cascade_stream/rounds.txt $(GEN_DIR)/long_run_debug/rounds.txt \
             $(GEN_DIR)/bb72_120_1004/bb72_120/rounds.txt $(GEN_DIR)/corr_long_bb72/rounds.txt \
             $(GEN_DIR)/corr_long_bb72_debug/rounds.txt $(GEN_DIR)/corr_long_hgp/rounds.txt \
             $(GEN_DIR)/corr_long_hgp_debug/rounds.txt
long_run_GEN := --code bb72 --memory-basis 1 --p 0.001 --rounds 300 --seed 31
long_run_debug_GEN := $(long_run_GEN)
bb72_120_GEN := --code bb72 --memory-basis 0 --p 0.003 --rounds 120 --seed 32
cascade_stream_GEN := --code bb72 --memory-basis 0 --p 0.003 --rounds 2500 --seed 150
bb72_120_1004_GEN := --code bb72 --memory-basis 0 --p 0.003 --rounds 120 --seed 1004
corr_long_bb72_GEN := --code bb72 --memory-basis 1 --p 0.006 --rounds 240 --seed 355 --correlated 10
corr_long_bb72_debug_GEN := $(corr_long_bb72_GEN)
corr_long_hgp_GEN := --code hgp --memory-basis 0 --p 0.006 --rounds 240 --seed 357 --correlated 10
corr_long_hgp_debug_GEN := $(corr_long_hgp_GEN)

# Cases with one stream per block, under block<b>/ of the case folder
BLOCK_CASES := blocks_streams blocks_streams_corr blocks_hard blocks_bb72
blocks_streams_GEN := --code bb72 --memory-basis 0 --p 0.003 --rounds 120 --seed 401 --blocks 4
blocks_streams_corr_GEN := --code bb72 --memory-basis 1 --p 0.006 --rounds 120 --seed 403 --blocks 4 \
                           --correlated 10
blocks_hard_GEN := --code bb72 --memory-basis 0 --p 0.008 --rounds 120 --seed 409 --blocks 4
blocks_bb72_GEN := --code bb72 --memory-basis 0 --p 0.003 --rounds 60 --seed 400 --blocks 4

BLOCK_CASE_FILES := $(foreach case,$(BLOCK_CASES),$(GEN_DIR)/$(case)/seeds.txt)

$(BLOCK_CASE_FILES): $(GEN_DIR)/%/seeds.txt: \
    dv/py/kao_stim.py dv/py/kao_dem.py dv/py/kao_image.py
	@mkdir -p $(GEN_DIR)/$*
	@echo "case $*: generating one stream per block"
	@$(PYTHON) dv/py/kao_stim.py $($*_GEN) --out $(GEN_DIR)/$* > $(GEN_DIR)/$*/gen.log 2>&1 \
	  || { echo "case $*: generator failed"; cat $(GEN_DIR)/$*/gen.log; rm -f $@; exit 1; }

# Cross-check of the reference model with the NumPy decoder on every committed case
MODEL_DIR := $(TEST_DIR)/model_check
MODEL_BIN := $(MODEL_DIR)/obj/Vkao_model_run
MODEL_SOURCES := $(shell grep -E '\.sv$$' dv/model/kao_model.f) dv/model/kao_model_run.sv
MODEL_FLAGS := --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style -Irtl --build-jobs $(JOBS) \
               --top-module kao_model_run -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
MODEL_CASES := $(patsubst %/image.hex,%,$(wildcard dv/tests/cases/*/image.hex))

# Start model_check ahead of the unit tests, so that its long build overlaps theirs
TESTS := model_check $(UNIT_TESTS) $(TOP_TESTS)
RESULTS := $(foreach test,$(TESTS),$(TEST_DIR)/$(test)/result)

.PHONY: test top unit FORCE

# Run every test, then print the summary line
test:
	@mkdir -p $(TEST_DIR)
	@rm -f $(RESULTS)
	@echo "tests: $(words $(TESTS)) tests on $(JOBS) jobs"
	@$(MAKE) -f dv/tests.mk -k -j $(JOBS) TEST_DIR=$(TEST_DIR) $(RESULTS) || true
	@passed=0; failed=0; known=0; \
	for test in $(TESTS); do \
	  reason=$$(grep -E "^$$test( |$$)" $(KNOWN_ISSUES) 2>/dev/null | head -1 | cut -s -d' ' -f2- || true); \
	  if [ "$$(cat $(TEST_DIR)/$$test/result 2>/dev/null)" = PASS ]; then \
	    passed=$$((passed + 1)); echo "PASS $$test"; \
	  elif grep -qE "^$$test( |$$)" $(KNOWN_ISSUES) 2>/dev/null; then \
	    known=$$((known + 1)); echo "KNOWN $$test: $$reason (log in $(TEST_DIR)/$$test/run.log)"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL $$test (log in $(TEST_DIR)/$$test/run.log)"; \
	  fi; \
	done; \
	echo "$$known known failures"; \
	echo "$$passed passed, $$((failed + known)) failed"; \
	[ $$failed -eq 0 ]

top:
	@$(MAKE) -f dv/tests.mk test TESTS="$(TOP_TESTS)"

# Start the longest builds first, so that the short ones fill the end. Unlisted tests
# follow in the order of UNIT_TESTS.
UNIT_SLOW_FIRST := csr relay csr_settle model_check model_selftest window cnu ingress commit

unit:
	@$(MAKE) -f dv/tests.mk test \
	  TESTS="$(filter model_check $(UNIT_TESTS),$(UNIT_SLOW_FIRST)) $(filter-out $(UNIT_SLOW_FIRST),model_check $(UNIT_TESTS))"

# Build and run one unit test; a missing PASS line counts as a failure
$(foreach test,$(UNIT_TESTS),$(TEST_DIR)/$(test)/result): $(TEST_DIR)/%/result: FORCE
	@mkdir -p $(TEST_DIR)/$*
	@echo "test $*: building $($*_TOP)"
	@if ! $(VERILATOR) $(VERILATOR_FLAGS) $($*_FLAGS) --top-module $($*_TOP) --Mdir $(TEST_DIR)/$*/obj \
	    $($*_SOURCES) > $(TEST_DIR)/$*/build.log 2>&1; then \
	  echo "test $*: build failed"; tail -30 $(TEST_DIR)/$*/build.log; echo FAIL > $@; exit 0; \
	fi
	@echo "test $*: running with seed $(SEED)"
	@if $(TEST_DIR)/$*/obj/V$($*_TOP) +seed=$(SEED) $($*_ARGS) > $(TEST_DIR)/$*/run.log 2>&1 \
	    && grep -q "^PASS $($*_TOP)" $(TEST_DIR)/$*/run.log \
	    && ! grep -qE "^FAIL|%Error|%Fatal" $(TEST_DIR)/$*/run.log; then \
	  echo PASS > $@; \
	else \
	  echo FAIL > $@; tail -20 $(TEST_DIR)/$*/run.log; \
	fi
	@grep -E "^(PASS|FAIL)" $(TEST_DIR)/$*/run.log | head -5 | sed "s/^/test $*: /" || true

$(MODEL_BIN): $(MODEL_SOURCES) dv/model/kao_model.f dv/tests.mk
	@mkdir -p $(MODEL_DIR)
	@echo "test model_check: building kao_model_run"
	@if ! $(VERILATOR) $(MODEL_FLAGS) --Mdir $(MODEL_DIR)/obj $(MODEL_SOURCES) > $(MODEL_DIR)/build.log 2>&1; then \
	  echo "test model_check: build failed"; tail -30 $(MODEL_DIR)/build.log; rm -f $@; exit 1; \
	fi

# Pass only when every case folder was compared and none differed. Note that the
# count is of folders with an image, so a case dropped by the script fails here.
$(MODEL_DIR)/result: $(MODEL_BIN) FORCE
	@rm -f $@
	@start=$$(date +%s); \
	if [ $(words $(MODEL_CASES)) -eq 0 ]; then \
	  echo "no cases in dv/tests/cases" > $(MODEL_DIR)/run.log; echo FAIL > $@; \
	elif ! $(PYTHON) -c 'import numpy' > $(MODEL_DIR)/run.log 2>&1; then \
	  echo "$(PYTHON) cannot import numpy" >> $(MODEL_DIR)/run.log; echo FAIL > $@; \
	else \
	  echo "test model_check: comparing both models on $(words $(MODEL_CASES)) cases, $(JOBS) at a time"; \
	  if $(PYTHON) dv/py/check_model.py $(MODEL_BIN) --work $(MODEL_DIR)/out --jobs $(JOBS) \
	        > $(MODEL_DIR)/run.log 2>&1 \
	      && [ "$$(tail -1 $(MODEL_DIR)/run.log)" = "$(words $(MODEL_CASES)) passed, 0 failed" ]; then \
	    echo PASS > $@; \
	  else \
	    echo FAIL > $@; grep -E -A 6 "^FAIL|Traceback|Error" $(MODEL_DIR)/run.log | head -40 || true; \
	  fi; \
	fi; \
	echo "test model_check: $$(cat $@) $$(tail -1 $(MODEL_DIR)/run.log) ($$(( $$(date +%s) - start )) s)"

# One testbench binary for every top-level test
$(TB_BLOCKS_STAMP): FORCE
	@mkdir -p $(@D)
	@[ "$$(cat $@ 2>/dev/null)" = "$(TB_BLOCKS)" ] || echo "$(TB_BLOCKS)" > $@

$(TB_BIN): $(TB_SOURCES) $(TB_INCLUDES) rtl/kao_sim.f dv/tests.mk $(TB_BUILD_MK) $(TB_BLOCKS_STAMP)
	@mkdir -p $(TB_DIR)
	@echo "tb: building kao_tb_top with $(TB_BLOCKS) blocks"
	@if ! $(VERILATOR) $(TB_FLAGS) --Mdir $(TB_DIR)/obj $(TB_SOURCES) > $(TB_DIR)/build.log 2>&1; then \
	  echo "tb: build failed, see $(TB_DIR)/build.log"; grep -m 20 -E "%Error" $(TB_DIR)/build.log || tail -20 $(TB_DIR)/build.log; \
	  rm -f $@; exit 1; \
	fi
	@echo "tb: built $@"

# A case under an entry's own folder takes the settings of that folder
$(GEN_CASES): $(GEN_DIR)/%/rounds.txt: dv/py/kao_stim.py dv/py/kao_dem.py dv/py/kao_image.py
	@mkdir -p $(GEN_DIR)/$*
	@echo "case $*: generating"
	@$(PYTHON) dv/py/kao_stim.py $($(firstword $(subst /, ,$*))_GEN) --out $(GEN_DIR)/$* > $(GEN_DIR)/$*/gen.log 2>&1 \
	  || { echo "case $*: generator failed"; cat $(GEN_DIR)/$*/gen.log; rm -f $@; exit 1; }

# Run the testbench on one test and write its verdict. The arguments are the result file,
# the test, the seed, the folder of generated cases and the label of the progress lines. A
# sixth argument keeps the cycle of the last testbench line and the wall time in the result,
# as the soak table shows them. A build failure or a missing PASS line counts as a failure.
define tb_run
$(1): $(TB_BIN) FORCE
	@mkdir -p $$(@D)
	@echo "$(5): running $(2) with seed $(3)"
	@start=$$$$(date +%s); \
	if $(TB_BIN) +test=$(2) +seed=$(3) +max_cycles=$(MAX_CYCLES) +extra_cases=$(4) \
	    +verilator+seed+$(3) +verilator+rand+reset+2 > $$(@D)/run.log 2>&1 \
	    && grep -q "^PASS $(2)" $$(@D)/run.log \
	    && ! grep -qE "^FAIL|%Error|%Fatal" $$(@D)/run.log; then \
	  verdict=PASS; \
	else \
	  verdict=FAIL; \
	fi; \
	seconds=$$$$(( $$$$(date +%s) - start )); \
	cycles=$$$$(sed -nE 's/^\[([0-9]+)\] [^%].*/\1/p; s/^ERROR @([0-9]+):.*/\1/p' $$(@D)/run.log | tail -1); \
	summary="$$$$verdict $$$${cycles:-unknown} cycles $$$$seconds s"; \
	$(if $(6),echo "$$$$summary",echo $$$$verdict) > $$@; \
	line=$$$$(grep -m 1 -E "^(PASS|FAIL)" $$(@D)/run.log || grep -m 1 -E "%Error|%Fatal" $$(@D)/run.log \
	  || echo "no result line"); \
	echo "$(5): $$$$line ($(if $(6),$$$$summary,$$$$seconds s))"
endef

# Run one top-level test (a test whose binary or case cannot be made has no result file and
# counts as failed)
top_run = $(call tb_run,$(TEST_DIR)/$(1)/result,$(call test_of,$(1)),$(call seed_of,$(1)),$(call cases_of,$(1)),test $(1))
$(foreach test,$(TOP_TESTS),$(eval $(call top_run,$(test))))

$(TEST_DIR)/long_run/result: $(GEN_DIR)/long_run/rounds.txt
$(TEST_DIR)/long_run_debug/result: $(GEN_DIR)/long_run_debug/rounds.txt
$(TEST_DIR)/cascade_stream/result: $(GEN_DIR)/cascade_stream/rounds.txt
$(TEST_DIR)/nostall_overflow/result: $(GEN_DIR)/bb72_120/rounds.txt
$(TEST_DIR)/backpressure/result: $(GEN_DIR)/bb72_120/rounds.txt
$(TEST_DIR)/esc_queue_fill/result: $(GEN_DIR)/bb72_120/rounds.txt
$(TEST_DIR)/backpressure_1004/result: $(GEN_DIR)/bb72_120_1004/bb72_120/rounds.txt
$(foreach test,corr_long_bb72 corr_long_bb72_debug corr_long_hgp corr_long_hgp_debug,\
  $(eval $(TEST_DIR)/$(test)/result: $(GEN_DIR)/$(test)/rounds.txt))
$(foreach test,blocks_streams blocks_streams_debug blocks_same_stream blocks_staggered blocks_seq_err \
  blocks_overflow blocks_consumer_stall blocks_load_refused blocks_reset blocks_store_err,\
  $(eval $(TEST_DIR)/$(test)/result: $(GEN_DIR)/blocks_streams/seeds.txt))
$(TEST_DIR)/blocks_streams_corr/result: $(GEN_DIR)/blocks_streams_corr/seeds.txt
$(TEST_DIR)/blocks_watermark/result: $(GEN_DIR)/blocks_hard/seeds.txt

# Extra seeds, outside CI
SOAK_TESTS ?= $(filter-out $(foreach alias,$(TOP_ALIASES),$(word 1,$(subst :, ,$(alias)))),$(TOP_TESTS))
SOAK_SEEDS ?= 1001
SOAK_DIR ?= $(TEST_DIR)/soak
SOAK_RESULTS := $(foreach seed,$(SOAK_SEEDS),$(foreach test,$(SOAK_TESTS),$(SOAK_DIR)/$(test).$(seed)/result))
long_run_CASE := long_run
long_run_debug_CASE := long_run_debug
cascade_stream_CASE := cascade_stream
nostall_overflow_CASE := bb72_120
backpressure_CASE := bb72_120

.PHONY: soak

# Run every (test, seed) pair, then print one line per pair and the summary line
soak:
	@mkdir -p $(SOAK_DIR)
	@rm -f $(SOAK_RESULTS)
	@echo "soak: $(words $(SOAK_TESTS)) tests, seeds $(SOAK_SEEDS), on $(JOBS) jobs"
	@$(MAKE) -f dv/tests.mk -k -j $(JOBS) TEST_DIR=$(TEST_DIR) SOAK_DIR=$(SOAK_DIR) \
	  SOAK_TESTS="$(SOAK_TESTS)" SOAK_SEEDS="$(SOAK_SEEDS)" $(SOAK_RESULTS) || true
	@for seed in $(SOAK_SEEDS); do \
	  for test in $(SOAK_TESTS); do \
	    echo "$$test $$seed $$(cat $(SOAK_DIR)/$$test.$$seed/result 2>/dev/null || echo FAIL, no result)"; \
	  done; \
	done | tee $(SOAK_DIR)/table.txt; \
	passed=$$(grep -c " PASS" $(SOAK_DIR)/table.txt || true); \
	failed=$$(grep -vc " PASS" $(SOAK_DIR)/table.txt || true); \
	echo "soak: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Make a generated case with the run seed. The repeated --seed overrides the fixed one,
# because argparse keeps the last value.
define soak_case
$(SOAK_DIR)/cases.$(2)/$(1)/rounds.txt: dv/py/kao_stim.py dv/py/kao_dem.py dv/py/kao_image.py
	@mkdir -p $$(@D)
	@echo "soak case $(1): generating with seed $(2)"
	@$$(PYTHON) dv/py/kao_stim.py $$($(1)_GEN) --seed $(2) --out $$(@D) > $$(@D)/gen.log 2>&1 \
	  || { echo "soak case $(1): generator failed"; cat $$(@D)/gen.log; rm -f $$@; exit 1; }
endef

$(foreach seed,$(SOAK_SEEDS),$(foreach case,long_run long_run_debug bb72_120 cascade_stream,\
  $(eval $(call soak_case,$(case),$(seed)))))

# Run one pair. The result holds PASS or FAIL, the cycle of the last testbench line and the
# wall time.
soak_run = $(call tb_run,$(SOAK_DIR)/$(1).$(2)/result,$(1),$(2),$(SOAK_DIR)/cases.$(2),soak $(1) seed $(2),full)
soak_case_of = $(if $($(1)_CASE),$(SOAK_DIR)/$(1).$(2)/result: $(SOAK_DIR)/cases.$(2)/$($(1)_CASE)/rounds.txt)
$(foreach seed,$(SOAK_SEEDS),$(foreach test,$(SOAK_TESTS),\
  $(eval $(call soak_run,$(test),$(seed)))$(eval $(call soak_case_of,$(test),$(seed)))))

FORCE:
