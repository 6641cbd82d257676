// STOP against the last round

localparam int unsigned StopDelays = 41;
localparam int unsigned StopSweepRuns = 60;
localparam int unsigned StopRounds = 8;

// Cycles from a window's commit to its first frame beat when no record is ahead
localparam int unsigned CommitToFrame = 3;

// A record that starts this close to the last beat of the record before may have waited for it
localparam int unsigned RecordGap = 2;

// Image of another case with all-zero syndrome rounds 0 to count - 1 in both bases
function automatic kao_tb_case zero_rounds_case(kao_tb_case source, int unsigned count);
  kao_tb_case tcase = new(source.dir);
  tcase.image = source.image;
  for (int unsigned round = 0; round < count; round++) tcase.add_round(round, '0);
  return tcase;
endfunction

// Bounds of the largest latency of block 0's run from a window's deadline reference to its
// commit. The commit is not visible at the ports. It comes CommitToFrame cycles before the
// window's first frame beat when no record is ahead. When one may be ahead, the commit lies
// between the earliest commit of that record's window and the same bound, because records
// leave in commit order. A commit within DeadlineSlack cycles of STOP may come before or
// after the block knows the last round, so either reference is taken for it.
function automatic void stop_latency_bounds(output longint low, output longint high);
  kao_tb_window frames[$];
  longint commit_low[$];
  low  = 0;
  high = 0;
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    foreach (sb.windows[basis][k]) frames.push_back(sb.windows[basis][k]);
  end
  frames.sort(window) with (window.start_cycle);

  foreach (frames[position]) begin
    kao_tb_window window = frames[position];
    int unsigned basis = window.basis;
    int last = CommitRounds * window.index + WinRounds - 1;
    longint latest = longint'(window.start_cycle) - CommitToFrame;
    longint earliest = latest;
    longint known = longint'(sb.known_cycle[basis]);
    longint arrival;
    longint reference_low;
    longint reference_high;

    // Widen the commit back to the record ahead
    if (position > 0 && window.start_cycle <= frames[position-1].end_cycle + RecordGap) begin
      earliest = commit_low[position-1];
    end
    commit_low.push_back(earliest);

    // Take the reference from the last round and STOP
    if (sb.last_round[basis] >= 0 && last > sb.last_round[basis]) last = sb.last_round[basis];
    if (last >= sb.arrival[basis].size()) begin
      tb_error($sformatf("basis %0d window %0d: round %0d never arrived", basis, window.index,
                         last));
      continue;
    end
    arrival = longint'(sb.arrival[basis][last]);
    reference_low = arrival;
    reference_high = arrival;
    if (last == sb.last_round[basis] && known > arrival) begin
      if (earliest > known + DeadlineSlack) reference_low = known;
      if (latest >= known - DeadlineSlack) reference_high = known;
    end
    tb_note($sformatf(
            "basis %0d window %0d: commit %0d to %0d, round %0d at %0d, last round known at %0d",
            basis, window.index, earliest, latest, last, arrival, known));
    if (latest - reference_low > high) high = latest - reference_low;
    if (earliest - reference_high > low) low = earliest - reference_high;
  end
endfunction

// Run block 0 through rounds 0 to 6 at the normal pace, then send round 7 and write STOP
// gap cycles apart, drain and check. Gives the cycles from the Z beat of round 7 to STOP.
task automatic stop_sweep_run(kao_tb_case tcase, int gap, output int delay);
  tb_line_t x_line = tcase.lines[2*(StopRounds-1)];
  tb_line_t z_line = tcase.lines[2*(StopRounds-1)+1];
  longint unsigned due;
  delay = -1;
  fw_run();
  u_source.play(tcase.lines, StopRounds - 1);
  due = sb.arrival[0][StopRounds-2] + u_source.pace;
  while (cycle < due) @(posedge clk_i);

  // Send round 7 and STOP, then tell the model after any beat of the STOP's edge is taken
  fork
    begin
      wait_cycles(gap > 0 ? gap : 0);
      fw_stop(0);
    end
    begin
      wait_cycles(gap < 0 ? -gap : 0);
      u_source.queue_beat(x_line, 1'b0, 1'b0);
      u_source.queue_beat(z_line, 1'b1, 1'b0);
    end
  join
  wait_cycles(2);
  sb.stop_command();
  if (sb.arrival[1].size() != StopRounds) begin
    tb_error($sformatf("Z round %0d not taken before STOP", StopRounds - 1));
    u_source.flush();
  end else begin
    delay = int'(longint'(sb.stop_cycle) - longint'(sb.arrival[1][StopRounds-1]));
  end
  fw_drain();
  finish_checks();
endtask

// STOP written 0 to 40 cycles after the last round, one run each, and CNT_MAX_LATENCY. The
// runs follow one another from one reset, or each follows a reset of its own.
task automatic stop_sweep(kao_tb_case tcase, bit reset_each);
  string label = reset_each ? " after reset" : "";
  bit covered[StopDelays];
  int lead = 0;
  int unsigned runs = 0;
  int target = 0;

  // Aim each run at the smallest delay not yet covered, from the lead the last run showed
  while (target < StopDelays && runs < StopSweepRuns) begin
    int delay;
    longint low;
    longint high;
    longint value;
    if (covered[target]) begin
      target++;
      continue;
    end
    if (reset_each || runs == 0) begin
      reset_dut();
      code.parse(tcase.image);
      load_checked(tcase.image, random_image_base());
    end
    stop_sweep_run(tcase, target - lead, delay);
    runs++;
    if (delay < 0) continue;
    lead += delay - target;
    if (delay < StopDelays) covered[delay] = 1;

    // Check the counter against the windows of this run
    stop_latency_bounds(low, high);
    value = longint'(counters[CntMaxLatency]);
    tb_note($sformatf("d %0d%s: CNT_MAX_LATENCY %0d, windows give %0d to %0d", delay, label, value,
                      low, high));
    if (value + DeadlineSlack < low || value > high + DeadlineSlack) begin
      tb_error($sformatf("d %0d%s: CNT_MAX_LATENCY %0d, the run's windows give %0d to %0d", delay,
                         label, value, low, high));
    end
  end
  for (int unsigned delay = 0; delay < StopDelays; delay++) begin
    if (!covered[delay]) begin
      tb_error($sformatf("no run%s with STOP %0d cycles after the last round in %0d runs", label,
                         delay, runs));
      break;
    end
  end
endtask

task automatic test_stop_latency_sweep();
  kao_tb_case tcase = open_case("bb72_x");
  if (tcase == null) return;
  tcase = zero_rounds_case(tcase, StopRounds);
  u_source.last_mode = LastClear;
  u_sink.ready_percent = 100;
  stop_sweep(tcase, 0);
  stop_sweep(tcase, 1);
endtask

// STOP, then LAST_ROUND or STATUS read in the next access, at every block
task automatic test_stop_last_round_read();
  kao_tb_case source = open_case("bb72_x");
  if (source == null) return;
  for (int unsigned block = 0; block < Blocks; block++) block_source[block].last_mode = LastClear;
  reset_dut();
  code.parse(source.image);
  load_checked(source.image, random_image_base());
  fw_setup_globals();

  for (int unsigned rounds = 2; rounds <= 9; rounds++) begin
    for (int unsigned probe = 0; probe < 2; probe++) begin
      int unsigned block = (rounds + probe) % Blocks;
      kao_tb_sb board = block_sb[block];
      logic [ApbAddrW-1:0] read_addr = block_reg(block, probe ? RegStatus : RegLastRound);
      logic [ApbDataW-1:0] value;
      logic [ApbDataW-1:0] expected;
      longint unsigned write_end;
      longint unsigned read_setup;

      // Run the rounds, then STOP with the read right behind it
      block_start(block, zero_rounds_case(source, rounds));
      block_wait_stream(block);
      wait_cycles(rng.between(1, 300));
      apb_write_read(block_reg(block, RegCtrl), CtrlStop, read_addr, value, write_end, read_setup);
      board.stop_command();
      if (read_setup != write_end + 1) begin
        tb_error($sformatf("block %0d: read setup phase %0d cycles after the STOP's access phase",
                           block, read_setup - write_end));
      end

      // Check the read
      if (probe) begin
        tb_note($sformatf("block %0d, %0d rounds: STATUS 0x%08h right after STOP", block, rounds,
                          value));
        if (value[1:0] != StateDraining) begin
          tb_error($sformatf("block %0d, %0d rounds: STATUS 0x%08h right after STOP, expected DRAINING",
                             block, rounds, value));
        end
      end else begin
        expected = {board.last_round[1][15:0], board.last_round[0][15:0]};
        tb_note($sformatf("block %0d, %0d rounds: LAST_ROUND 0x%08h right after STOP, expected 0x%08h",
                          block, rounds, value, expected));
        if (value != expected) begin
          tb_error($sformatf("block %0d, %0d rounds: LAST_ROUND 0x%08h right after STOP, expected 0x%08h",
                             block, rounds, value, expected));
        end
      end
      block_wait_drained(block);
      block_check(block);
    end
  end
endtask
