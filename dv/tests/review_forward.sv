// Residual forward and best hard decision

localparam int unsigned LastRoundPause = 4000;
localparam int unsigned CommitWait = 20000;
localparam int unsigned LatencySlack = 32;
localparam int unsigned DeadlineLarge = 16'hFFFF;

// A cut leg's injection sets a quarter or more of the column lanes in this case, and a
// completed leg 0 less than one percent, so a committed share above 5 % is the cut leg's.
localparam real DenseShare = 0.05;

// Stream and frame events at the ports
bit port_watch;
longint unsigned port_arrival[Bases][$];
bit port_last_flag[Bases][$];
longint unsigned port_tlast[Bases][$];

always @(posedge clk_i) begin
  if (port_watch && rst_ni) begin
    if (syn_tvalid_i && syn_tready_o) begin
      port_arrival[syn_tuser_i[RoundW]].push_back(cycle);
      port_last_flag[syn_tuser_i[RoundW]].push_back(syn_tuser_i[SynUserW-1]);
    end
    if (frm_tvalid_o && frm_tready_i && frm_tlast_o) port_tlast[frm_tuser_o[0]].push_back(cycle);
  end
end

function automatic void port_watch_start();
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    port_arrival[basis].delete();
    port_last_flag[basis].delete();
    port_tlast[basis].delete();
  end
  port_watch = 1;
endfunction

// Status beat text of window k of a basis
function automatic string window_text(int unsigned basis, int unsigned k);
  if (k >= sb.windows[basis].size()) return "not left";
  return status_text(sb.windows[basis][k].beats[0]);
endfunction

// Find the round that closes window k of a basis and the TLAST latency after its arrival
function automatic bit port_window_latency(int unsigned basis, int unsigned k, int last_round,
                                           output int last, output longint arrival,
                                           output longint latency);
  last = CommitRounds * k + WinRounds - 1;
  if (last > last_round) last = last_round;
  if (last >= port_arrival[basis].size()) begin
    tb_error($sformatf("basis %0d: round %0d never arrived", basis, last));
    return 0;
  end
  arrival = longint'(port_arrival[basis][last]);
  latency = longint'(port_tlast[basis][k]) - arrival;
  return 1;
endfunction

// Check the TLAST of the first windows of a basis against the commit limit
function automatic void check_port_latency(int unsigned basis, int unsigned windows, int last_round,
                                           inout longint port_max);
  for (int unsigned k = 0; k < port_tlast[basis].size() && k < windows; k++) begin
    int last;
    longint arrival;
    longint latency;
    if (!port_window_latency(basis, k, last_round, last, arrival, latency)) continue;
    tb_note($sformatf(
            "basis %0d window %0d: TLAST %0d cycles after round %0d, %s",
            basis,
            k,
            latency,
            last,
            window_text(basis, k)
            ));
    if (latency > CommitLimit) begin
      tb_error($sformatf(
               "basis %0d window %0d: TLAST %0d cycles after its last round, limit %0d",
               basis,
               k,
               latency,
               CommitLimit
               ));
    end
    if (latency > port_max) port_max = latency;
  end
endfunction

// Committed fault bits of every round of a basis, from the correction beats
function automatic void committed_rounds(int unsigned basis, ref logic [Cols*Lanes-1:0] rounds[$]);
  rounds.delete();
  foreach (sb.windows[basis][index]) begin
    kao_tb_window window = sb.windows[basis][index];
    for (int unsigned position = 1; position + 24 < window.beats.size(); position += 25) begin
      logic [Cols*Lanes-1:0] faults;
      for (int unsigned word = 0; word < 24; word++) begin
        faults[32*word+:32] = window.beats[position+1+word];
      end
      rounds.push_back(faults);
    end
  end
endfunction

function automatic logic [DetW-1:0] round_detectors(int unsigned basis, int unsigned round_index);
  return code.detectors(
      basis,
      round_index,
      sb.meas[basis][round_index],
      round_index == 0 ? '0 : sb.meas[basis][round_index-1]
  );
endfunction

