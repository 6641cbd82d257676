// Engine sharing, consumers, watermark and escalation with several blocks

task automatic test_blocks_consumer_stall();
  int unsigned stalled = Blocks > 1 ? 1 : 0;
  longint worst;
  blocks_load("blocks_streams");
  for (int unsigned block = 0; block < Blocks; block++) block_start(block, null, block == 0);

  // Hold block 1's consumer for 20 rounds in mid-stream
  wait_block_rounds(stalled, 10);
  block_stall_consumer(stalled, 20);
  blocks_finish();

  // Check the other blocks never waited on it
  for (int unsigned block = 0; block < Blocks; block++) begin
    if (block == stalled) continue;
    check_block_latency(block, LatencyLimit, worst);
    tb_note($sformatf("block %0d: longest window %0d cycles, %0d stream stall cycles", block, worst,
                      block_source[block].stall_cycles));
    if (block_source[block].stall_cycles != 0 || block_counters[block][CntBackpressure] != 0) begin
      tb_error($sformatf("block %0d back-pressured for %0d cycles while block %0d's consumer stalled",
                         block, block_counters[block][CntBackpressure], stalled));
    end
  end
endtask

task automatic test_blocks_watermark();
  int unsigned target = Blocks > 2 ? 2 : Blocks - 1;
  int unsigned burst_rounds = 40;
  int unsigned high = 0;
  int unsigned after = 0;
  logic [ApbDataW-1:0] level;
  cfg_watermark = 24;
  blocks_load("blocks_hard");

  // Send the target's first rounds in a burst, then pause it until its round time comes
  block_source[target].pace = 60;
  block_source[target].jitter = 0;
  for (int unsigned block = 0; block < Blocks; block++) block_start(block);
  while (block_rounds(target) < burst_rounds && block_play[target]) begin
    wait_cycles(64);
    apb_read(block_reg(target, RegFifoLevel), level);
    if (level[6:0] > cfg_watermark || level[22:16] > cfg_watermark) high++;
  end
  block_source[target].pace = RoundCycles;
  tb_note($sformatf("block %0d burst done: %0d samples above the watermark", target, high));
  if (high == 0) tb_error($sformatf("block %0d never rose above the watermark %0d", target,
                                    cfg_watermark));

  // Check its fill falls back while the stream pauses
  repeat (200) begin
    wait_cycles(64);
    apb_read(block_reg(target, RegFifoLevel), level);
    if (level[6:0] <= cfg_watermark && level[22:16] <= cfg_watermark) begin
      after = 1;
      break;
    end
  end
  if (!after) tb_error($sformatf("block %0d FIFO_LEVEL 0x%08h stays above the watermark", target,
                                 level));
  blocks_finish();

  // Check the other blocks kept their restarts
  for (int unsigned block = 0; block < Blocks; block++) begin
    tb_note($sformatf("block %0d: %0d legs, %0d watermark cuts, %0d deadline cuts", block,
                      block_counters[block][CntLegs], block_counters[block][CntWatermarkCuts],
                      block_counters[block][CntDeadlineCuts]));
    if (block != target && block_counters[block][CntWatermarkCuts] != 0) begin
      tb_error($sformatf("block %0d: %0d watermark cuts caused by block %0d's fill", block,
                         block_counters[block][CntWatermarkCuts], target));
    end
  end
  if (block_counters[target][CntWatermarkCuts] == 0) begin
    tb_note($sformatf("block %0d was above the watermark with no leg to cut", target));
  end
endtask

// Every block on the full-size image with random syndromes, so that no window converges
task automatic start_unconverged_blocks(int unsigned max_rounds);
  kao_tb_rng scramble = new(seed, 17);
  cfg_max_rounds = max_rounds;
  blocks_load_case("full_size");
  for (int unsigned block = 0; block < Blocks; block++) begin
    scramble_syndromes(block_case[block], scramble);
  end
  for (int unsigned block = 0; block < Blocks; block++) block_start(block);
endtask

task automatic test_blocks_latency();
  longint worst;
  start_unconverged_blocks(48);
  blocks_finish();
  for (int unsigned block = 0; block < Blocks; block++) begin
    check_block_latency(block, LatencyLimit, worst);
    tb_note($sformatf("block %0d: %0d converged of %0d windows, longest %0d cycles", block,
                      block_counters[block][CntConverged], block_counters[block][CntWindows],
                      worst));
    if (block_counters[block][CntWindows] == 0) tb_error($sformatf("block %0d: no window", block));
  end
endtask

