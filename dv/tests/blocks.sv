// Multi-block tests

localparam int unsigned LatencyLimit = 4264;
localparam int unsigned FinishAllowance = 231;
localparam int unsigned FinishShare = 156;
localparam int unsigned BlockIteration = 48;
localparam int unsigned FullIterationBeats = 48;
localparam int unsigned CycleSlack = 512;
localparam int unsigned WindowIterationBudget = 53;

`include "blocks_streams.sv"
`include "blocks_errors.sv"
`include "blocks_timing.sv"

// Last block of the build, block 3 with four blocks
function automatic int unsigned last_block();
  return Blocks - 1;
endfunction

// Set the iteration cap of every leg of a case's image
function automatic void set_leg_caps(kao_tb_case tcase, int unsigned leg_cap);
  for (int unsigned leg = 0; leg < MaxLegs; leg++) tcase.image[2][6*leg+:6] = 6'(leg_cap);
  image_seal(tcase.image);
endfunction

// Load one case into every block, each block with a copy of its own, and with every leg cap
// set to leg_cap unless it is 0
task automatic blocks_load_case(string name, bit extra = 0, int unsigned leg_cap = 0);
  for (int unsigned block = 0; block < Blocks; block++) begin
    block_case[block] = open_case(name, extra);
    if (block_case[block] == null) return;
    if (leg_cap != 0) set_leg_caps(block_case[block], leg_cap);
  end
  reset_dut();
  code.parse(block_case[0].image);
  load_checked(block_case[0].image, random_image_base());
  fw_setup_globals();
  if (!ring_consumer_on && cfg_ring_consume && cfg_ring_size != 0) begin
    ring_consumer_on = 1;
    fork
      ring_consumer();
    join_none
  end
endtask

// Replace every syndrome beat of a case with random detectors, so that no window converges
function automatic void scramble_syndromes(kao_tb_case tcase, kao_tb_rng source);
  foreach (tcase.lines[index]) begin
    for (int unsigned word = 0; word < SynDataW / 32; word++) begin
      tcase.lines[index].data[32*word+:32] = source.next();
    end
  end
endfunction

// Stop every block of the mask, wait for each drain and run every check
task automatic blocks_finish(logic [Blocks-1:0] started = '1);
  for (int unsigned block = 0; block < Blocks; block++) begin
    if (started[block]) block_wait_stream(block);
  end
  wait_cycles(u_source.pace);
  for (int unsigned block = 0; block < Blocks; block++) begin
    if (started[block]) block_stop(block);
  end
  for (int unsigned block = 0; block < Blocks; block++) begin
    if (started[block]) block_wait_drained(block);
  end
  ring_consumer_on = 0;
  wait_cycles(500);
  for (int unsigned block = 0; block < Blocks; block++) begin
    if (started[block]) block_check(block);
  end
  blocks_check_global();
endtask

// Check that no window of a block took longer than the limit from its last round to its frames
function automatic void check_block_latency(int unsigned block, longint limit, output longint worst);
  kao_tb_sb board = block_sb[block];
  worst = 0;
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    foreach (board.windows[basis][k]) begin
      longint latency = board.window_latency(basis, k);
      if (latency > worst) worst = latency;
      if (latency > limit) begin
        tb_error($sformatf("block %0d basis %0d window %0d: %0d cycles from its last round, limit %0d",
                           block, basis, k, latency, limit));
      end
    end
  end
endfunction

// Check a block's cycle counter against its own run, from its RUN write to the DRAINED poll
// The poll finds DRAINED late by a poll period and by APB reads queued behind the other
// blocks' pollers, hence the slack.
function automatic void check_block_cycles(int unsigned block);
  longint run_length = longint'(block_idle_cycle[block]) - longint'(block_run_cycle[block]);
  longint counted = longint'(block_counters[block][CntTotal]);
  tb_note($sformatf("block %0d: CNT_CYCLES %0d over a run of %0d cycles", block, counted, run_length));
  if (counted + CycleSlack < run_length || counted > run_length + 2) begin
    tb_error($sformatf("block %0d: CNT_CYCLES %0d, its own run took %0d cycles", block, counted,
                       run_length));
  end
endfunction

// Check that a block's status shows none of the halting errors
task automatic expect_block_clean(int unsigned block, string label);
  logic [ApbDataW-1:0] status;
  apb_read(block_reg(block, RegStatus), status);
  if (status[6:3] != 4'b0000) begin
    tb_error($sformatf("%s: block %0d STATUS 0x%08h shows back-pressure, an overflow, a sequence error or a halt",
                       label, block, status));
  end
endtask

task automatic run_blocks_test(input string name, output bit known);
  known = 1;
  case (name)
    "blocks_streams": test_blocks_streams(0, "blocks_streams");
    "blocks_streams_debug": test_blocks_streams(1, "blocks_streams");
    "blocks_streams_corr": test_blocks_streams(0, "blocks_streams_corr");
    "blocks_same_stream": test_blocks_same_stream();
    "blocks_staggered": test_blocks_staggered();
    "smoke_bb72_x_block3": test_smoke_last_block();
    "blocks_seq_err": test_blocks_seq_err();
    "blocks_overflow": test_blocks_overflow();
    "blocks_load_refused": test_blocks_load_refused();
    "blocks_reset": test_blocks_reset();
    "blocks_store_err": test_blocks_store_err();
    "blocks_consumer_stall": test_blocks_consumer_stall();
    "blocks_watermark": test_blocks_watermark();
    "blocks_latency": test_blocks_latency();
    "blocks_rate": test_blocks_rate();
    "blocks_escalation": test_blocks_escalation();
    "blocks_wmark_zero": test_blocks_wmark_zero();
    "blocks_wmark_stagger": test_blocks_wmark_stagger();
    default: known = 0;
  endcase
endtask