// Boundary patch of window k + 1 from the committed round 4k + 3
function automatic logic [DetW-1:0] boundary_patch(int unsigned basis, int unsigned k,
                                                   ref logic [Cols*Lanes-1:0] rounds[$]);
  return code.syndrome(basis, 4 * k + 4, sb.last_round[basis], '0, rounds[4*k+3]);
endfunction

function automatic logic [DetW-1:0] model_round0(int unsigned basis, int unsigned k);
  logic [DetW-1:0] syndrome;
  for (int unsigned row = 0; row < Rows; row++) begin
    syndrome[row*Lanes+:Lanes] = model.patched_syndrome(basis[0], k, 0, row);
  end
  return syndrome;
endfunction

function automatic kao_tb_record find_record(int unsigned basis, int unsigned k);
  foreach (sb.records[position]) begin
    if (sb.records[position].words[0][47] == basis[0] && sb.records[position].words[0][13:0] == k)
      return sb.records[position];
  end
  return null;
endfunction

function automatic bit counts_are(logic [31:0] status, int unsigned legs, int unsigned iterations);
  return status_legs(status) == legs && status_iterations(status) == iterations;
endfunction

function automatic string mode_name(bit debug);
  if (debug) return "debug";
  return "operating";
endfunction

function automatic string status_text(logic [31:0] status);
  int unsigned legs = status_legs(status);
  int unsigned iterations = status_iterations(status);
  return $sformatf("%0d legs, %0d iterations, flags 0x%02h", legs, iterations, status[31:25]);
endfunction

// Wait until window 0 of both bases has left the frame stream
task automatic wait_first_windows();
  longint unsigned start = cycle;
  while ((sb.windows[0].size() == 0 || sb.windows[1].size() == 0) && cycle < start + CommitWait) begin
    @(posedge clk_i);
  end
  if (sb.windows[0].size() == 0 || sb.windows[1].size() == 0) begin
    tb_error($sformatf(
             "window 0 did not commit within %0d cycles (X %0d, Z %0d windows)",
             CommitWait,
             sb.windows[0].size(),
             sb.windows[1].size()
             ));
  end
endtask

// Reset, load the image, RUN and serve the ring, leaving the stream to the caller
task automatic start_without_stream(kao_tb_case tcase, bit log_issue = 0);
  reset_dut();
  code.parse(tcase.image);
  load_checked(tcase.image, random_image_base());
  if (log_issue) issue_log_start();
  fw_run();
  ring_consumer_on = cfg_ring_size != 0;
  fork
    if (ring_consumer_on) ring_consumer();
  join_none
endtask

// Run a case with one DEADLINE up to the commit of window 0 and another after it
task automatic run_deadline_switch(kao_tb_case tcase, int unsigned first, int unsigned later);
  tb_line_t tail[$];
  foreach (tcase.lines[index]) begin
    if (tcase.lines[index].final_flag || tcase.lines[index].round >= 2 * CommitRounds) begin
      tail.push_back(tcase.lines[index]);
    end
  end

  // Load and start with the first deadline
  cfg_deadline = first;
  start_without_stream(tcase);

  // Play rounds 0 to 7 from the whole list, so the source sees where the stream ends
  tb_note($sformatf(
          "DEADLINE %0d for window 0, sending rounds 0 to %0d", first, 2 * CommitRounds - 1));
  u_source.play(tcase.lines, 2 * CommitRounds);
  wait_first_windows();
  apb_write(RegDeadline, later);

  // Check the cuts against the smaller deadline, which either window may have seen
  if (later < first) cfg_deadline = later;
  tb_note($sformatf("window 0 committed in both bases, DEADLINE now %0d", later));
  u_source.play(tail);
  tb_note($sformatf("stream done: %0d rounds accepted", sb.accepted_rounds));
  wait_cycles(u_source.pace);
  end_case();
endtask

// R1: window 0 ends without a solution, window 1 decodes its forwarded residual
task automatic test_residual_first(bit debug);
  kao_tb_case  tcase = open_case("residual_first");
  int unsigned forward_bits = 0;
  if (tcase == null) return;
  cfg_debug = debug;
  tb_note($sformatf("residual_first in the %s mode", mode_name(debug)));
  run_deadline_switch(tcase, 0, DeadlineLarge);

  for (int unsigned basis = 0; basis < Bases; basis++) begin
    logic [31:0] first_status;
    logic [31:0] next_status;
    string first_text;
    string next_text;
    kao_tb_record record;
    if (sb.windows[basis].size() < 2) begin
      tb_error($sformatf("basis %0d: %0d windows left the block", basis, sb.windows[basis].size()));
      continue;
    end
    first_status = sb.windows[basis][0].beats[0];
    next_status  = sb.windows[basis][1].beats[0];
    tb_note($sformatf("basis %0d window 0: %s", basis, status_text(first_status)));
    tb_note($sformatf("basis %0d window 1: %s", basis, status_text(next_status)));

    // Check window 0 ended after its completed leg 0 without a solution
    first_text = status_text(first_status);
    if (!first_status[26] || !first_status[28] || !counts_are(first_status, 1, 1)) begin
      tb_error($sformatf(
               "basis %0d window 0 did not end unconverged by its deadline after one leg of one iteration: %s",
               basis,
               first_text
               ));
    end
    if (!next_status[25]) begin
      next_text = status_text(next_status);
      tb_error($sformatf(
               "basis %0d window 1 did not converge after the forward: %s", basis, next_text));
    end

    // Check window 0 was escalated; check_records compares the record with the model
    record = find_record(basis, 0);
    if (!first_status[31] || record == null) begin
      tb_error($sformatf("basis %0d window 0: no escalation record", basis));
    end
  end
  if (!debug) return;

  // Form the forward of window 0 from its correction and compare window 1 with it
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    logic [Cols*Lanes-1:0] rounds[$];
    logic [DetW-1:0] forward = '0;
    logic [DetW-1:0] wanted;
    logic [DetW-1:0] found;
    logic [DetW-1:0] model_view;
    int unsigned forward_count;
    committed_rounds(basis, rounds);
    if (rounds.size() < 2 * CommitRounds || sb.meas[basis].size() <= 2 * CommitRounds) continue;
    for (int unsigned q = 0; q < CommitRounds; q++) begin
      forward ^= round_detectors(basis, q) ^
          code.syndrome(basis, q, sb.last_round[basis], rounds[q], q == 0 ? '0 : rounds[q-1]);
    end
    forward_count = $countones(forward);
    forward_bits += forward_count;
    tb_note($sformatf(
            "basis %0d: window 0 forwards %0d detectors, rows 0x%016h 0x%016h",
            basis,
            forward_count,
            forward[Lanes+:Lanes],
            forward[0+:Lanes]
            ));

    // Check the model holds the patch and the forward in round 4
    wanted = round_detectors(basis, 4) ^ boundary_patch(basis, 0, rounds) ^ forward;
    model_view = model_round0(basis, 1);
    if (model_view != wanted) begin
      tb_error($sformatf(
               "basis %0d window 1 round 0: model syndrome 0x%032h, patch and forward give 0x%032h",
               basis,
               model_view,
               wanted
               ));
    end

    // Check the converged correction of window 1 explains its detectors and the forward
    found = code.syndrome(basis, 4, sb.last_round[basis], rounds[4], rounds[3]);
    found ^= round_detectors(basis, 4) ^ forward;
    if (sb.windows[basis][1].beats[0][25] && found != '0) begin
      tb_error($sformatf(
               "basis %0d round 4: correction leaves 0x%032h against the detectors and the forward",
               basis,
               found
               ));
    end
  end
  if (forward_bits == 0) tb_error("window 0 forwarded nothing in either basis");
endtask

// Converged window: the next syndrome is the patch XOR its own detectors
task automatic test_converged_patch(bit debug);
  kao_tb_case  tcase = open_case("converged_patch");
  int unsigned checked = 0;
  if (tcase == null) return;
  cfg_debug = debug;
  tb_note($sformatf("converged_patch in the %s mode", mode_name(debug)));
  run_deadline_switch(tcase, DeadlineLarge, 0);

  for (int unsigned basis = 0; basis < Bases; basis++) begin
    logic [Cols*Lanes-1:0] rounds[$];
    kao_tb_record record;
    logic [31:0] first_status;
    logic [31:0] next_status;
    logic [DetW-1:0] wanted;
    logic [DetW-1:0] recorded;
    logic [DetW-1:0] patch;
    string first_text;
    string next_text;
    if (sb.windows[basis].size() < 2) begin
      tb_error($sformatf("basis %0d: %0d windows left the block", basis, sb.windows[basis].size()));
      continue;
    end
    first_status = sb.windows[basis][0].beats[0];
    next_status  = sb.windows[basis][1].beats[0];
    tb_note($sformatf("basis %0d window 0: %s", basis, status_text(first_status)));
    tb_note($sformatf("basis %0d window 1: %s", basis, status_text(next_status)));

    // Check the scenario: window 0 converged, window 1 escalated after one iteration
    first_text = status_text(first_status);
    next_text  = status_text(next_status);
    if (!first_status[25]) begin
      tb_error($sformatf("basis %0d window 0 did not converge: %s", basis, first_text));
    end
    record = find_record(basis, 1);
    if (!next_status[26] || !next_status[31] || record == null) begin
      tb_error($sformatf("basis %0d window 1 was not escalated unconverged: %s", basis, next_text));
      continue;
    end
    recorded = {record.words[2], record.words[1]};
    if (!debug) continue;

    // Check the record holds exactly the patch XOR the detectors of round 4
    committed_rounds(basis, rounds);
    if (rounds.size() < CommitRounds || sb.meas[basis].size() <= CommitRounds) continue;
    patch  = boundary_patch(basis, 0, rounds);
    wanted = round_detectors(basis, 4) ^ patch;
    tb_note($sformatf(
            "basis %0d: patch of window 0 flips %0d detectors of round 4", basis, $countones(patch)
            ));
    if (patch == '0) begin
      tb_error($sformatf("basis %0d: window 0 patches nothing, the case misses its point", basis));
    end
    if (recorded != wanted) begin
      tb_error($sformatf(
               "basis %0d window 1 record round 0: 0x%032h, patch and detectors give 0x%032h",
               basis,
               recorded,
               wanted
               ));
    end
    checked++;
  end
  if (debug && checked != Bases) tb_error($sformatf("%0d of %0d records checked", checked, Bases));
endtask

// R2: hard next-to-last window, one-round last window and a pause before the readout
task automatic test_last_window_late(bit debug);
  kao_tb_case tcase = open_case("last_window_late");
  tb_line_t tail[$];
  int unsigned syndrome_rounds = 0;
  int last_round[Bases];
  int flagged_round[Bases];
  longint port_max = 0;
  longint counter_max;
  longint allowance;
  if (tcase == null) return;
  cfg_debug = debug;
  last_round[0] = tcase.info_int("last_round_x", -1);
  last_round[1] = tcase.info_int("last_round_z", -1);
  foreach (tcase.lines[index]) begin
    if (tcase.lines[index].final_flag) tail.push_back(tcase.lines[index]);
    else if (tcase.lines[index].basis) syndrome_rounds++;
  end
  tb_note($sformatf("last_window_late in the %s mode", mode_name(debug)));
  tb_note($sformatf(
          "last rounds X %0d Z %0d, pause of %0d cycles before the readout beat",
          last_round[0],
          last_round[1],
          LastRoundPause
          ));

  // Load and start
  start_without_stream(tcase);
  port_watch_start();

  // Send the syndrome rounds from the whole list, pause, then the readout round
  u_source.play(tcase.lines, syndrome_rounds);
  tb_note($sformatf("syndrome rounds done, holding the readout beat for %0d cycles", LastRoundPause
          ));
  wait_cycles(LastRoundPause);
  u_source.play(tail);
  wait_cycles(u_source.pace);
  end_case();
  port_watch = 0;

  // Check the last flag rode on both beats of the last syndrome round only
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    flagged_round[basis] = -1;
    foreach (port_last_flag[basis][index]) begin
      if (!port_last_flag[basis][index]) continue;
      if (flagged_round[basis] >= 0) begin
        tb_error($sformatf(
                 "basis %0d: last flag on rounds %0d and %0d", basis, flagged_round[basis], index));
      end
      flagged_round[basis] = index;
    end
    if (flagged_round[basis] != last_round[1-code.memory_basis]) begin
      tb_error($sformatf(
               "basis %0d: last flag on round %0d, the last syndrome round is %0d",
               basis,
               flagged_round[basis],
               last_round[1-code.memory_basis]
               ));
    end
  end

  // Check every commit against the arrival of its window's last round
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    int unsigned windows = (last_round[basis] < 0) ? 0 : last_round[basis] / CommitRounds + 1;
    if (port_tlast[basis].size() != windows) begin
      tb_error($sformatf(
               "basis %0d: %0d windows left the frame stream, expected %0d",
               basis,
               port_tlast[basis].size(),
               windows
               ));
    end
    check_port_latency(basis, windows, last_round[basis], port_max);
  end

  // Check the port figure against CNT_MAX_LATENCY
  // In debug mode a window's record of up to 101 beats can leave behind one of the other basis.
  counter_max = longint'(counters[CntMaxLatency]);
  allowance   = LatencySlack + (debug ? 2 * (1 + 25 * CommitRounds) : 0);
  tb_note($sformatf(
          "largest latency %0d cycles at the ports, CNT_MAX_LATENCY %0d", port_max, counter_max));
  if (port_max < counter_max || port_max > counter_max + allowance) begin
    tb_error($sformatf(
             "CNT_MAX_LATENCY %0d, port figure %0d, allowed %0d above the counter",
             counter_max,
             port_max,
             allowance
             ));
  end
endtask

// The newest injection of a context is the first restart after its leg 0
function automatic bit first_restart(int unsigned ctx);
  int unsigned seen = 0;
  for (int index = issued.size() - 1; index >= 0; index--) begin
    if (issued[index].ctx != ctx || !issued[index].first || issued[index].kind != BeatInject)
      continue;
    seen++;
    if (seen == 1 && !issued[index].restart) return 0;
    if (seen == 2) return !issued[index].restart;
  end
  return 0;
endfunction

// R3: watermark in the first iteration of leg 1 after negative strengths
task automatic test_wm_negative(bit debug);
  kao_tb_case tcase = open_case("wm_negative");
  tb_crossing_t crossings[$];
  logic [ApbDataW-1:0] level;
  int unsigned position = 0;
  int unsigned target = 0;
  int unsigned effective = 0;
  longint unsigned accepted;
  longint unsigned next_due;
  if (tcase == null) return;
  cfg_debug = debug;
  cfg_watermark = 0;
  cfg_deadline = DeadlineLarge;
  u_source.jitter = 0;
  tb_note($sformatf("wm_negative in the %s mode, FIFO_WMARK 0", mode_name(debug)));

  // Load and start without the stream
  start_without_stream(tcase, 1);

  // After the last round of window k, wait for its leg 1 and send round 4k + 8 early. The
  // buffer of window k + 2 is still window k's, so that round stays in the FIFO and the
  // level rises above 0 in the first iteration of leg 1.
  next_due = cycle;
  while (position < tcase.lines.size()) begin
    int unsigned round_index = tcase.lines[position].round;
    while (cycle < next_due) @(posedge clk_i);
    send_round(tcase, position, accepted);
    next_due += RoundCycles;
    if (target < Bases && round_index >= WinRounds - 1 &&
        round_index % CommitRounds == CommitRounds - 1 && position < tcase.lines.size()) begin
      tb_crossing_t crossing;
      int unsigned restarts = issue_restarts[target];
      int unsigned starts;
      longint unsigned first_iteration;
      bit found = 0;
      crossing.ctx  = target;
      crossing.hold = cycle;
      tb_note($sformatf(
              "round %0d sent, holding round %0d for leg 1 in context %0d",
              round_index,
              round_index + 1,
              target
              ));
      while (cycle < crossing.hold + HoldLimit) begin
        if (issue_restarts[target] != restarts) begin
          restarts = issue_restarts[target];
          if (first_restart(target)) begin
            found = 1;
            break;
          end
        end
        @(posedge clk_i);
      end
      if (!found) begin
        tb_note("no leg 1 came, sending the round");
        continue;
      end

      // Let leg 1 issue its first iteration, then raise the level
      crossing.leg_start = cycle;
      starts = issue_iterations[target];
      while (issue_iterations[target] == starts && cycle < crossing.hold + HoldLimit)
      @(posedge clk_i);
      first_iteration = cycle;
      wait_cycles(10);
      apb_read(RegBlockBase + RegFifoLevel, level);
      if (issue_pass_cycle[target] > first_iteration || level_max(level) != 0) begin
        tb_note($sformatf("leg ended or level not 0 (0x%08h), sending the round", level));
        continue;
      end
      crossing.window_ordinal = issue_leg0[target];
      send_round(tcase, position, accepted);
      crossing.crossed = accepted;
      next_due = cycle + RoundCycles;
      apb_read(RegBlockBase + RegFifoLevel, level);
      if (level_max(level) == 0) begin
        tb_note("the held round left the FIFO at once, trying again");
      end else if (issue_pass_cycle[target] > first_iteration &&
                   issue_pass_cycle[target] < crossing.crossed) begin
        tb_note("leg 1 ended before the round arrived, trying again");
      end else begin
        tb_note($sformatf(
                "level 0x%08h from %0d, in the first iteration of leg 1 of context %0d (from %0d)",
                level,
                accepted,
                target,
                first_iteration
                ));
        crossings.push_back(crossing);
        target++;
      end
    end
  end
  tb_note(
      $sformatf(
      "stream done: %0d rounds accepted, %0d crossings made", sb.accepted_rounds, crossings.size()
      ));
  wait_cycles(RoundCycles);
  end_case();
  issue_log_on = 0;

  // Check every crossing cut leg 1 after one iteration and left the leg-0 decision committed
  if (crossings.size() != Bases) begin
    tb_error($sformatf(
             "%0d of %0d crossings in the first iteration of leg 1 made", crossings.size(), Bases
             ));
  end
  foreach (crossings[index]) begin
    bit counted;
    int unsigned ctx = crossings[index].ctx;
    int unsigned ordinal = 0;
    int k = -1;
    logic [31:0] status;
    string status_now;
    check_crossing(crossings[index], counted);
    foreach (sb.windows[ctx][position_k]) begin
      if (sb.windows[ctx][position_k].beats[0][29]) continue;
      ordinal++;
      if (ordinal == crossings[index].window_ordinal) begin
        k = position_k;
        break;
      end
    end
    if (k < 0) continue;
    status = sb.windows[ctx][k].beats[0];
    status_now = status_text(status);
    if (!status[26] || !status[27] || !counts_are(status, 2, 2)) begin
      tb_error($sformatf(
               "context %0d window %0d: expected an unconverged watermark cut after leg 0 and one iteration of leg 1, got %s",
               ctx,
               k,
               status_now
               ));
      continue;
    end
    effective++;

    // Check the committed decision is sparse, unlike the cut leg's injection
    if (debug) begin
      kao_tb_window window = sb.windows[ctx][k];
      int unsigned ones = 0;
      int unsigned rounds = 0;
      real share;
      for (int unsigned beat = 1; beat + 24 < window.beats.size(); beat += 25) begin
        for (int unsigned word = 0; word < 24; word++)
        ones += $countones(window.beats[beat+1+word]);
        rounds++;
      end
      share = real'(ones) / real'(rounds * Cols * code.lanes[ctx]);
      tb_note($sformatf(
              "context %0d window %0d: %0d committed fault bits over %0d rounds (%0.3f of the column lanes)",
              ctx,
              k,
              ones,
              rounds,
              share
              ));
      if (share > DenseShare) begin
        tb_error($sformatf(
                 "context %0d window %0d committed a dense decision (%0.3f), the cut leg's",
                 ctx,
                 k,
                 share
                 ));
      end
    end
  end
  if (effective != Bases) begin
    tb_error($sformatf("%0d of %0d crossings cut leg 1 in its first iteration", effective, Bases
             ));
  end
endtask