// Check that each context starts an iteration every 48 cycles per busy context
task automatic check_shared_rate(output int unsigned checked, output int unsigned full_share);
  longint unsigned starts[Contexts][$];
  bit full[Contexts][$];
  int unsigned beats[Contexts][$];
  int unsigned off_rate = 0;
  checked = 0;
  full_share = 0;

  // Collect the iteration starts and the beats of each iteration
  foreach (issued[index]) begin
    tb_issue_t beat_now = issued[index];
    int unsigned ctx = beat_now.ctx;
    if (beat_now.kind == BeatLayer && beat_now.first && beat_now.iter_first) begin
      starts[ctx].push_back(beat_now.cycle);
      beats[ctx].push_back(0);
    end
    if (beats[ctx].size() != 0) beats[ctx][$]++;
  end

  // Take intervals in which every issued beat was a layer beat of a whole iteration
  for (int unsigned ctx = 0; ctx < Contexts; ctx++) begin
    int unsigned cursor = 0;
    for (int unsigned index = 1; index + 1 < starts[ctx].size(); index++) begin
      longint unsigned now = starts[ctx][index];
      longint unsigned next = starts[ctx][index+1];
      bit busy[Contexts];
      int unsigned busy_count = 0;
      bit clean = 1;
      busy = '{default: 0};
      while (cursor < issued.size() && issued[cursor].cycle < now) cursor++;
      if (beats[ctx][index] != FullIterationBeats) continue;
      for (int unsigned position = cursor; position < issued.size(); position++) begin
        if (issued[position].cycle >= next) break;
        if (issued[position].kind != BeatLayer) clean = 0;
        busy[issued[position].ctx] = 1;
      end
      if (!clean) continue;
      foreach (busy[other]) busy_count += busy[other];
      checked++;
      if (busy_count == Contexts) full_share++;
      if (next - now != BlockIteration * busy_count) begin
        off_rate++;
        if (off_rate <= 5) begin
          tb_error($sformatf("context %0d: iterations at %0d and %0d, %0d cycles apart with %0d contexts busy, expected %0d",
                             ctx, now, next, next - now, busy_count, BlockIteration * busy_count));
        end
      end
    end
  end
  tb_note($sformatf("%0d iteration intervals checked, %0d with every context busy, %0d off the rate",
                    checked, full_share, off_rate));
endtask

task automatic test_blocks_rate();
  int unsigned checked;
  int unsigned full_share;
  longint unsigned iterations = 0;
  real per_iteration;
  issue_log_start();
  blocks_load_case("full_size");
  for (int unsigned block = 0; block < Blocks; block++) block_start(block);
  blocks_finish();
  issue_log_on = 0;
  tb_note($sformatf("%0d beats issued", issued.size()));

  // Check the iteration rate under sharing
  check_shared_rate(checked, full_share);
  if (checked < 10) tb_error($sformatf("only %0d iteration intervals found", checked));
  if (Blocks > 1 && full_share == 0) tb_error("no interval had every context busy");

  // Check the engine-active cycles per window iteration
  for (int unsigned block = 0; block < Blocks; block++) begin
    iterations += block_counters[block][CntIterations];
  end
  if (iterations == 0) begin
    tb_error("no iteration counted");
    return;
  end
  per_iteration = real'(global_counters[CntEngineActive]) / real'(iterations);
  tb_note($sformatf("%0d iterations, %0d engine cycles, %0.1f engine cycles per window iteration (budget %0d)",
                    iterations, global_counters[CntEngineActive], per_iteration,
                    WindowIterationBudget));
  if (per_iteration > WindowIterationBudget) begin
    tb_error($sformatf("%0.1f engine cycles per window iteration exceed %0d", per_iteration,
                       WindowIterationBudget));
  end
endtask

task automatic test_blocks_escalation();
  int unsigned escalated = 0;
  cfg_ring_size = 256;
  cfg_deadline = 1200;
  u_mem.latency_min = 200;
  u_mem.latency_max = 900;
  u_mem.ready_percent = 30;
  u_mem.valid_percent = 40;
  start_unconverged_blocks(24);
  blocks_finish();

  // Check every record reached the ring
  for (int unsigned block = 0; block < Blocks; block++) begin
    escalated += block_sb[block].count_escalated;
    tb_note($sformatf("block %0d: %0d windows escalated, %0d records written, %0d dropped", block,
                      block_sb[block].count_escalated, block_counters[block][CntEscalations],
                      block_counters[block][CntEscDrops]));
    if (block_counters[block][CntEscDrops] != 0) begin
      tb_error($sformatf("block %0d: %0d records dropped with room in the ring", block,
                         block_counters[block][CntEscDrops]));
    end
  end
  if (escalated < 2 * Contexts) tb_error($sformatf("only %0d windows escalated", escalated));
endtask
