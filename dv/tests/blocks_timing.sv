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

// Lowest fill of one basis of a block that the rounds taken and the windows out allow. Round
// r is freed only by a load into the buffer of window r / 4, which exists once window r / 4 - 2
// has been released, and a window is released no earlier than one window ahead of its frames.
function automatic int fill_floor(int unsigned block, int unsigned basis);
  kao_tb_sb board = block_sb[block];
  return int'(board.arrival[basis].size()) - int'(CommitRounds) * (int'(board.windows[basis].size()) + 3);
endfunction

// Issue cycles of every bank
task automatic read_engine_block(output longint unsigned issued[Blocks]);
  logic [ApbDataW-1:0] value;
  for (int unsigned block = 0; block < Blocks; block++) begin
    apb_read(counter_reg(CntEngineActive, block), value);
    issued[block] = value;
  end
endtask

// Check the windows of a block that was never above the watermark against the natural run
function automatic void check_uncut_restarts(int unsigned block, int unsigned target,
                                             longint unsigned high_from, longint unsigned high_to,
                                             output int unsigned overlapping);
  kao_tb_sb board = block_sb[block];
  kao_model predictor = block_model[block];
  overlapping = 0;
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    foreach (board.windows[basis][k]) begin
      logic [31:0] status = board.windows[basis][k].beats[0];
      int legs = predictor.natural_legs(basis[0], k);
      int iterations = predictor.natural_iterations(basis[0], k);
      if (status[27]) begin
        tb_error($sformatf("block %0d basis %0d window %0d: watermark cut while only block %0d was above it",
                           block, basis, k, target));
      end
      if (status[29] || status[28]) continue;
      if (status_legs(status) != legs || status_iterations(status) != iterations) begin
        tb_error($sformatf("block %0d basis %0d window %0d: %0d legs and %0d iterations, the natural run has %0d and %0d",
                           block, basis, k, status_legs(status), status_iterations(status), legs,
                           iterations));
      end
      if (legs > 1 && board.windows[basis][k].end_cycle >= high_from &&
          board.deadline_reference(basis, k) >= 0 &&
          board.deadline_reference(basis, k) <= longint'(high_to)) begin
        overlapping++;
      end
    end
  end
endfunction

// Iterations of restart legs that the other blocks started in an interval, from the issued
// beats. The leg of a context is a restart leg from an injection pass with restart set up to
// the next injection pass.
function automatic int unsigned other_restart_iterations(int unsigned target,
                                                         longint unsigned from,
                                                         longint unsigned to);
  bit in_restart[Contexts];
  int unsigned count = 0;
  in_restart = '{default: 0};
  foreach (issued[index]) begin
    tb_issue_t beat_now = issued[index];
    if (beat_now.cycle > to) break;
    if (beat_now.kind == BeatInject && beat_now.first) in_restart[beat_now.ctx] = beat_now.restart;
    if (beat_now.cycle < from || ctx_block(beat_now.ctx) == target) continue;
    if (beat_now.kind == BeatLayer && beat_now.first && beat_now.iter_first &&
        in_restart[beat_now.ctx]) begin
      count++;
    end
  end
  return count;
endfunction

// Share of the issue cycles of all blocks that went to one block, in percent
function automatic int unsigned issue_share(int unsigned target, longint unsigned from[Blocks],
                                            longint unsigned to[Blocks]);
  longint unsigned total = 0;
  for (int unsigned block = 0; block < Blocks; block++) total += to[block] - from[block];
  if (total == 0) return 0;
  return int'(100 * (to[target] - from[target]) / total);
endfunction

// Burst of the target's rounds, with its consumer held for some cycles after it
typedef struct {
  longint unsigned from;
  longint unsigned last_high;
  longint unsigned released;
  longint unsigned to;
  longint unsigned issued_from[Blocks];
  longint unsigned issued_to[Blocks];
  int unsigned samples;
  int unsigned other_max;
  bit fell;
} tb_burst_t;

// Send rounds of the target back to back up to a round count, then pause its stream until its
// round time comes. Check the fill went above the watermark, then follow FIFO_LEVEL until it is
// back at the watermark.
task automatic watermark_burst(int unsigned target, int unsigned until_round,
                               int unsigned hold_cycles, output tb_burst_t burst);
  int unsigned fall_limit = 20000;
  int floor_x;
  int floor_z;
  logic [ApbDataW-1:0] level;
  logic [ApbDataW-1:0] other_level;
  burst = '{default: 0};

  // Send the burst
  if (hold_cycles != 0) block_sink[target].hold = 1;
  block_source[target].pace = 4;
  wait_block_rounds(target, until_round);
  block_source[target].pace = RoundCycles;
  floor_x = fill_floor(target, 0);
  floor_z = fill_floor(target, 1);
  tb_note($sformatf("block %0d: %0d rounds taken by cycle %0d, %0d X and %0d Z windows out, fill at least %0d X and %0d Z",
                    target, block_rounds(target), cycle, block_sb[target].windows[0].size(),
                    block_sb[target].windows[1].size(), floor_x, floor_z));
  if (floor_x <= int'(cfg_watermark) && floor_z <= int'(cfg_watermark)) begin
    tb_error($sformatf("block %0d: the burst leaves a fill of at most %0d, not above the watermark %0d",
                       target, floor_x > floor_z ? floor_x : floor_z, cfg_watermark));
  end

  // Sample FIFO_LEVEL of every block until the target's fill is back at the watermark
  burst.from = cycle;
  if (hold_cycles == 0) read_engine_block(burst.issued_from);
  while (cycle < burst.from + fall_limit) begin
    longint unsigned sampled = cycle;
    apb_read(block_reg(target, RegFifoLevel), level);
    if (level[6:0] > cfg_watermark || level[22:16] > cfg_watermark) begin
      burst.samples++;
      burst.last_high = sampled;
    end else if (burst.samples != 0 && !block_sink[target].hold) begin
      burst.fell = 1;
      break;
    end
    if (block_sink[target].hold && cycle >= burst.from + hold_cycles) begin
      tb_note($sformatf("block %0d consumer released at cycle %0d, %0d samples above the watermark so far",
                        target, cycle, burst.samples));
      block_sink[target].hold = 0;
      burst.released = cycle;
      read_engine_block(burst.issued_from);
    end
    for (int unsigned block = 0; block < Blocks; block++) begin
      if (block == target) continue;
      apb_read(block_reg(block, RegFifoLevel), other_level);
      if (other_level[6:0] > burst.other_max) burst.other_max = other_level[6:0];
      if (other_level[22:16] > burst.other_max) burst.other_max = other_level[22:16];
    end
    wait_cycles(16);
  end
  block_sink[target].hold = 0;
  if (burst.released == 0) burst.released = burst.from;
  burst.to = cycle;
  read_engine_block(burst.issued_to);
  tb_note($sformatf("block %0d: FIFO_LEVEL above the watermark %0d in %0d samples over %0d cycles, then 0x%08h, other blocks at most %0d rounds",
                    target, cfg_watermark, burst.samples, burst.to - burst.from, level,
                    burst.other_max));
  if (burst.samples == 0) begin
    tb_error($sformatf("block %0d: FIFO_LEVEL never read above the watermark %0d", target,
                       cfg_watermark));
  end else if (!burst.fell) begin
    tb_error($sformatf("block %0d: FIFO_LEVEL 0x%08h still above the watermark after %0d cycles",
                       target, level, fall_limit));
  end
  if (burst.other_max > cfg_watermark) begin
    tb_error($sformatf("another block reached a fill of %0d, above the watermark %0d, so block %0d was not alone above it",
                       burst.other_max, cfg_watermark, target));
  end
  if (block_rounds(target) > until_round + 1) begin
    tb_error($sformatf("block %0d took round %0d before its fill fell back", target,
                       block_rounds(target) - 1));
  end
endtask

// Windows of the other blocks that waited to decode over a whole interval
function automatic int unsigned others_waiting(int unsigned target, longint unsigned from,
                                               longint unsigned to);
  int unsigned count = 0;
  for (int unsigned block = 0; block < Blocks; block++) begin
    if (block == target) continue;
    for (int unsigned basis = 0; basis < Bases; basis++) begin
      foreach (block_sb[block].windows[basis][k]) begin
        longint reference = block_sb[block].deadline_reference(basis, k);
        if (reference >= 0 && reference <= longint'(from) &&
            block_sb[block].windows[basis][k].end_cycle >= to) begin
          count++;
        end
      end
    end
  end
  return count;
endfunction

// Largest excess of the target's engine share above the watermark over its share after it
localparam int unsigned ShareMargin = 20;

task automatic test_blocks_watermark();
  int unsigned target = Blocks > 2 ? 2 : Blocks - 1;
  int unsigned overlap_total = 0;
  int unsigned restarts;
  int unsigned waiting;
  int unsigned high_share;
  int unsigned low_share;
  longint unsigned issued_after[Blocks];
  tb_burst_t held;
  tb_burst_t free;
  cfg_watermark = 24;
  blocks_load("blocks_hard");
  issue_log_start();

  // Run every block at the round rate until the others have windows with restart legs
  block_source[target].jitter = 0;
  for (int unsigned block = 0; block < Blocks; block++) block_start(block);
  wait_block_rounds(target, 24);

  // Burst with the target's consumer held, so that the other blocks have the engine while the
  // target is above the watermark and its contexts cannot take a grant
  tb_note($sformatf("block %0d: first burst, consumer held", target));
  watermark_burst(target, 72, 3000, held);

  // Burst with the consumer free, while the other blocks have windows to decode
  wait_block_rounds(target, 80);
  tb_note($sformatf("block %0d: second burst, consumer free", target));
  watermark_burst(target, 121, 0, free);

  // Compare the target's engine share above the watermark with an equal time after it, in
  // which its backlog still fills every slot it can take
  wait_cycles(free.to - free.from);
  read_engine_block(issued_after);
  high_share = issue_share(target, free.issued_from, free.issued_to);
  low_share = issue_share(target, free.issued_to, issued_after);
  for (int unsigned block = 0; block < Blocks; block++) begin
    tb_note($sformatf("block %0d: issued in %0d cycles above the watermark, %0d cycles after",
                      block, free.issued_to[block] - free.issued_from[block],
                      issued_after[block] - free.issued_to[block]));
  end
  tb_note($sformatf("block %0d: %0d%% of the issue cycles above the watermark, %0d%% after", target,
                    high_share, low_share));
  if (Blocks > 1 && high_share > low_share + ShareMargin) begin
    tb_error($sformatf("block %0d took %0d%% of the engine above the watermark and %0d%% below it, so its contexts had priority",
                       target, high_share, low_share));
  end
  blocks_finish();
  issue_log_on = 0;

  // Check the other blocks had work to contend with in the second burst
  waiting = others_waiting(target, free.from, free.last_high);
  tb_note($sformatf("other blocks: %0d windows waited over the second burst", waiting));
  if (Blocks > 1 && waiting == 0) begin
    tb_error("no window of another block waited over the second burst, so a grant priority could not show");
  end

  // Check the other blocks iterated in restart legs while the target was above the watermark
  restarts = other_restart_iterations(target, held.from, held.last_high);
  tb_note($sformatf("other blocks: %0d restart-leg iterations while block %0d was above the watermark",
                    restarts, target));
  if (Blocks > 1 && restarts == 0) begin
    tb_error($sformatf("no other block iterated in a restart leg while block %0d was above the watermark",
                       target));
  end

  // Check the other blocks ran the restart legs of the natural run
  for (int unsigned block = 0; block < Blocks; block++) begin
    int unsigned overlapping;
    tb_note($sformatf("block %0d: %0d legs, %0d watermark cuts, %0d deadline cuts", block,
                      block_counters[block][CntLegs], block_counters[block][CntWatermarkCuts],
                      block_counters[block][CntDeadlineCuts]));
    if (block == target) continue;
    if (block_counters[block][CntWatermarkCuts] != 0) begin
      tb_error($sformatf("block %0d: %0d watermark cuts caused by block %0d's fill", block,
                         block_counters[block][CntWatermarkCuts], target));
    end
    check_uncut_restarts(block, target, held.from, held.last_high, overlapping);
    overlap_total += overlapping;
  end
  tb_note($sformatf("%0d windows of the other blocks with restart legs were decoding while block %0d was above the watermark",
                    overlap_total, target));
  if (Blocks > 1 && overlap_total == 0) begin
    tb_error($sformatf("no window of another block with restart legs decoded while block %0d was above the watermark",
                       target));
  end
endtask

// Load the full-size image into every block with random syndromes, so that no window converges
task automatic load_unconverged_blocks(int unsigned leg_cap = 0);
  kao_tb_rng scramble = new(seed, 17);
  blocks_load_case("full_size", 0, leg_cap);
  for (int unsigned block = 0; block < Blocks; block++) begin
    scramble_syndromes(block_case[block], scramble);
  end
endtask

task automatic start_unconverged_blocks(int unsigned max_rounds);
  cfg_max_rounds = max_rounds;
  load_unconverged_blocks();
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

// Keep the first syndrome rounds of a case and add its readout beat, numbered as the round after
// them, to the case given, which may be the same one
function automatic void trim_rounds(kao_tb_case tcase, int unsigned rounds, kao_tb_case readout);
  tb_line_t final_line = tcase.lines[$];
  if (!final_line.final_flag || tcase.lines.size() < 2 * rounds + 1) begin
    tb_error($sformatf("case %s: no %0d syndrome rounds and a readout beat to keep", tcase.dir,
                       rounds));
    return;
  end
  tcase.lines = tcase.lines[0:2*rounds-1];
  readout.add_readout(rounds, final_line.basis, final_line.data);
endfunction

// Blocks from their RUN to their STOP at a cycle, at least 1. A draining block counts as well,
// but its return to IDLE is seen only by polling, so it is left out, which never raises k.
function automatic int unsigned running_blocks(logic [Blocks-1:0] started, longint at);
  int unsigned count = 0;
  for (int unsigned block = 0; block < Blocks; block++) begin
    if (!started[block] || longint'(block_run_cycle[block]) > at) continue;
    if (block_sb[block].stop_cycle != 0 && longint'(block_sb[block].stop_cycle) <= at) continue;
    count++;
  end
  return count == 0 ? 1 : count;
endfunction

// Deadline of a window by the rule of the decoding chapter, from the times seen at the ports
typedef struct {
  longint reference;
  longint computed;
  longint deadline;
  int unsigned running;
} tb_deadline_t;

function automatic tb_deadline_t window_deadline(int unsigned block, int unsigned basis,
                                                 int unsigned index, logic [Blocks-1:0] started);
  kao_tb_sb board = block_sb[block];
  longint committed = longint'(board.windows[basis][index].end_cycle);
  int last = CommitRounds * index + WinRounds - 1;
  bit known;
  int later = 0;
  int record;
  int budget;
  tb_deadline_t timing;

  // Take the last round as known only if it was known before the commit
  known = board.last_round[basis] >= 0 && longint'(board.known_cycle[basis]) <= committed;
  if (board.last_round[basis] >= 0 && last > board.last_round[basis]) last = board.last_round[basis];
  timing.reference = longint'(board.arrival[basis][last]);
  timing.computed = timing.reference;
  if (known) begin
    if (last == board.last_round[basis] && longint'(board.known_cycle[basis]) > timing.reference) begin
      timing.reference = longint'(board.known_cycle[basis]);
    end

    // Recompute the deadline of a window that was decoding when the last round became known
    if (longint'(board.known_cycle[basis]) > timing.computed) begin
      timing.computed = longint'(board.known_cycle[basis]);
    end
    later = int'(board.expected_windows(basis)) - 1 - int'(index);
    if (later > 2) later = 2;
    if (later < 0) later = 0;
  end

  // Apply the budget of the blocks running at the computation
  timing.running = running_blocks(started, timing.computed);
  record = (index > 0 && board.window_debug(basis, index - 1)) ? int'(RecordAllowance) : 0;
  budget = int'(cfg_deadline) - int'(ShareAllowance) * (int'(timing.running) - 1);
  if (budget < 0) budget = 0;
  budget -= later * (int'(cfg_deadline) / 4 + int'(ForwardAllowance) + record);
  if (budget < 0) budget = 0;
  timing.deadline = timing.reference + longint'(budget);
  return timing;
endfunction

// Check every window of the started blocks against the commit limit from its deadline
// reference, and every window cut by the deadline against the time it has after the deadline.
// A deadline recomputed to a cycle already past is hit at the recomputation.
task automatic check_deadline_commits(logic [Blocks-1:0] started);
  int unsigned cuts_total = 0;
  for (int unsigned block = 0; block < Blocks; block++) begin
    kao_tb_sb board = block_sb[block];
    int unsigned cuts = 0;
    longint worst = 0;
    longint worst_over = 0;
    if (!started[block]) continue;
    for (int unsigned basis = 0; basis < Bases; basis++) begin
      foreach (board.windows[basis][index]) begin
        tb_deadline_t timing = window_deadline(block, basis, index, started);
        longint committed = longint'(board.windows[basis][index].end_cycle);
        longint latency = committed - timing.reference;
        longint hit = timing.deadline > timing.computed ? timing.deadline : timing.computed;
        longint limit = longint'(FinishAllowance + FinishShare * (timing.running - 1));
        if (latency > worst) worst = latency;
        if (latency > longint'(LatencyLimit)) begin
          tb_error($sformatf("block %0d basis %0d window %0d: committed %0d cycles after its deadline reference at %0d, limit %0d",
                             block, basis, index, latency, timing.reference, LatencyLimit));
        end
        if (!board.windows[basis][index].beats[0][28]) continue;
        cuts++;
        if (cuts == 1 || committed - hit > worst_over) worst_over = committed - hit;
        if (committed - hit > limit + longint'(DeadlineSlack)) begin
          tb_error($sformatf("block %0d basis %0d window %0d: committed %0d cycles after its deadline at %0d (reference %0d, k %0d), limit %0d",
                             block, basis, index, committed - hit, hit, timing.reference,
                             timing.running, limit));
        end
      end
    end
    cuts_total += cuts;
    tb_note($sformatf("block %0d: %0d X and %0d Z windows, longest %0d cycles from the reference, %0d deadline cuts, committed at most %0d cycles after the deadline",
                      block, board.windows[0].size(), board.windows[1].size(), worst, cuts,
                      worst_over));
    if (cuts == 0) tb_error($sformatf("block %0d: no window was cut by its deadline", block));
  end
  tb_note($sformatf("%0d deadline cuts checked against the commit time after the deadline",
                    cuts_total));
endtask

// Settings of the watermark tests on the full-size image: dense random detectors, every leg cap
// at 63 so that every window decodes to its deadline, and no ring
task automatic load_wmark_blocks(int unsigned watermark);
  cfg_watermark = watermark;
  cfg_deadline = DeadlineReset;
  cfg_ring_size = 0;
  load_unconverged_blocks(63);
  for (int unsigned block = 0; block < Blocks; block++) begin
    block_source[block].jitter = 40;
    block_sink[block].ready_percent = 100;
  end
endtask

localparam int unsigned ReadoutGap = 613;
localparam int unsigned BlockZeroRounds = 10;

// The blocks other than block 0 start close together on 24 rounds each, and block 0 starts
// 5,000 cycles later on 10 rounds, with its readout beat as late as the interface allows
task automatic test_blocks_wmark_zero();
  kao_tb_rng draw = new(seed, 41);
  kao_tb_case readout = new("readout");
  kao_tb_sb board = block_sb[0];
  logic [Blocks-1:0] started = '0;
  longint unsigned target;
  longint gap;
  load_wmark_blocks(0);
  trim_rounds(block_case[0], BlockZeroRounds, readout);

  // Start the other blocks up to 300 cycles apart
  for (int unsigned block = 1; block < Blocks; block++) begin
    int unsigned spacing = (block == 1) ? 0 : draw.below(301);
    wait_cycles(spacing);
    tb_note($sformatf("block %0d starts %0d cycles after the one before", block, spacing));
    block_start(block);
    started[block] = 1;
  end

  // Start block 0 later on 10 rounds
  wait_cycles(5000);
  tb_note("block 0 starts on 10 rounds");
  block_start(0);
  started[0] = 1;
  block_wait_stream(0);

  // Send the readout beat 613 cycles after the first beat of the last syndrome round
  // The beat is taken two edges after the source is called.
  target = board.arrival[0][BlockZeroRounds-1] + ReadoutGap;
  while (cycle + 2 < target) @(posedge clk_i);
  block_source[0].jitter = 0;
  block_source[0].play(readout.lines);
  gap = longint'(board.arrival[code.memory_basis][BlockZeroRounds]) -
      longint'(board.arrival[0][BlockZeroRounds-1]);
  tb_note($sformatf("block 0 readout beat taken at cycle %0d, %0d cycles after round %0d",
                    board.arrival[code.memory_basis][BlockZeroRounds], gap, BlockZeroRounds - 1));
  if (gap != ReadoutGap) begin
    tb_error($sformatf("block 0 readout beat %0d cycles after the last syndrome round, the test needs %0d",
                       gap, ReadoutGap));
  end
  blocks_finish(started);
  check_deadline_commits(started);
endtask

// Two to four blocks started up to 2,000 cycles apart in an order drawn from the seed, each on
// 12 to 18 rounds
task automatic test_blocks_wmark_stagger();
  kao_tb_rng draw = new(seed, 43);
  int unsigned order[$];
  int unsigned count;
  logic [Blocks-1:0] started = '0;
  load_wmark_blocks(1);

  // Draw the blocks, their order, spacing and rounds
  for (int unsigned block = 0; block < Blocks; block++) order.push_back(block);
  for (int unsigned position = Blocks - 1; position > 0; position--) begin
    int unsigned other = draw.below(position + 1);
    int unsigned kept = order[position];
    order[position] = order[other];
    order[other] = kept;
  end
  count = Blocks < 2 ? Blocks : draw.between(2, Blocks);
  tb_note($sformatf("%0d blocks start", count));

  // Start each block on its own rounds, up to 2,000 cycles after the one before
  for (int unsigned position = 0; position < count; position++) begin
    int unsigned block = order[position];
    int unsigned rounds = draw.between(12, 18);
    int unsigned spacing = (position == 0) ? 0 : draw.below(2001);
    trim_rounds(block_case[block], rounds, block_case[block]);
    wait_cycles(spacing);
    tb_note($sformatf("block %0d starts %0d cycles after the one before, on %0d rounds", block,
                      spacing, rounds));
    block_start(block);
    started[block] = 1;
  end
  blocks_finish(started);
  check_deadline_commits(started);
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

  // Take intervals in which every issued beat was a layer beat of a whole iteration of its context
  for (int unsigned ctx = 0; ctx < Contexts; ctx++) begin
    int unsigned cursor = 0;
    for (int unsigned index = 1; index + 1 < starts[ctx].size(); index++) begin
      longint unsigned now = starts[ctx][index];
      longint unsigned next = starts[ctx][index+1];
      int unsigned share[Contexts];
      int unsigned busy_count = 0;
      bit clean = 1;
      share = '{default: 0};
      while (cursor < issued.size() && issued[cursor].cycle < now) cursor++;
      if (beats[ctx][index] != FullIterationBeats) continue;
      for (int unsigned position = cursor; position < issued.size(); position++) begin
        if (issued[position].cycle >= next) break;
        if (issued[position].kind != BeatLayer) clean = 0;
        share[issued[position].ctx]++;
      end

      // Skip an interval in which a context issued part of an iteration
      // Such a context did not request for the whole interval, and round robin gives its
      // cycles to the others.
      foreach (share[other]) begin
        if (share[other] != 0 && share[other] != FullIterationBeats) clean = 0;
        busy_count += share[other] != 0;
      end
      if (!clean) continue;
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

// Read the ring back from host memory and check that it holds every escalated window once, in
// window order per context, under the block index of its own block and as the model writes it
function automatic void check_ring_contexts(output int unsigned slots);
  int unsigned found[Blocks][Bases][$];
  int unsigned wanted;
  int unsigned ignored;
  slots = 0;
  ring_mark(ignored);
  foreach (ring_records[position]) slots += ring_records[position].published;
  if (slots >= cfg_ring_size) begin
    tb_error($sformatf("%0d records wrapped the ring of %0d slots, so it cannot be read back whole",
                       slots, cfg_ring_size));
    return;
  end

  // Sort the slots by the context in their header
  for (int unsigned slot = 0; slot < slots; slot++) begin
    logic [AxiAddrW-1:0] base = cfg_ring_base + AxiAddrW'(EscSlotBytes * slot);
    logic [63:0] header = u_mem.read_word(base);
    logic [63:0] expected[17];
    int unsigned block = header[58:57];
    int unsigned basis = header[47];
    int unsigned index = header[13:0];
    if (block >= Blocks) begin
      tb_error($sformatf("ring slot %0d: header 0x%016h names block %0d", slot, header, block));
      continue;
    end
    found[block][basis].push_back(index);
    block_model[block].escalation_record(basis[0], index, expected);
    foreach (expected[word]) begin
      logic [63:0] stored = u_mem.read_word(base + AxiAddrW'(8 * word));
      if (stored !== expected[word]) begin
        tb_error($sformatf("ring slot %0d (block %0d basis %0d window %0d) word %0d: 0x%016h, model expects 0x%016h",
                           slot, block, basis, index, word, stored, expected[word]));
        break;
      end
    end
  end

  // Compare each context's slots with its escalated windows, in window order
  for (int unsigned block = 0; block < Blocks; block++) begin
    for (int unsigned basis = 0; basis < Bases; basis++) begin
      bit present[int unsigned];
      wanted = 0;
      foreach (found[block][basis][position]) begin
        present[found[block][basis][position]] = 1;
        if (position > 0 && found[block][basis][position] <= found[block][basis][position-1]) begin
          tb_error($sformatf("block %0d basis %0d: window %0d follows window %0d in the ring", block,
                             basis, found[block][basis][position], found[block][basis][position-1]));
        end
      end
      foreach (block_sb[block].windows[basis][k]) begin
        if (!block_sb[block].windows[basis][k].beats[0][31]) begin
          if (present.exists(k)) begin
            tb_error($sformatf("block %0d basis %0d window %0d: in the ring, but not escalated",
                               block, basis, k));
          end
          continue;
        end
        wanted++;
        if (!present.exists(k)) begin
          tb_error($sformatf("block %0d basis %0d window %0d: escalated, but not in the ring", block,
                             basis, k));
        end
      end
      tb_note($sformatf("block %0d basis %0d: %0d records in the ring, %0d windows escalated",
                        block, basis, found[block][basis].size(), wanted));
    end
  end
endfunction

task automatic test_blocks_escalation();
  int unsigned escalated = 0;
  int unsigned slots;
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
    if (block_counters[block][CntEscalations] != block_sb[block].count_escalated) begin
      tb_error($sformatf("block %0d: %0d records written for %0d escalated windows", block,
                         block_counters[block][CntEscalations], block_sb[block].count_escalated));
    end
  end
  if (escalated < 2 * Contexts) tb_error($sformatf("only %0d windows escalated", escalated));

  // Check the ring as the firmware reads it
  check_ring_contexts(slots);
  tb_note($sformatf("ring read back: %0d slots for %0d escalated windows", slots, escalated));
  if (slots != escalated) begin
    tb_error($sformatf("%0d ring slots written with OKAY for %0d escalated windows", slots,
                       escalated));
  end
endtask
