// Debug mode at the top level

localparam int unsigned DebugWindowBeats = 1 + CommitRounds * (CorrectionBeats + 1);
localparam int unsigned EngineQuiet = 1000;
localparam int unsigned LeaveWait = 30000;
localparam int unsigned PairRounds = 36;
localparam int unsigned PairFirstFault = 8;
localparam int unsigned PairFaultPercent = 50;
localparam int PairSkew = 16;
localparam int unsigned BackToBackRuns = 3;
localparam int unsigned RunWriteLimit = 20000;
localparam int unsigned StallWindows = 4;

// A consumer that holds TREADY low keeps at most one window in each basis's record, and the
// 16-beat output FIFO holds the tail of at most one more, because a debug window has 26 or more beats
localparam int unsigned CommittedAhead = Bases + 1;

// The specification gives no time for the block to catch up after a stall. The testbench allows
// one commit limit after TREADY returns.
localparam int unsigned StallRecovery = CommitLimit;

// DRAINED and RUN at the ports, for back-to-back runs
bit run_watch;
longint unsigned irq_seen_cycle;
longint unsigned ready_seen_cycle;

always @(posedge clk_i) begin
  if (run_watch && rst_ni) begin
    if (irq_o && irq_seen_cycle == 0) irq_seen_cycle = cycle;
    if (syn_tready_o && ready_seen_cycle == 0) ready_seen_cycle = cycle;
  end
end

// Beats of rounds first to last of a case, the readout beat included when it falls in the range
function automatic void stream_rounds(kao_tb_case tcase, int unsigned first, int unsigned last,
                                      ref tb_line_t lines[$]);
  lines.delete();
  foreach (tcase.lines[index]) begin
    int unsigned round_index = tcase.lines[index].round;
    if (round_index >= first && round_index <= last) lines.push_back(tcase.lines[index]);
  end
endfunction

function automatic int unsigned case_last_round(kao_tb_case tcase);
  int unsigned last = 0;
  foreach (tcase.lines[index]) if (tcase.lines[index].round > last) last = tcase.lines[index].round;
  return last;
endfunction

// Check that no beat on the port carried the last flag
function automatic void check_no_last_flag();
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    foreach (port_last_flag[basis][index]) begin
      if (port_last_flag[basis][index]) begin
        tb_error($sformatf("basis %0d round %0d carries the last flag", basis, index));
      end
    end
  end
endfunction

// Change CTRL.DEBUG in RUNNING, and keep the value that STOP writes with it
task automatic write_debug(bit value);
  cfg_debug = value;
  apb_write(RegBlockBase + RegCtrl, (value ? CtrlDebug : 0) | (cfg_nostall ? CtrlNostall : 0));
  tb_note($sformatf("CTRL.DEBUG written to %0d", value));
endtask

function automatic void plan_both(int unsigned first, int unsigned last, bit value);
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    for (int unsigned k = first; k <= last; k++) sb.plan_debug(basis, k, value);
  end
endfunction

// Wait until windows 0 to count - 1 of both bases have left the frame stream
task automatic wait_left(int unsigned count);
  longint unsigned start = cycle;
  while ((sb.windows[0].size() < count || sb.windows[1].size() < count) &&
         cycle < start + LeaveWait) begin
    @(posedge clk_i);
  end
  if (sb.windows[0].size() < count || sb.windows[1].size() < count) begin
    tb_error($sformatf(
             "windows 0 to %0d did not leave within %0d cycles (X %0d, Z %0d)",
             count - 1,
             LeaveWait,
             sb.windows[0].size(),
             sb.windows[1].size()
             ));
  end
endtask

// Wait until neither context has issued a beat for EngineQuiet cycles, counted from a given
// cycle. The issue probe is the only place where the end of a window's decoding shows.
task automatic wait_engine_quiet(longint unsigned after);
  longint unsigned start = cycle;
  forever begin
    longint unsigned last = after;
    if (issued.size() != 0 && issued[$].cycle > last) last = issued[$].cycle;
    if (cycle >= last + EngineQuiet) break;
    if (cycle >= start + LeaveWait) begin
      tb_error($sformatf("the engine did not go quiet within %0d cycles", LeaveWait));
      break;
    end
    @(posedge clk_i);
  end
endtask

