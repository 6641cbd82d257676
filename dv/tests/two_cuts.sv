// Watermark and deadline at one boundary

// Allowance for a DEADLINE write to reach the deadline compare, after the write's access phase
localparam int unsigned DeadlineReach = 8;

// Both cuts are raised this many cycles into the target iteration, after the verdict of the
// iteration before it (at most 17 cycles after its last beat) and well before its own verdict
// (at least 48 beats and the write latency at full size)
localparam int unsigned RaiseDelay = 20;

// Longest wait for the leg-0 injection of a held window, which a skipped window never issues
localparam int unsigned InjectionWait = 4000;

typedef struct {
  int unsigned ctx;
  int unsigned k;
  int unsigned window_ordinal;
  int unsigned legs;
  int unsigned iterations;
  longint unsigned target_iteration;
  longint unsigned raised;
} tb_two_cut_t;

// Decoded window of a context by its place among the windows that were not skipped
function automatic int decoded_window(int unsigned ctx, int unsigned ordinal);
  int unsigned seen = 0;
  foreach (sb.windows[ctx][index]) begin
    if (sb.windows[ctx][index].beats[0][29]) continue;
    seen++;
    if (seen == ordinal) return index;
  end
  return -1;
endfunction

function automatic int unsigned decoded_count(int unsigned ctx);
  int unsigned count = 0;
  foreach (sb.windows[ctx][index]) count += !sb.windows[ctx][index].beats[0][29];
  return count;
endfunction

// Natural run of window k of a context after the windows that have left, replayed on a model
// of its own with their status beats
function automatic kao_model replay_window(kao_tb_case tcase, int unsigned ctx, int unsigned k);
  kao_model plan = new();
  int unsigned index;
  logic [31:0] beats[$];
  string why;
  void'(plan.load_image(tcase.image, index));
  plan.set_esc_enable(cfg_ring_size != 0);
  plan.start_run();
  foreach (tcase.lines[n]) begin
    plan.push_beat(tcase.lines[n].data, tcase.lines[n].round, tcase.lines[n].basis,
                   tcase.lines[n].final_flag);
  end
  if (tcase.ends_with_stop) plan.stop();
  for (int unsigned j = 0; j <= k; j++) begin
    logic [31:0] status = (j < k) ? sb.windows[ctx][j].beats[0] : '0;
    if (!plan.predict_window(ctx[0], j, status, 0, beats, why)) begin
      tb_error($sformatf("replay of context %0d window %0d: %s", ctx, j, why));
      return null;
    end
  end
  return plan;
endfunction

// Remove the cuts once the window has left, while the stream goes on
task automatic restore_deadline(tb_two_cut_t crossing);
  while (decoded_window(crossing.ctx, crossing.window_ordinal) < 0 &&
         cycle < crossing.raised + HoldLimit) begin
    @(posedge clk_i);
  end
  apb_write(RegDeadline, DeadlineLarge);
  tb_note($sformatf("DEADLINE %0d again", DeadlineLarge));
endtask

