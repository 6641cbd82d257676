// Cut legs, cleared rows and early STOP

localparam int unsigned CutAttempts = 8;
localparam int unsigned ResultWait = 20000;
localparam int unsigned LastFlagPause = 6000;
localparam int unsigned LegCapBits = 6;

// Restart injections that keep a fallback, per context
bit fallback_watch;
int unsigned fallback_total;
longint unsigned fallback_starts[Contexts][$];

`ifdef KAO_TB_ISSUED
always @(posedge clk_i) begin
  if (fallback_watch && rst_ni && `KAO_TB_ISSUED.valid && `KAO_TB_ISSUED.first &&
      `KAO_TB_ISSUED.kind == BeatInject && `KAO_TB_ISSUED.restart &&
      `KAO_TB_ISSUED.fallback) begin
    fallback_starts[`KAO_TB_ISSUED.ctx].push_back(cycle);
    fallback_total++;
  end
end
`endif

function automatic int unsigned leg_cap_sum(kao_tb_case tcase, int unsigned legs);
  int unsigned total = 0;
  for (int unsigned leg = 0; leg < legs; leg++) begin
    total += tcase.image[2][LegCapBits*leg+:LegCapBits];
  end
  return total;
endfunction

// Tell whether the last leg of a window ran no iteration after its injection
function automatic bit cut_after_injection(kao_tb_case tcase, logic [31:0] status);
  int unsigned legs = status_legs(status);
  int unsigned completed = (legs == 0) ? 0 : leg_cap_sum(tcase, legs - 1);
  return status[26] && status[28] && legs >= 2 && status_iterations(status) == completed;
endfunction

// Check the issue log of a window from its last injection to the next window of the context
task automatic check_cut_window(int unsigned ctx, longint unsigned injection, int unsigned legs);
  longint unsigned window_start = 0;
  longint unsigned window_end = 0;
  int unsigned injections = 0;
  int unsigned cut_beats = 0;
  int unsigned layers_after = 0;
  int unsigned captures = 0;

  // Find the leg-0 injection before the cut leg and the one after it
  foreach (issued[index]) begin
    tb_issue_t beat_now = issued[index];
    if (beat_now.ctx != ctx || !beat_now.first || beat_now.kind != BeatInject || beat_now.restart)
      continue;
    if (beat_now.cycle < injection) window_start = beat_now.cycle;
    else if (window_end == 0) window_end = beat_now.cycle;
  end
  if (window_end == 0) window_end = cycle;

  // Count the passes and layers of the window
  foreach (issued[index]) begin
    tb_issue_t beat_now = issued[index];
    if (beat_now.ctx != ctx || beat_now.cycle < window_start || beat_now.cycle >= window_end)
      continue;
    if (beat_now.first && beat_now.kind == BeatInject) injections++;
    if (beat_now.first && beat_now.kind == BeatCapture) captures++;
    if (beat_now.kind == BeatInject && beat_now.cycle >= injection) cut_beats++;
    if (beat_now.kind == BeatLayer && beat_now.cycle > injection) layers_after++;
  end
  tb_note($sformatf(
          "context %0d: window from %0d to %0d has %0d injections, %0d layer beats after %0d, %0d capture passes",
          ctx,
          window_start,
          window_end,
          injections,
          layers_after,
          injection,
          captures
          ));
  if (cut_beats != Cols) begin
    tb_error($sformatf("context %0d: the injection of the cut leg has %0d beats", ctx, cut_beats));
  end
  if (injections != legs) begin
    tb_error($sformatf(
             "context %0d: %0d injection passes issued, the status beat gives %0d legs",
             ctx,
             injections,
             legs
             ));
  end
  if (layers_after != 0) begin
    tb_error(
        $sformatf(
        "context %0d: %0d layer beats issued after the injection of the cut leg", ctx, layers_after
        ));
  end
  if (captures != 0) begin
    tb_error($sformatf(
             "context %0d: a capture pass was issued, the held fallback should commit", ctx));
  end
endtask

// Restart leg cut by the deadline between its injection pass and its first iteration
task automatic test_restart_cut_fallback();
  kao_tb_case tcase = open_case("wm_negative");
  int unsigned hits[Contexts];
  longint unsigned hit_injection[Contexts];
  int unsigned hit_window[Contexts];
  int unsigned hit_legs[Contexts];
  int unsigned seen[Contexts];
  int unsigned attempts = 0;
  bit stream_done = 0;
  if (tcase == null) return;
  cfg_debug = 1;
  cfg_deadline = DeadlineLarge;
  cfg_ring_size = 64;
  hits = '{default: 0};
  seen = '{default: 0};

  // Load and start without a ring consumer, so that no other APB access delays a DEADLINE write
  reset_dut();
  code.parse(tcase.image);
  load_checked(tcase.image, random_image_base());
  issue_log_start();
  for (int unsigned ctx = 0; ctx < Contexts; ctx++) fallback_starts[ctx].delete();
  fallback_total = 0;
  fallback_watch = 1;
  fw_run();

  // Send the stream, and cut the next restart leg that keeps a fallback in each context
  fork
    begin
      u_source.play(tcase.lines);
      stream_done = 1;
    end
    while (!stream_done && attempts < CutAttempts && (hits[0] == 0 || hits[1] == 0)) begin
      int target = -1;
      int unsigned k;
      longint unsigned injection;
      longint unsigned start;
      logic [31:0] status;
      wait (fallback_total != seen[0] + seen[1] || stream_done);
      for (int unsigned ctx = 0; ctx < Bases; ctx++) begin
        if (fallback_starts[ctx].size() == seen[ctx]) continue;
        seen[ctx] = fallback_starts[ctx].size();
        if (target < 0 && hits[ctx] == 0 && cycle <= fallback_starts[ctx][$] + 1) target = ctx;
      end
      if (target < 0) continue;

      // Let the deadline of every decoding window pass right away. The other context is cut
      // too when it decodes now, and the model follows it from the status beat.
      injection = fallback_starts[target][$];
      k = sb.windows[target].size();
      apb_write(RegDeadline, 0);
      attempts++;
      start = cycle;
      while (sb.windows[target].size() <= k && cycle < start + ResultWait) @(posedge clk_i);
      apb_write(RegDeadline, DeadlineLarge);
      if (sb.windows[target].size() <= k) begin
        tb_error($sformatf("context %0d window %0d: no status beat after the cut", target, k));
        continue;
      end

      // Keep the attempt when the leg ran no iteration
      status = sb.windows[target][k].beats[0];
      tb_note($sformatf(
              "context %0d window %0d: DEADLINE 0 at the injection of %0d, %s",
              target,
              k,
              injection,
              status_text(
                  status
              )
              ));
      if (cut_after_injection(tcase, status)) begin
        hits[target]++;
        hit_injection[target] = injection;
        hit_window[target] = k;
        hit_legs[target] = status_legs(status);
      end else begin
        tb_note("the cut did not land between the injection and the first iteration");
      end
    end
  join
  tb_note($sformatf(
          "stream done: %0d rounds accepted, %0d cut attempts", sb.accepted_rounds, attempts));
  wait_cycles(RoundCycles);

  // Check cuts against the lower DEADLINE, which any window may have seen
  cfg_deadline = 0;
  end_case();
  issue_log_on   = 0;
  fallback_watch = 0;

  // Check every context reached the cut, committed its fallback and matched the model
  for (int unsigned ctx = 0; ctx < Bases; ctx++) begin
    int committed;
    if (hits[ctx] == 0) begin
      tb_error(
          $sformatf(
          "context %0d: no restart leg was cut between its injection and its first iteration", ctx
          ));
      continue;
    end
    committed = model.committed_leg(ctx[0], hit_window[ctx]);
    tb_note($sformatf(
            "context %0d window %0d: leg %0d cut after its injection, the model commits leg %0d",
            ctx,
            hit_window[ctx],
            hit_legs[ctx] - 1,
            committed
            ));
    if (committed < 0 || committed >= int'(hit_legs[ctx]) - 1) begin
      tb_error($sformatf(
               "context %0d window %0d: the model commits leg %0d, expected a completed leg",
               ctx,
               hit_window[ctx],
               committed
               ));
    end
    check_cut_window(ctx, hit_injection[ctx], hit_legs[ctx]);
  end
endtask

// Residual out of window 0 of the memory basis, whose cleared first-round row has beats
task automatic test_row_mask_forward();
  kao_tb_case tcase = open_case("mixed_beats");
  int unsigned memory;
  int cleared_row = -1;
  logic [Lanes-1:0] lane_mask;
  logic [Lanes-1:0] raw_row = '0;
  if (tcase == null) return;
  code.parse(tcase.image);
  memory = code.memory_basis;
  lane_mask = (code.lanes[memory] >= Lanes) ? '1 : ((Lanes'(1) << code.lanes[memory]) - 1);

  // Find the row with beats that the first-round row mask clears, and its raw round-0 bits
  for (int unsigned row = 0; row < Rows; row++) begin
    if (code.row_beats[memory][row] != 0 && !code.first_row_mask[memory][row]) cleared_row = row;
  end
  if (cleared_row < 0) begin
    tb_error("the memory basis has no row with beats cleared by the first-round row mask");
    return;
  end
  foreach (tcase.lines[index]) begin
    if (tcase.lines[index].round == 0 && tcase.lines[index].basis == memory[0]) begin
      raw_row = tcase.lines[index].data[cleared_row*(SynDataW/Rows)+:Lanes] & lane_mask;
      break;
    end
  end
  tb_note($sformatf(
          "memory basis %0d: row %0d has %0d beats and a clear row-mask bit, %0d raw bits in round 0",
          memory,
          cleared_row,
          code.row_beats[memory][cleared_row],
          $countones(
              raw_row
          )
          ));
  if (raw_row == '0) tb_error("round 0 of the cleared row carries no raw bit");

  // Run window 0 with DEADLINE 0, so that it ends after one iteration and forwards
  cfg_debug = 1;
  run_deadline_switch(tcase, 0, DeadlineLarge);
  if (sb.windows[memory].size() < 2) begin
    tb_error($sformatf("memory basis: %0d windows left the block", sb.windows[memory].size()));
    return;
  end

  begin
    logic [31:0] first_status = sb.windows[memory][0].beats[0];
    logic [31:0] next_status = sb.windows[memory][1].beats[0];
    kao_tb_record first_record = find_record(memory, 0);
    kao_tb_record next_record = find_record(memory, 1);
    logic [Cols*Lanes-1:0] rounds[$];
    logic [DetW-1:0] forward = '0;
    logic [DetW-1:0] extra = '0;
    logic [DetW-1:0] wanted;
    logic [DetW-1:0] recorded;
    tb_note($sformatf("memory basis window 0: %s", status_text(first_status)));
    tb_note($sformatf("memory basis window 1: %s", status_text(next_status)));

    // Check window 0 forwarded and recorded the cleared row of round 0 as zero
    if (!first_status[26] || first_status[30]) begin
      tb_error("memory basis window 0 did not end unconverged ahead of a later window");
    end
    if (counters[CntForwards] == 0) tb_error("CNT_FORWARDS is 0");
    if (first_record == null) begin
      tb_error("memory basis window 0: no escalation record");
    end else if (first_record.words[1+cleared_row] != '0) begin
      tb_error($sformatf(
               "memory basis window 0 record: round 0 of row %0d reads 0x%016h, expected 0",
               cleared_row,
               first_record.words[1+cleared_row]
               ));
    end

    // Form the forward from the corrections, and the share of the cleared row's round-0 layer
    committed_rounds(memory, rounds);
    if (rounds.size() < 2 * CommitRounds) begin
      tb_error($sformatf("memory basis: %0d committed rounds in debug mode", rounds.size()));
      return;
    end
    for (int unsigned q = 0; q < CommitRounds; q++) begin
      forward ^= round_detectors(memory, q) ^
          code.syndrome(memory, q, sb.last_round[memory], rounds[q], q == 0 ? '0 : rounds[q-1]);
    end
    for (
        int unsigned position = 0; position < code.entries[memory][cleared_row].size(); position++
    ) begin
      tb_entry_t entry = code.entries[memory][cleared_row][position];
      if (entry.offset) continue;
      for (int unsigned lane = 0; lane < code.lanes[memory]; lane++) begin
        extra[cleared_row*Lanes+lane] ^=
            rounds[0][entry.col*Lanes+code.permute(memory, lane, entry)];
      end
    end
    tb_note($sformatf(
            "window 0 forwards %0d detectors, the cleared row's round-0 layer would add %0d",
            $countones(
                forward
            ),
            $countones(
                extra
            )
            ));
    if (extra == '0) begin
      tb_error("the committed round 0 misses the cleared row, so the case tells nothing apart");
    end

    // Check window 1 decoded its detectors, the patch and exactly this forward
    wanted = round_detectors(memory, 4) ^ boundary_patch(memory, 0, rounds) ^ forward;
    if (model_round0(memory, 1) != wanted) begin
      tb_error($sformatf(
               "window 1 round 0: model syndrome 0x%032h, patch and forward give 0x%032h",
               model_round0(
                   memory, 1
               ),
               wanted
               ));
    end
    if (next_record == null) begin
      tb_error("memory basis window 1: no escalation record to show its round-0 syndrome");
    end else begin
      recorded = {next_record.words[2], next_record.words[1]};
      if (recorded != wanted) begin
        tb_error(
            $sformatf(
            "window 1 record round 0: 0x%032h, patch and forward give 0x%032h", recorded, wanted));
      end
    end
  end
endtask

// STOP after the flagged last syndrome round, with the readout beat held back
task automatic stop_after_flag_run(string name);
  kao_tb_case tcase = open_case(name);
  int unsigned syndrome_rounds = 0;
  int unsigned memory;
  int unsigned other;
  int last_round;
  int unsigned flagged_beats[Bases];
  logic [ApbDataW-1:0] rounds_before;
  logic [ApbDataW-1:0] last_before;
  logic [ApbDataW-1:0] status_before;
  if (tcase == null) return;
  foreach (tcase.lines[index]) begin
    if (tcase.lines[index].basis && !tcase.lines[index].final_flag) syndrome_rounds++;
  end
  last_round = int'(syndrome_rounds) - 1;
  cfg_debug = 1;

  // Flag the round before the readout beat, which is then never sent
  u_source.last_mode = LastAtReadout;
  tb_note($sformatf(
          "%s: last flag on round %0d, STOP in place of the readout beat", name, last_round));

  // Send the syndrome rounds and pause
  start_without_stream(tcase);
  memory = code.memory_basis;
  other  = 1 - memory;
  port_watch_start();
  u_source.play(tcase.lines, syndrome_rounds);
  wait_cycles(LastFlagPause);

  // Read the block before STOP
  apb_read(counter_reg(CntRounds), rounds_before);
  apb_read(RegBlockBase + RegLastRound, last_before);
  apb_read(RegBlockBase + RegStatus, status_before);
  tb_note($sformatf(
          "before STOP: CNT_ROUNDS %0d, LAST_ROUND 0x%08h, STATUS 0x%08h, X %0d and Z %0d windows out",
          rounds_before,
          last_before,
          status_before,
          sb.windows[0].size(),
          sb.windows[1].size()
          ));
  end_case();
  port_watch = 0;

  // Check the stream carried the flag on both beats of the last round and no readout beat
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    flagged_beats[basis] = 0;
    foreach (port_last_flag[basis][index]) begin
      if (!port_last_flag[basis][index]) continue;
      flagged_beats[basis]++;
      if (index != last_round) begin
        tb_error($sformatf("basis %0d: last flag on round %0d", basis, index));
      end
    end
    if (flagged_beats[basis] != 1) begin
      tb_error($sformatf("basis %0d: %0d flagged beats, expected 1", basis, flagged_beats[basis]));
    end
  end
  if (sb.readout_seen) tb_error("a readout beat was accepted");

  // Check the block knew the other basis's last round before STOP, and only that one
  if (status_before[1:0] != StateRunning) begin
    tb_error($sformatf("state %0d before STOP, expected RUNNING", status_before[1:0]));
  end
  if (rounds_before != last_round + 1) begin
    tb_error($sformatf("CNT_ROUNDS %0d before STOP, expected %0d", rounds_before, last_round + 1));
  end
  if (last_before[16*other+:16] != last_round[15:0]) begin
    tb_error($sformatf(
             "LAST_ROUND 0x%08h before STOP, basis %0d should end at round %0d",
             last_before,
             other,
             last_round
             ));
  end

  // Check the other basis committed every window before STOP, the memory basis its end after
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    int unsigned windows = last_round / CommitRounds + 1;
    if (port_tlast[basis].size() != windows) begin
      tb_error($sformatf(
               "basis %0d: %0d windows left the frame stream, expected %0d",
               basis,
               port_tlast[basis].size(),
               windows
               ));
      continue;
    end
    for (int unsigned k = 0; k < windows; k++) begin
      bit waits_for_last = CommitRounds * k + WinRounds - 1 > last_round;
      tb_note($sformatf(
              "basis %0d window %0d: TLAST at %0d, STOP at %0d",
              basis,
              k,
              port_tlast[basis][k],
              sb.stop_cycle
              ));
      if (basis == other && port_tlast[basis][k] > sb.stop_cycle) begin
        tb_error($sformatf(
                 "basis %0d window %0d left after STOP, but the flag gave its last round", basis, k
                 ));
      end
      if (basis == memory && waits_for_last && port_tlast[basis][k] < sb.stop_cycle) begin
        tb_error(
            $sformatf(
            "basis %0d window %0d left before STOP, but only STOP sets its last round", basis, k));
      end
    end
  end
endtask

task automatic test_stop_after_last_flag();
  stop_after_flag_run("short_13");
  stop_after_flag_run("short_z_10");
endtask
