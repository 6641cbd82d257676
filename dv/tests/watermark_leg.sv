// Watermark crossing during a restart leg

localparam int unsigned LegWatermark = 4;
localparam int unsigned HoldLimit = 40000;

// Allowance for the fill level to reach the sequencer after a beat is taken. The interface
// chapter gives no figure for it.
localparam int unsigned WatermarkReach = 8;

typedef struct {
  int unsigned ctx;
  longint unsigned hold;
  longint unsigned leg_start;
  longint unsigned crossed;
  int unsigned window_ordinal;
} tb_crossing_t;

function automatic int unsigned level_max(logic [ApbDataW-1:0] level);
  return (level[6:0] > level[22:16]) ? level[6:0] : level[22:16];
endfunction

// Send the next round of a case and return its last acceptance cycle
task automatic send_round(kao_tb_case tcase, ref int unsigned position,
                          output longint unsigned accepted);
  tb_line_t round_lines[$];
  do begin
    round_lines.push_back(tcase.lines[position]);
    position++;
  end while (!(round_lines[$].basis || round_lines[$].final_flag) &&
             position < tcase.lines.size());
  u_source.play(round_lines);
  accepted = 0;
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    if (sb.arrival[basis].size() != 0 && sb.arrival[basis][$] > accepted) begin
      accepted = sb.arrival[basis][$];
    end
  end
endtask

// Check one crossing against the issue log and the status beat of its window
task automatic check_crossing(tb_crossing_t crossing, output bit counted);
  longint unsigned window_start = 0;
  longint unsigned window_end = 0;
  int unsigned leg0_seen = 0;
  int unsigned legs = 0;
  int unsigned iterations = 0;
  int unsigned late_iterations = 0;
  int unsigned late_legs = 0;
  int unsigned ordinal = 0;
  bit found = 0;
  logic [31:0] status;
  int unsigned ctx = crossing.ctx;
  int unsigned k;
  counted = 0;

  // Bound the window in the issue log by its leg-0 injection and the next one
  foreach (issued[index]) begin
    tb_issue_t beat_now = issued[index];
    if (beat_now.ctx != ctx || !beat_now.first || beat_now.kind != BeatInject || beat_now.restart)
      continue;
    leg0_seen++;
    if (leg0_seen == crossing.window_ordinal) window_start = beat_now.cycle;
    if (leg0_seen == crossing.window_ordinal + 1) begin
      window_end = beat_now.cycle;
      break;
    end
  end
  if (window_end == 0) window_end = cycle;
  foreach (issued[index]) begin
    tb_issue_t beat_now = issued[index];
    if (beat_now.ctx != ctx || !beat_now.first) continue;
    if (beat_now.cycle < window_start || beat_now.cycle >= window_end) continue;
    if (beat_now.kind == BeatInject) begin
      legs++;
      if (beat_now.cycle > crossing.crossed + WatermarkReach) late_legs++;
    end
    if (beat_now.kind == BeatLayer && beat_now.iter_first) begin
      iterations++;
      if (beat_now.cycle > crossing.crossed + WatermarkReach) late_iterations++;
    end
  end

  // Find the window among the decoded windows of its basis
  foreach (sb.windows[ctx][index]) begin
    if (sb.windows[ctx][index].beats[0][29]) continue;
    ordinal++;
    if (ordinal == crossing.window_ordinal) begin
      k = index;
      found = 1;
      break;
    end
  end
  if (!found) begin
    tb_error($sformatf("context %0d: window %0d of the crossing never left the block", ctx,
                       crossing.window_ordinal));
    return;
  end
  status = sb.windows[ctx][k].beats[0];
  tb_note($sformatf(
          "crossing in context %0d: leg start %0d, level above %0d from %0d, window %0d: %0d legs, %0d iterations, flags 0x%02h",
          ctx, crossing.leg_start, LegWatermark, crossing.crossed, k, status_legs(status),
          status_iterations(status), status[31:25]));

  // A window that ends naturally at the crossing's boundary shows nothing of the cut
  if (!status[27] && status_legs(status) == model.natural_legs(ctx[0], k) &&
      status_iterations(status) == model.natural_iterations(ctx[0], k)) begin
    tb_note("the window ended naturally at the boundary after the crossing, not counted");
  end else begin
    counted = 1;
  end

  // Check the leg stopped at its iteration boundary and no leg followed
  if (late_iterations != 0) begin
    tb_error($sformatf("context %0d window %0d: %0d iterations started after the crossing", ctx,
                       k, late_iterations));
  end
  if (late_legs != 0) begin
    tb_error($sformatf("context %0d window %0d: %0d legs started after the crossing", ctx, k,
                       late_legs));
  end
  if (!status[27]) tb_error($sformatf("context %0d window %0d: no watermark flag", ctx, k));
  // A converged leg may have issued the next iteration before its verdict, which is not counted
  if (status_legs(status) != legs || iterations < status_iterations(status) ||
      iterations > status_iterations(status) + legs) begin
    tb_error($sformatf(
             "context %0d window %0d: status gives %0d legs and %0d iterations, %0d legs and %0d iteration starts were issued",
             ctx, k, status_legs(status), status_iterations(status), legs, iterations));
  end
  if (legs < 2) tb_error($sformatf("context %0d window %0d: the crossing is not in a restart leg",
                                   ctx, k));
