// Review cases checked at the beat issue point

localparam int unsigned ShortRuns = 26;

// Leg-0 injection cycles of a context, one per decoded window
function automatic void leg0_starts(int unsigned ctx, ref longint unsigned starts[$]);
  starts.delete();
  foreach (issued[index]) begin
    if (issued[index].ctx == ctx && issued[index].first && issued[index].kind == BeatInject &&
        !issued[index].restart) begin
      starts.push_back(issued[index].cycle);
    end
  end
endfunction

// Check when each decoded window started against the cycle in which its L became known
function automatic void check_window_starts(ref int unsigned early_starts);
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    longint unsigned starts[$];
    int unsigned ordinal = 0;
    int last = sb.last_round[basis];
    if (last < 0) continue;
    leg0_starts(basis, starts);
    foreach (sb.windows[basis][k]) begin
      int held = last - int'(CommitRounds * k) + 1;
      longint unsigned start;
      if (held > int'(WinRounds)) held = WinRounds;
      if (sb.windows[basis][k].beats[0][29]) continue;
      if (ordinal >= starts.size()) begin
        tb_error($sformatf("basis %0d window %0d: decoded, but no leg-0 injection issued", basis, k));
        break;
      end
      start = starts[ordinal];
      ordinal++;

      // A window of fewer than 8 rounds waits for L
      if (held < int'(WinRounds) && start <= sb.known_cycle[basis]) begin
        tb_error($sformatf(
                 "basis %0d window %0d holds %0d rounds and started at %0d, but L = %0d became known at %0d",
                 basis,
                 k,
                 held,
                 start,
                 last,
                 sb.known_cycle[basis]
                 ));
      end

      // Count 8-round windows that end at L and started before L was known
      if (held == int'(WinRounds) && int'(CommitRounds * k + WinRounds) - 1 == last) begin
        tb_note($sformatf(
                "basis %0d window %0d holds rounds %0d to %0d, started at %0d, L known at %0d",
                basis,
                k,
                CommitRounds * k,
                last,
                start,
                sb.known_cycle[basis]
                ));
        if (start < sb.known_cycle[basis]) early_starts++;
      end
    end
    if (ordinal != starts.size()) begin
      tb_error($sformatf(
               "basis %0d: %0d leg-0 injections issued for %0d decoded windows",
               basis,
               starts.size(),
               ordinal
               ));
    end
  end
endfunction

// Experiments of 1 to 13 rounds with the last-round flag clear
task automatic test_short_rounds_clear();
  int unsigned early_starts = 0;
  u_source.last_mode = LastClear;
  for (int unsigned run = 0; run < ShortRuns; run++) begin
    int unsigned total = run % 13 + 1;
    kao_tb_case tcase = open_case($sformatf(run < 13 ? "short_%0d" : "short_z_%0d", total));
    if (tcase == null) continue;
    tb_note($sformatf("short rounds, flag clear: experiment of %0d rounds, memory basis %s", total,
                      run < 13 ? "X" : "Z"));
    cfg_debug = total[0];
    issue_log_start();
    run_case(tcase);
    issue_log_on = 0;
    check_last_rounds("short rounds, flag clear", total);
    check_window_starts(early_starts);
  end

  // Check the stimulus reached the review case at least once
  tb_note($sformatf("%0d windows of 8 rounds ending at L started before L was known",
                    early_starts));
  if (early_starts == 0) begin
    tb_error("no window of 8 rounds ending at L started before the readout beat set L");
  end
endtask

// Layers of mixed lengths and restart passes between the layers of the other context
task automatic test_mixed_beats_overlap();
  kao_tb_case tcase = open_case("mixed_beats");
  int unsigned after_long[MaxBeats];
  int unsigned pass_after_layer = 0;
  int unsigned previous_length = 0;
  longint unsigned previous_end = 0;
  if (tcase == null) return;
  cfg_debug = 1;
  issue_log_start();
  run_case(tcase);
  issue_log_on = 0;
  tb_note($sformatf("mixed beats: %0d beats issued", issued.size()));

  // Count layers issued in the cycle after the last beat of a 4-beat layer, by length
  after_long = '{default: 0};
  foreach (issued[index]) begin
    int unsigned length;
    longint unsigned start;
    if (issued[index].kind != BeatLayer || !issued[index].last) continue;
    length = int'(issued[index].beat) + 1;
    start  = issued[index].cycle - issued[index].beat;
    if (previous_length == MaxBeats && start == previous_end + 1) after_long[length-1]++;
    previous_length = length;
    previous_end = issued[index].cycle;
  end
  tb_note($sformatf("layers of 1, 2, 3 and 4 beats right after a 4-beat layer: %0d %0d %0d %0d",
                    after_long[0], after_long[1], after_long[2], after_long[3]));
  if (after_long[0] + after_long[1] + after_long[2] == 0) begin
    tb_error("no shorter layer issued right after a 4-beat layer");
  end

  // Count restart injections issued right after a layer beat of the other context, which
  // then goes on with the same iteration
  foreach (issued[index]) begin
    tb_issue_t previous;
    if (index == 0 || issued[index].kind != BeatInject || !issued[index].restart) continue;
    previous = issued[index-1];
    if (previous.kind != BeatLayer || previous.ctx == issued[index].ctx ||
        previous.cycle + 1 != issued[index].cycle) begin
      continue;
    end
    for (int unsigned later = index + 1; later < issued.size(); later++) begin
      if (issued[later].ctx != previous.ctx) continue;
      if (issued[later].kind == BeatLayer && !(issued[later].first && issued[later].iter_first)) begin
        pass_after_layer++;
      end
      break;
    end
  end
  tb_note($sformatf(
          "%0d restart injection beats right after a layer beat of the other context in mid-iteration",
          pass_after_layer));
  if (pass_after_layer == 0) begin
    tb_error("no restart injection beat issued between layers of the other context's iteration");
  end
endtask

// Layers of the next iteration in flight when a window of the flip case converges
task automatic test_flip_in_flight();
  kao_tb_case tcase = open_case("flip_after_converge");
  int flip_basis;
  int flip_window;
  int flip_leg;
  int unsigned ordinal = 0;
  int unsigned leg0_seen = 0;
  int leg = -1;
  int unsigned layers_now = 0;
  int unsigned layers_full = 0;
  int unsigned beats_now = 0;
  bit in_window = 0;
  bit found = 0;
  if (tcase == null) return;
  flip_basis  = tcase.info_int("flip_basis", -1);
  flip_window = tcase.info_int("flip_window", -1);
  flip_leg    = tcase.info_int("flip_leg", -1);
  if (flip_basis < 0 || flip_window < 0 || flip_leg < 0) begin
    tb_error("the case names no flip window");
    return;
  end
  cfg_debug = 1;
  issue_log_start();
  run_case(tcase);
  issue_log_on = 0;

  // Check the window decoded and converged
  if (flip_window >= sb.windows[flip_basis].size()) begin
    tb_error($sformatf("basis %0d window %0d did not leave", flip_basis, flip_window));
    return;
  end
  if (!sb.windows[flip_basis][flip_window].beats[0][25]) begin
    tb_error($sformatf("basis %0d window %0d did not converge (%s)", flip_basis, flip_window,
                       window_text(flip_basis, flip_window)));
  end
  for (int k = 0; k < flip_window; k++) ordinal += !sb.windows[flip_basis][k].beats[0][29];

  // Walk the context's beats to the solution pass of the flip leg
  foreach (issued[index]) begin
    tb_issue_t beat_now = issued[index];
    if (beat_now.ctx != flip_basis) continue;
    if (beat_now.first && beat_now.kind == BeatInject) begin
      if (!beat_now.restart) begin
        in_window = (leg0_seen == ordinal);
        leg0_seen++;
        leg = 0;
      end else begin
        leg++;
      end
      layers_now  = 0;
      layers_full = 0;
      beats_now   = 0;
      continue;
    end
    if (!in_window || leg != flip_leg) continue;
    if (beat_now.kind == BeatLayer) begin
      if (beat_now.first && beat_now.iter_first) begin
        if (layers_now > layers_full) layers_full = layers_now;
        layers_now = 0;
        beats_now  = 0;
      end
      layers_now += beat_now.first;
      beats_now++;
    end else if (beat_now.first && beat_now.kind == BeatSolve) begin
      found = 1;
      tb_note($sformatf(
              "basis %0d window %0d leg %0d: solution pass at %0d, last iteration issued %0d of %0d layers (%0d beats) before it",
              flip_basis,
              flip_window,
              flip_leg,
              beat_now.cycle,
              layers_now,
              layers_full,
              beats_now
              ));
      break;
    end
  end
  if (!found) begin
    tb_error($sformatf("no solution pass of basis %0d window %0d leg %0d in the issue log",
                       flip_basis, flip_window, flip_leg));
  end else if (layers_full == 0 || layers_now >= layers_full) begin
    tb_error("no layer of the iteration after convergence issued ahead of the solution pass");
  end
endtask