// D1: both bases in one code, so that their windows decode alike and commit together

// The all-zero case's image with its X section copied over Z, and a stream whose detectors are
// the same in both bases. Rounds 0 to 7 stay clear, so window 0 is skipped in both bases and
// the windows after it see the same patches.
function automatic kao_tb_case twin_case(kao_tb_case base_case, int unsigned rounds,
                                         int unsigned seed_value);
  kao_tb_case tcase = new(base_case.dir);
  kao_tb_rng pick = new(seed_value, 71);
  logic [Cols*Lanes-1:0] faults_now;
  logic [Cols*Lanes-1:0] faults_before = '0;
  int unsigned fault_bit;
  int unsigned used_columns[$];
  logic [DetW-1:0] measured = '0;
  logic [SynDataW-1:0] beat_data;

  // Copy the X section over Z and seal the image again
  tcase.image = base_case.image;
  for (int unsigned word = 0; word < BasisSectionWords; word++) begin
    tcase.image[3+BasisSectionWords+word] = tcase.image[3+word];
  end
  image_seal(tcase.image);
  code.parse(tcase.image);

  // Take the columns that the code's entries touch, so that every fault shows in the detectors
  for (int unsigned row = 0; row < Rows; row++) begin
    foreach (code.entries[0][row][position]) begin
      int unsigned column = code.entries[0][row][position].col;
      bit seen = 0;
      foreach (used_columns[index]) if (used_columns[index] == column) seen = 1;
      if (!seen) used_columns.push_back(column);
    end
  end

  // Place single faults in rounds from PairFirstFault, none in the last two rounds
  for (int unsigned round_index = 0; round_index < rounds; round_index++) begin
    faults_now = '0;
    if (round_index >= PairFirstFault && round_index + 2 < rounds &&
        pick.chance(PairFaultPercent)) begin
      fault_bit = used_columns[pick.below(used_columns.size())] * Lanes;
      fault_bit += pick.below(code.lanes[0]);
      faults_now[fault_bit] = 1'b1;
    end
    measured ^= code.syndrome(0, round_index, -1, faults_now, faults_before);
    faults_before = faults_now;

    // Send the same measurement word in both bases
    beat_data = '0;
    for (int unsigned row = 0; row < Rows; row++) begin
      beat_data[row*(SynDataW/Rows)+:Lanes] = measured[row*Lanes+:Lanes];
    end
    tcase.add_round(round_index, beat_data);
  end

  // Close with a readout round that adds no detector
  tcase.add_readout(rounds, bit'(code.memory_basis), beat_data);
  return tcase;
endfunction

// Windows of the twin case that hold 8 rounds before the last round of either basis
function automatic int unsigned twin_windows(int unsigned rounds);
  return (rounds - 1 - WinRounds) / CommitRounds + 1;
endfunction

// Last beat issued for each decoded window of a context, from the issue probe. A window's beats
// run from its leg-0 injection pass to the next one of the context.
function automatic void window_last_beats(int unsigned ctx, ref longint unsigned last_beats[$]);
  last_beats.delete();
  foreach (issued[index]) begin
    if (issued[index].ctx != ctx) continue;
    if (issued[index].first && issued[index].kind == BeatInject && !issued[index].restart) begin
      last_beats.push_back(issued[index].cycle);
    end
    if (last_beats.size() != 0) last_beats[$] = issued[index].cycle;
  end
endfunction

// Check that the windows of both bases decoded alike, ended together and left back to back
task automatic check_twin_windows(int unsigned rounds);
  longint unsigned last_x[$];
  longint unsigned last_z[$];
  int unsigned position = 0;
  int unsigned decoded = 0;
  window_last_beats(0, last_x);
  window_last_beats(1, last_z);
  if (sb.windows[0].size() != 0 && !sb.windows[0][0].beats[0][29]) position++;
  for (int unsigned k = 1; k < twin_windows(rounds); k++) begin
    longint gap;
    if (k >= sb.windows[0].size() || k >= sb.windows[1].size() || k >= port_tlast[0].size() ||
        k >= port_tlast[1].size()) begin
      tb_error($sformatf("window %0d did not leave in both bases", k));
      continue;
    end
    gap = longint'(port_tlast[1][k]) - longint'(port_tlast[0][k]);
    if (gap < 0) gap = -gap;
    tb_note($sformatf(
            "window %0d: X %s, Z %s, TLAST %0d cycles apart", k, window_text(0, k), window_text(1, k), gap
            ));
    if (sb.windows[0][k].beats[0] != sb.windows[1][k].beats[0]) begin
      tb_error($sformatf(
               "window %0d: status 0x%08h in X and 0x%08h in Z, so the bases did not decode alike",
               k,
               sb.windows[0][k].beats[0],
               sb.windows[1][k].beats[0]
               ));
    end
    if (gap > 2 * DebugWindowBeats) begin
      tb_error($sformatf(
               "window %0d: TLAST of the two bases %0d cycles apart, so they did not commit together",
               k,
               gap
               ));
    end

    // Compare the last issued beats of a decoded window, skipped windows issue none
    if (sb.windows[0][k].beats[0][29]) continue;
    decoded++;
    if (position >= last_x.size() || position >= last_z.size()) begin
      tb_error($sformatf("window %0d: no issued beats in the log", k));
    end else begin
      longint skew = longint'(last_z[position]) - longint'(last_x[position]);
      tb_note($sformatf(
              "window %0d: last beats issued at %0d in X and %0d in Z",
              k,
              last_x[position],
              last_z[position]
              ));
      if (skew < -PairSkew || skew > PairSkew) begin
        tb_error($sformatf("window %0d: the bases ended %0d cycles apart", k, skew));
      end
    end
    position++;
  end
  if (decoded < 3) tb_error($sformatf("only %0d windows of the twin case were decoded", decoded));
endtask

task automatic test_debug_pair();
  kao_tb_case base_case = open_case("all_zero");
  kao_tb_case tcase;
  tb_line_t lines[$];
  int unsigned windows_op = 0;
  int unsigned windows_debug = 0;
  int unsigned k;
  bit value;
  if (base_case == null) return;
  tcase = twin_case(base_case, PairRounds, seed);

  // Run the twin case in debug mode throughout
  cfg_debug = 1;
  tb_note($sformatf("debug pair: %0d rounds in both bases with one code, DEBUG set", PairRounds));
  start_without_stream(tcase, 1);
  port_watch_start();
  u_source.play(tcase.lines);
  wait_cycles(u_source.pace);
  end_case();
  port_watch = 0;
  check_twin_windows(PairRounds);

  // Run it again and toggle DEBUG before the last round of every window is sent
  tb_note("debug pair: DEBUG toggled between windows");
  cfg_debug = 1;
  start_without_stream(tcase, 1);
  port_watch_start();
  stream_rounds(tcase, 0, WinRounds - 1, lines);
  u_source.play(lines);
  k = 1;
  while (CommitRounds * k + WinRounds - 1 < PairRounds) begin
    value = (k % 2 == 0);

    // Window k ends after its last round, so a write made before that round decides it
    wait_left(k);
    write_debug(value);
    plan_both(k, k, value);
    stream_rounds(tcase, CommitRounds * k + CommitRounds, CommitRounds * k + WinRounds - 1, lines);
    u_source.play(lines);
    k++;
  end

  // Send the readout round for the last windows
  value = (k % 2 == 0);
  wait_left(k);
  write_debug(value);
  plan_both(k, PairRounds / CommitRounds, value);
  stream_rounds(tcase, CommitRounds * k + CommitRounds, PairRounds, lines);
  u_source.play(lines);
  wait_cycles(u_source.pace);
  end_case();
  port_watch = 0;
  check_twin_windows(PairRounds);
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    for (int unsigned index = 0; index < sb.windows[basis].size(); index++) begin
      if (sb.window_debug(basis, index)) windows_debug++;
      else windows_op++;
    end
  end
  tb_note($sformatf(
          "debug pair: %0d windows with corrections and %0d without", windows_debug, windows_op));
  if (windows_op == 0 || windows_debug == 0) tb_error("DEBUG toggles left one format unused");
endtask

// D2: no last-round flag, hard last windows in both bases

task automatic test_debug_last_deadline();
  kao_tb_case tcase = open_case("last_window_late");
  int last_round[Bases];
  int unsigned other;
  longint port_max = 0;
  if (tcase == null) return;
  cfg_debug = 1;
  u_source.last_mode = LastClear;
  last_round[0] = tcase.info_int("last_round_x", -1);
  last_round[1] = tcase.info_int("last_round_z", -1);
  tb_note($sformatf(
          "debug last deadline: last rounds X %0d Z %0d, no last flag, readout at the normal pace",
          last_round[0],
          last_round[1]
          ));

  // Run the whole stream without a pause
  start_without_stream(tcase);
  port_watch_start();
  u_source.play(tcase.lines);
  wait_cycles(u_source.pace);
  end_case();
  port_watch = 0;
  other = 1 - code.memory_basis;

  check_no_last_flag();

  // Check the stimulus cut both last windows of the other basis at the deadline
  for (int k = last_round[other] / CommitRounds - 1; k <= last_round[other] / CommitRounds; k++) begin
    if (k < 0 || k >= sb.windows[other].size()) begin
      tb_error($sformatf("basis %0d window %0d did not leave", other, k));
    end else if (!sb.windows[other][k].beats[0][28]) begin
      tb_error($sformatf(
               "basis %0d window %0d was not cut at the deadline (%s)",
               other,
               k,
               window_text(other, k)
               ));
    end
  end

  // Check every TLAST against the arrival of its window's last round
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    check_port_latency(basis, port_tlast[basis].size(), last_round[basis], port_max);
  end

  // Check the counter against the limit
  tb_note($sformatf(
          "debug last deadline: largest latency %0d cycles at the ports, CNT_MAX_LATENCY %0d",
          port_max,
          counters[CntMaxLatency]
          ));
  if (counters[CntMaxLatency] > CommitLimit) begin
    tb_error($sformatf(
             "CNT_MAX_LATENCY %0d above the limit of %0d", counters[CntMaxLatency], CommitLimit));
  end
endtask

// D3: back-to-back debug runs, each RUN written in the first cycles after DRAINED

task automatic test_debug_back_to_back();
  kao_tb_case tcase = open_case("bb72_x");
  logic [ApbDataW-1:0] status;
  int unsigned writes;
  if (tcase == null) return;
  cfg_debug = 1;
  cfg_ring_size = 0;
  u_sink.ready_percent = 30;
  start_without_stream(tcase);
  for (int unsigned run = 0; run < BackToBackRuns; run++) begin
    tb_note($sformatf("back to back: run %0d of %0d", run + 1, BackToBackRuns));
    u_source.play(tcase.lines);
    wait_cycles(u_source.pace);
    if (run + 1 == BackToBackRuns) begin
      end_case();
      break;
    end

    // Let only DRAINED drive irq_o, so the refused RUN writes do not show
    apb_write(RegIrqEnable, 32'(1) << (IrqBlockLsb + 0));
    apb_write(RegIrqStatus, '1);
    apb_write(RegBlockBase + RegIrqEnable, 32'(1) << IrqDrained);
    apb_write(RegBlockBase + RegIrqStatus, '1);
    fw_stop();
    wait_cycles(2);
    irq_seen_cycle = 0;
    ready_seen_cycle = 0;
    run_watch = 1;

    // Write RUN back to back until the block takes one, which TREADY shows
    writes = 0;
    while (ready_seen_cycle == 0 && writes < RunWriteLimit) begin
      apb_write(RegBlockBase + RegCtrl, CtrlRun | CtrlDebug);
      writes++;
    end
    run_watch = 0;
    engine_block_cycles[0] = 0;
    tb_note($sformatf(
            "back to back: irq_o at %0d, TREADY at %0d after %0d RUN writes, last frame beat at %0d",
            irq_seen_cycle,
            ready_seen_cycle,
            writes,
            u_sink.last_beat_cycle
            ));
    if (ready_seen_cycle == 0 || irq_seen_cycle == 0) begin
      tb_error($sformatf("back to back: run %0d never drained or never restarted", run + 1));
      return;
    end

    // Check every frame beat left before DRAINED and no window was cut
    if (u_sink.last_beat_cycle >= irq_seen_cycle) begin
      tb_error($sformatf(
               "back to back: frame beat at %0d, after irq_o showed DRAINED at %0d",
               u_sink.last_beat_cycle,
               irq_seen_cycle
               ));
    end
    if (u_sink.current != null) begin
      tb_error($sformatf(
               "back to back: %0d beats of a window without TLAST when RUN was taken",
               u_sink.current.beats.size()
               ));
    end
    if (ready_seen_cycle > irq_seen_cycle + 8) begin
      tb_error($sformatf(
               "back to back: RUN taken %0d cycles after irq_o, not in the first cycles after DRAINED",
               ready_seen_cycle - irq_seen_cycle
               ));
    end

    // Check the finished run, whose counters the RUN has cleared
    sb.check_rounds();
    sb.check_corrections();
    sb.check_forwards();
    sb.check_deadline_cuts(cfg_deadline);
    tb_note($sformatf(
            "back to back: run %0d gave X %0d and Z %0d windows, %0d model mismatches",
            run + 1,
            sb.windows[0].size(),
            sb.windows[1].size(),
            sb.mismatches
            ));

    // Start the scoreboard on the new run before its first beat
    sb.start_run(cfg_debug, cfg_ring_size != 0);
    u_source.stall_cycles = 0;
    u_source.halted_stalls = 0;
    u_source.count_from = ready_seen_cycle;
    run_cycle = ready_seen_cycle;
    apb_write(RegIrqStatus, '1);
    apb_write(RegBlockBase + RegIrqStatus, '1);
    apb_write(RegIrqEnable, 32'(IrqAll));
    apb_write(RegBlockBase + RegIrqEnable, 32'(IrqAll));
    apb_read(RegBlockBase + RegStatus, status);
    if (status[1:0] != StateRunning) begin
      tb_error($sformatf("back to back: state %0d after RUN, expected RUNNING", status[1:0]));
    end
  end
  u_sink.ready_percent = 100;
endtask

// D4: DEBUG written while a window waits at commit behind its basis's record

// Hold the consumer while window first ends in debug mode and window first + 1 ends with
// second_value, then write later_value while window first + 1 waits at commit. The debug frames
// of window first keep its basis's record occupied.
task automatic held_toggle(kao_tb_case tcase, int unsigned first, bit second_value,
                           bit later_value);
  tb_line_t lines[$];
  logic [ApbDataW-1:0] committed;
  int unsigned left = sb.count_windows;

  // End window first in debug mode with the consumer held
  if (!cfg_debug) write_debug(1);
  u_sink.hold = 1;
  stream_rounds(tcase, CommitRounds * first + CommitRounds, CommitRounds * first + WinRounds - 1,
                lines);
  u_source.play(lines);
  wait_engine_quiet(cycle);
  tb_note($sformatf("held toggle: window %0d sent and decoded, consumer held", first));

  // End window first + 1 behind it
  if (cfg_debug != second_value) write_debug(second_value);
  stream_rounds(tcase, CommitRounds * first + WinRounds, CommitRounds * (first + 1) + WinRounds - 1,
                lines);
  u_source.play(lines);
  wait_engine_quiet(cycle);
  tb_note($sformatf("held toggle: window %0d sent and decoded", first + 1));

  // Check window first of each basis has committed into its record and window first + 1 waits
  apb_read(counter_reg(CntWindows), committed);
  tb_note($sformatf("held toggle: CNT_WINDOWS %0d with %0d windows left", committed, left));
  if (committed != left + Bases) begin
    tb_error($sformatf(
             "held toggle: CNT_WINDOWS %0d while the consumer is held, expected %0d (one window per record)",
             committed,
             left + Bases
             ));
  end

  // Write DEBUG while both windows have ended, then let the frames go
  sb.plan_debug(0, first, 1);
  sb.plan_debug(1, first, 1);
  plan_both(first + 1, first + 1, second_value);
  write_debug(later_value);
  wait_cycles(200);
  u_sink.hold = 0;
  wait_left(first + 2);
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    for (int unsigned k = first; k <= first + 1 && k < sb.windows[basis].size(); k++) begin
      tb_note($sformatf(
              "held toggle: basis %0d window %0d left with %0d beats, %s",
              basis,
              k,
              sb.windows[basis][k].beats.size(),
              window_text(basis, k)
              ));
    end
  end
endtask

task automatic test_debug_held_toggle();
  kao_tb_case tcase = open_case("bb72_x");
  tb_line_t lines[$];
  if (tcase == null) return;
  cfg_debug = 1;
  start_without_stream(tcase, 1);

  // Send window 0 and let it leave
  stream_rounds(tcase, 0, WinRounds - 1, lines);
  u_source.play(lines);
  wait_left(1);

  // Clear DEBUG behind window 2, which ended in debug mode
  held_toggle(tcase, 1, 1, 0);

  // Set DEBUG behind window 4, which ended in the operating mode
  held_toggle(tcase, 3, 0, 1);

  // Send the rest in debug mode
  stream_rounds(tcase, CommitRounds * 5 + CommitRounds, case_last_round(tcase), lines);
  u_source.play(lines);
  wait_cycles(u_source.pace);
  end_case();
endtask

// Stalled consumer in debug mode

task automatic test_debug_stall();
  kao_tb_case tcase = open_case("bb72_x");
  longint unsigned stall_start = 0;
  longint unsigned stall_end = 0;
  int unsigned ahead_max = 0;
  int unsigned ended_in_stall[Bases];
  bit stall_done = 0;
  int last_round[Bases];
  if (tcase == null) return;
  cfg_debug = 1;
  start_without_stream(tcase);
  port_watch_start();

  // Hold the consumer for several windows once window 1 of both bases has left
  fork
    begin
      logic [ApbDataW-1:0] committed;
      wait_left(2);
      u_sink.hold = 1;
      stall_start = cycle;
      tb_note($sformatf("stall: consumer held for %0d cycles", StallWindows * CommitRounds * RoundCycles));
      while (cycle < stall_start + StallWindows * CommitRounds * RoundCycles) begin
        wait_cycles(256);
        apb_read(counter_reg(CntWindows), committed);
        if (committed > sb.count_windows + CommittedAhead) begin
          tb_error($sformatf(
                   "stall: CNT_WINDOWS %0d with %0d windows left, at most %0d may wait in the records and the FIFO",
                   committed,
                   sb.count_windows,
                   CommittedAhead
                   ));
        end
        if (committed - sb.count_windows > ahead_max) ahead_max = committed - sb.count_windows;
      end
      u_sink.hold = 0;
      stall_end = cycle;
      tb_note($sformatf("stall: consumer ready again, up to %0d windows committed ahead", ahead_max));
      if (ahead_max < Bases) begin
        tb_error($sformatf(
                 "stall: only %0d windows committed while the consumer was held, each basis's record takes one",
                 ahead_max
                 ));
      end
      stall_done = 1;
    end
  join_none
  u_source.play(tcase.lines);
  wait (stall_done);
  wait_cycles(u_source.pace);
  end_case();
  port_watch = 0;
  last_round[0] = sb.last_round[0];
  last_round[1] = sb.last_round[1];

  // Check each window's latency against the limit that applies to it
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    ended_in_stall[basis] = 0;
    for (int unsigned k = 0; k < port_tlast[basis].size(); k++) begin
      int last;
      longint arrival;
      longint latency;
      longint allowed;
      string reason;
      if (!port_window_latency(basis, k, last_round[basis], last, arrival, latency)) continue;
      if (port_tlast[basis][k] < stall_start || arrival >= longint'(stall_end + StallRecovery)) begin
        allowed = CommitLimit;
        reason  = "clear of the stall";
      end else begin
        longint from = (arrival > longint'(stall_end)) ? arrival : longint'(stall_end);
        allowed = from + CommitLimit - arrival;
        reason  = "behind the stall";
        if (arrival >= longint'(stall_start) && arrival < longint'(stall_end)) ended_in_stall[basis]++;
      end
      tb_note($sformatf(
              "basis %0d window %0d: TLAST %0d cycles after round %0d, %s, allowed %0d",
              basis,
              k,
              latency,
              last,
              reason,
              allowed
              ));
      if (latency > allowed) begin
        tb_error($sformatf(
                 "basis %0d window %0d: TLAST %0d cycles after its last round, allowed %0d %s",
                 basis,
                 k,
                 latency,
                 allowed,
                 reason
                 ));
      end
    end
    if (ended_in_stall[basis] < 2) begin
      tb_error($sformatf(
               "stall: basis %0d had only %0d windows complete while the consumer was held",
               basis,
               ended_in_stall[basis]
               ));
    end
  end
endtask