endtask

task automatic test_watermark_leg();
  kao_tb_case tcase = open_case("full_size");
  tb_crossing_t crossings[$];
  logic [ApbDataW-1:0] level;
  int unsigned position = 0;
  int unsigned target = 0;
  longint unsigned accepted;
  longint unsigned next_due;
  int unsigned effective = 0;
  if (tcase == null) return;
  cfg_debug = 1;
  cfg_watermark = LegWatermark;
  cfg_deadline = 16'hFFFF;
  u_source.jitter = 0;

  // Load and start without the stream
  reset_dut();
  code.parse(tcase.image);
  load_checked(tcase.image, random_image_base());
  issue_log_start();
  fw_run();
  ring_consumer_on = 1;
  fork
    ring_consumer();
  join_none

  // Pace the rounds, and hold the round that would cross until a restart leg runs
  next_due = cycle;
  while (position < tcase.lines.size()) begin
    while (cycle < next_due) @(posedge clk_i);
    if (target < Bases) begin
      apb_read(RegBlockBase + RegFifoLevel, level);
      if (level_max(level) == LegWatermark) begin
        tb_crossing_t crossing;
        int unsigned restarts = issue_restarts[target];
        int unsigned starts;
        longint unsigned first_iteration;
        crossing.ctx = target;
        crossing.hold = cycle;
        tb_note($sformatf("FIFO level 0x%08h at the watermark, holding round %0d for a restart leg in context %0d",
                          level, sb.accepted_rounds, target));

        // Wait for a restart leg of the target, after a solution for context 1
        forever begin
          if (cycle >= crossing.hold + HoldLimit) break;
          if (issue_restarts[target] != restarts) begin
            if (target == 0 || issue_solved[target]) break;
            restarts = issue_restarts[target];
          end
          @(posedge clk_i);
        end
        if (cycle >= crossing.hold + HoldLimit) begin
          tb_note("no restart leg came, sending the round");
        end else begin

          // Let the leg issue its first iteration
          crossing.leg_start = cycle;
          starts = issue_iterations[target];
          while (issue_iterations[target] == starts && cycle < crossing.hold + HoldLimit)
            @(posedge clk_i);
          first_iteration = cycle;
          wait_cycles(10);
          apb_read(RegBlockBase + RegFifoLevel, level);
          if (issue_pass_cycle[target] > first_iteration || level_max(level) != LegWatermark) begin
            tb_note($sformatf("leg ended or level moved (0x%08h), sending the round", level));
          end else begin
            crossing.window_ordinal = issue_leg0[target];
            send_round(tcase, position, accepted);
            crossing.crossed = accepted;
            apb_read(RegBlockBase + RegFifoLevel, level);
            if (level_max(level) <= LegWatermark) begin
              tb_note($sformatf("FIFO level 0x%08h after the held round, a window was freed, trying again",
                                level));
            end else if (issue_pass_cycle[target] > first_iteration &&
                issue_pass_cycle[target] < crossing.crossed) begin
              tb_note("the leg ended before the round arrived, trying again");
            end else begin
              tb_note($sformatf("round accepted at %0d in the restart leg of context %0d from %0d",
                                accepted, target, crossing.leg_start));
              crossings.push_back(crossing);
              target++;
            end
            next_due = cycle + RoundCycles;
            continue;
          end
        end
      end
    end
    send_round(tcase, position, accepted);
    next_due += RoundCycles;
  end
  tb_note($sformatf("stream done: %0d rounds accepted, %0d crossings made", sb.accepted_rounds,
                    crossings.size()));
  wait_cycles(RoundCycles);
  end_case();
  issue_log_on = 0;

  // Check every crossing
  if (crossings.size() != Bases) begin
    tb_error($sformatf("%0d of %0d watermark crossings during a restart leg made",
                       crossings.size(), Bases));
  end
  foreach (crossings[index]) begin
    bit counted;
    check_crossing(crossings[index], counted);
    effective += counted;
  end
  if (effective != Bases) begin
    tb_error($sformatf("%0d of %0d crossings cut their window", effective, Bases));
  end
endtask