// Hold the round after window k until the leg of interest, then raise both cuts in its target
// iteration. The leg-0 case targets the iteration in which leg 0 converges.
task automatic two_cut_attempt(kao_tb_case tcase, int unsigned ctx, bit restart_leg,
                               ref int unsigned position, output bit made,
                               output tb_two_cut_t crossing);
  kao_model plan;
  logic [ApbDataW-1:0] level;
  longint unsigned hold = cycle;
  longint unsigned accepted;
  int unsigned leg0 = issue_leg0[ctx];
  int unsigned restarts;
  int unsigned starts;
  int unsigned wanted;
  int unsigned leg0_iterations;
  int k;
  made = 0;
  crossing.ctx = ctx;

  // Wait for the next leg-0 injection and for every window before it to leave
  while (issue_leg0[ctx] == leg0 && cycle < hold + InjectionWait) @(posedge clk_i);
  if (issue_leg0[ctx] == leg0) begin
    tb_note("no leg 0 came, sending the round");
    return;
  end
  starts = issue_iterations[ctx];
  restarts = issue_restarts[ctx];
  crossing.window_ordinal = issue_leg0[ctx];
  while (decoded_count(ctx) + 1 < crossing.window_ordinal && cycle < hold + InjectionWait)
    @(posedge clk_i);
  repeat (4) @(posedge clk_i);
  k = sb.windows[ctx].size();
  if (decoded_count(ctx) + 1 != crossing.window_ordinal) begin
    tb_note("the windows before it did not leave, sending the round");
    return;
  end

  // Find the natural legs of the window
  plan = replay_window(tcase, ctx, k);
  if (plan == null) return;
  crossing.k = k;
  leg0_iterations = plan.leg_iteration_count(ctx[0], k, 0);
  tb_note($sformatf("context %0d window %0d: natural run of %0d legs and %0d iterations, leg 0 %0d iterations, %s",
                    ctx, k, plan.natural_legs(ctx[0], k), plan.natural_iterations(ctx[0], k),
                    leg0_iterations,
                    plan.leg_score(ctx[0], k, 0) < 0 ? "converged" : "not converged"));
  if (restart_leg && plan.natural_legs(ctx[0], k) <= 2 &&
      plan.natural_iterations(ctx[0], k) <= int'(leg0_iterations) + 1) begin
    tb_note("the window ends after the first iteration of leg 1, sending the round");
    return;
  end
  if (!restart_leg && (plan.natural_legs(ctx[0], k) < 2 || plan.leg_score(ctx[0], k, 0) >= 0)) begin
    tb_note("no restart leg follows a converged leg 0, sending the round");
    return;
  end
  crossing.legs = restart_leg ? 2 : 1;
  crossing.iterations = leg0_iterations + restart_leg;

  // Wait for the start of the target iteration. An iteration issued ahead of a converged
  // verdict is abandoned, so leg 1 is found by its injection.
  if (restart_leg) begin
    while (issue_restarts[ctx] == restarts && cycle < hold + HoldLimit) @(posedge clk_i);
    starts = issue_iterations[ctx];
    wanted = starts + 1;
  end else begin
    wanted = starts + leg0_iterations;
  end
  while (issue_iterations[ctx] < wanted && cycle < hold + HoldLimit) @(posedge clk_i);
  crossing.target_iteration = cycle;
  for (int index = issued.size() - 1; index >= 0; index--) begin
    if (issued[index].ctx == ctx && issued[index].first && issued[index].iter_first &&
        issued[index].kind == BeatLayer) begin
      crossing.target_iteration = issued[index].cycle;
      break;
    end
  end
  if (cycle > crossing.target_iteration + RaiseDelay) begin
    tb_note("the target iteration started too early to raise the cuts in it, sending the round");
    return;
  end
  while (cycle < crossing.target_iteration + RaiseDelay) @(posedge clk_i);
  apb_read(RegBlockBase + RegFifoLevel, level);
  if (issue_iterations[ctx] != wanted || issue_pass_cycle[ctx] > crossing.target_iteration ||
      level_max(level) != 0) begin
    tb_note($sformatf("the iteration moved on or the level is not 0 (0x%08h), sending the round",
                      level));
    return;
  end

  // Raise both cuts
  fork
    apb_write(RegDeadline, 0);
    send_round(tcase, position, accepted);
  join
  crossing.raised = cycle;
  apb_read(RegBlockBase + RegFifoLevel, level);
  tb_note($sformatf("level 0x%08h and DEADLINE 0 by %0d, %0d cycles into iteration %0d of context %0d",
                    level, crossing.raised, crossing.raised - crossing.target_iteration,
                    crossing.iterations, ctx));
  if (level_max(level) == 0) tb_error("the held round left the FIFO at once");
  made = 1;
  fork
    restore_deadline(crossing);
  join_none
endtask

// Check a crossing against its status beat and the issue log
function automatic bit check_two_cut(tb_two_cut_t crossing);
  int k = decoded_window(crossing.ctx, crossing.window_ordinal);
  int unsigned late_iterations = 0;
  int unsigned late_legs = 0;
  int unsigned leg0_seen = 0;
  longint unsigned window_end = cycle;
  longint unsigned settled = crossing.raised + WatermarkReach + DeadlineReach;
  logic [31:0] status;
  if (k != int'(crossing.k)) begin
    tb_error($sformatf("context %0d: window %0d of the crossing is window %0d on the stream",
                       crossing.ctx, crossing.k, k));
    return 0;
  end
  status = sb.windows[crossing.ctx][k].beats[0];
  tb_note($sformatf("two cuts: context %0d window %0d, %s", crossing.ctx, k, status_text(status)));

  // Find the end of the window in the issue log, at the next leg-0 injection
  foreach (issued[index]) begin
    if (issued[index].ctx != crossing.ctx || !issued[index].first) continue;
    if (issued[index].kind != BeatInject || issued[index].restart) continue;
    leg0_seen++;
    if (leg0_seen == crossing.window_ordinal + 1) begin
      window_end = issued[index].cycle;
      break;
    end
  end

  // Check no iteration or leg started once both cuts had settled
  foreach (issued[index]) begin
    tb_issue_t beat_now = issued[index];
    if (beat_now.ctx != crossing.ctx || !beat_now.first) continue;
    if (beat_now.cycle <= settled || beat_now.cycle >= window_end) continue;
    if (beat_now.kind == BeatInject) late_legs++;
    if (beat_now.kind == BeatLayer && beat_now.iter_first && beat_now.cycle > settled + 1) begin
      late_iterations++;
    end
  end
  if (late_legs != 0) begin
    tb_error($sformatf("context %0d window %0d: %0d legs started after both cuts", crossing.ctx, k,
                       late_legs));
  end

  // Check both flags at the planned boundary
  if (!status[27] || !status[28]) begin
    tb_error($sformatf("context %0d window %0d: watermark flag %0d and deadline flag %0d, expected both",
                       crossing.ctx, k, status[27], status[28]));
    return 0;
  end
  if (!counts_are(status, crossing.legs, crossing.iterations)) begin
    tb_error($sformatf("context %0d window %0d: expected %0d legs and %0d iterations, got %s (%0d iteration starts after the cuts)",
                       crossing.ctx, k, crossing.legs, crossing.iterations, status_text(status),
                       late_iterations));
    return 0;
  end
  return 1;
endfunction

// One run of a case with a crossing in each of the given contexts
task automatic two_cuts_run(string name, bit restart_leg, int unsigned contexts[$]);
  kao_tb_case tcase = open_case(name);
  tb_two_cut_t crossings[$];
  int unsigned position = 0;
  int unsigned target = 0;
  int unsigned effective = 0;
  int unsigned cut_windows = 0;
  int unsigned both_windows = 0;
  longint unsigned accepted;
  longint unsigned next_due;
  string leg_name = restart_leg ? "the first iteration of leg 1" : "the converging iteration of leg 0";
  if (tcase == null) return;
  cfg_debug = 0;
  cfg_watermark = 0;
  cfg_deadline = DeadlineLarge;
  u_source.jitter = 0;
  tb_note($sformatf("two cuts in %s on %s, FIFO_WMARK 0", leg_name, name));
  start_without_stream(tcase, 1);

  // Send the rounds at the normal pace. After the last round of a window, hold the next round
  // for a crossing in the next context that has none yet.
  next_due = cycle;
  while (position < tcase.lines.size()) begin
    int unsigned round_index = tcase.lines[position].round;
    while (cycle < next_due) @(posedge clk_i);
    send_round(tcase, position, accepted);
    next_due += RoundCycles;
    if (target < contexts.size() && round_index >= WinRounds - 1 &&
        round_index % CommitRounds == CommitRounds - 1 && position < tcase.lines.size() &&
        !tcase.lines[position].final_flag) begin
      tb_two_cut_t crossing;
      bit made;
      tb_note($sformatf("round %0d sent, holding round %0d for %s in context %0d", round_index,
                        round_index + 1, leg_name, contexts[target]));
      two_cut_attempt(tcase, contexts[target], restart_leg, position, made, crossing);
      if (made) begin
        crossings.push_back(crossing);
        target++;
        next_due = cycle + RoundCycles;
      end
    end
  end
  tb_note($sformatf("stream done: %0d rounds accepted, %0d crossings made", sb.accepted_rounds,
                    crossings.size()));
  wait_cycles(RoundCycles);

  // Check cuts against the lower DEADLINE, which any window may have seen
  cfg_deadline = 0;
  end_case();
  issue_log_on = 0;

  // Check every crossing
  if (crossings.size() != contexts.size()) begin
    tb_error($sformatf("%s: %0d of %0d crossings in %s made", name, crossings.size(),
                       contexts.size(), leg_name));
  end
  foreach (crossings[index]) effective += check_two_cut(crossings[index]);
  if (effective != contexts.size()) begin
    tb_error($sformatf("%s: %0d of %0d crossings ended their window with both cuts", name,
                       effective, contexts.size()));
  end

  // Check both counters count a window with both flags
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    foreach (sb.windows[basis][k]) begin
      logic [31:0] status = sb.windows[basis][k].beats[0];
      cut_windows += status[27] || status[28];
      both_windows += status[27] && status[28];
    end
  end
  tb_note($sformatf("two cuts: %0d windows cut, %0d with both flags, CNT_WM_CUTS %0d, CNT_DL_CUTS %0d",
                    cut_windows, both_windows, counters[CntWatermarkCuts],
                    counters[CntDeadlineCuts]));
  if (counters[CntWatermarkCuts] + counters[CntDeadlineCuts] != cut_windows + both_windows) begin
    tb_error($sformatf("CNT_WM_CUTS %0d and CNT_DL_CUTS %0d, expected %0d in all for %0d cut windows, %0d with both flags",
                       counters[CntWatermarkCuts], counters[CntDeadlineCuts],
                       cut_windows + both_windows, cut_windows, both_windows));
  end
  if (both_windows < effective) begin
    tb_error($sformatf("%0d windows with both flags, fewer than the %0d crossings", both_windows,
                       effective));
  end
endtask

// The converging iteration of leg 0 is taken in the context with 48-beat iterations of each
// mixed case, so that both cuts settle well inside it
task automatic test_two_cuts(bit restart_leg);
  if (restart_leg) begin
    two_cuts_run("full_size", 1, '{0, 1});
  end else begin
    two_cuts_run("mixed_beats", 0, '{0});
    two_cuts_run("mixed_beats_z", 0, '{1});
  end
endtask
