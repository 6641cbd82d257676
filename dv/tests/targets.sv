// Customer target experiments

localparam int unsigned TargetsProgressRounds = 1000;

// Print the stream position while a long experiment runs
task automatic targets_progress(int unsigned total);
  int unsigned shown = 0;
  wait (u_source.busy);
  while (u_source.busy) begin
    wait_cycles(RoundCycles);
    if (u_source.sent_rounds >= shown + TargetsProgressRounds) begin
      shown = u_source.sent_rounds - u_source.sent_rounds % TargetsProgressRounds;
      tb_note($sformatf("targets: round %0d of %0d", u_source.sent_rounds, total));

      // Flush so the runner can follow a log that is not a terminal
      $fflush;
    end
  end
endtask

// Latency from the block's own deadline reference, which for the last windows of the other
// basis is the flagged beat, or the readout beat when the stream leaves the flag clear
function automatic longint targets_block_latency(int unsigned basis, int unsigned k);
  longint reference = sb.deadline_reference(basis, k);
  if (k >= sb.windows[basis].size() || reference < 0) return -1;
  return longint'(sb.windows[basis][k].end_cycle) - reference;
endfunction

// Write the observations of one experiment for the scoring script
task automatic targets_write(string out_path, int unsigned errors_before);
  kao_tb_window window;
  int fd = $fopen(out_path, "w");
  if (fd == 0) begin
    tb_error($sformatf("targets: cannot write %s", out_path));
    return;
  end
  $fdisplay(fd, "memory %0d", code.memory_basis);
  $fdisplay(fd, "rounds %0d", sb.accepted_rounds);
  $fdisplay(fd, "stalls %0d", u_source.stall_cycles);
  $fdisplay(fd, "cycles %0d", idle_cycle - run_cycle);
  $fdisplay(fd, "counter CNT_ROUNDS %0d", counters[CntRounds]);
  $fdisplay(fd, "counter CNT_WINDOWS %0d", counters[CntWindows]);
  $fdisplay(fd, "counter CNT_CONVERGED %0d", counters[CntConverged]);
  $fdisplay(fd, "counter CNT_UNCONVERGED %0d", counters[CntUnconverged]);
  $fdisplay(fd, "counter CNT_SKIPPED %0d", counters[CntSkipped]);
  $fdisplay(fd, "counter CNT_ITERATIONS %0d", counters[CntIterations]);
  $fdisplay(fd, "counter CNT_LEGS %0d", counters[CntLegs]);
  $fdisplay(fd, "counter CNT_WM_CUTS %0d", counters[CntWatermarkCuts]);
  $fdisplay(fd, "counter CNT_DL_CUTS %0d", counters[CntDeadlineCuts]);
  $fdisplay(fd, "counter CNT_BACKPRESSURE %0d", counters[CntBackpressure]);
  $fdisplay(fd, "counter CNT_ENGINE %0d", counters[CntEngineActive]);
  $fdisplay(fd, "counter CNT_CYCLES %0d", counters[CntTotal]);
  $fdisplay(fd, "counter CNT_SRAM %0d", counters[CntSramAccess]);
  $fdisplay(fd, "counter CNT_ESCALATIONS %0d", counters[CntEscalations]);
  $fdisplay(fd, "counter CNT_ESC_DROPS %0d", counters[CntEscDrops]);
  $fdisplay(fd, "counter CNT_MAX_LATENCY %0d", counters[CntMaxLatency]);
  $fdisplay(fd, "counter CNT_FORWARDS %0d", counters[CntForwards]);
  $fdisplay(fd, "counter CNT_CORR_LEGS %0d", counters[CntCorrLegs]);
  $fdisplay(fd, "counter CNT_CORR_WINS %0d", counters[CntCorrWins]);
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    $fdisplay(fd, "last %0d %0d", basis, sb.last_round[basis]);
    for (int unsigned k = 0; k < sb.windows[basis].size(); k++) begin
      window = sb.windows[basis][k];
      $fdisplay(fd, "window %0d %0d %0d %0d %08h", basis, k, sb.window_latency(basis, k),
                targets_block_latency(basis, k), window.beats[0]);
      for (int unsigned position = 1; position < window.beats.size(); position++) begin
        if (window.users[position][2:1] == FrameRound) begin
          $fdisplay(fd, "frame %0d %0d %08h", basis, k, window.beats[position]);
        end
      end
    end
  end
  $fdisplay(fd, "mismatches %0d", sb.mismatches);
  $fdisplay(fd, "errors %0d", errors - errors_before);
  $fdisplay(fd, "end");
  $fclose(fd);
endtask

// One experiment from reset to the drain
task automatic targets_experiment(string dir, string out_path);
  kao_tb_case  tcase = new(dir);
  int unsigned rounds = 0;
  int unsigned errors_before = errors;
  if (!tcase.load() || tcase.image.size() != ImageWords || tcase.lines.size() == 0) begin
    tb_error($sformatf("targets: case %s cannot be used", dir));
    return;
  end
  foreach (tcase.lines[index]) rounds += tcase.lines[index].basis || tcase.lines[index].final_flag;

  // Run at the round pacing with the consumer always ready
  cfg_debug = 0;
  u_source.pace = RoundCycles;
  u_sink.ready_percent = 100;
  tb_note($sformatf(
          "targets: %s, %0d rounds at %0d-cycle pacing, jitter %0d",
          dir,
          rounds,
          u_source.pace,
          u_source.jitter
          ));
  fork
    targets_progress(rounds);
  join_none
  run_case(tcase);
  targets_write(out_path, errors_before);
  tb_note($sformatf("targets: wrote %s, %0d errors", out_path, errors - errors_before));
  $fflush;
endtask

// One experiment, or a list of them run one after the other in this simulation
task automatic test_targets();
  string dir;
  string out_path;
  string list_path;
  string text;
  string dirs[$];
  string outs[$];
  int fd;

  if ($value$plusargs("target_list=%s", list_path)) begin
    fd = $fopen(list_path, "r");
    if (fd == 0) begin
      tb_error($sformatf("targets: cannot read %s", list_path));
      return;
    end
    while ($fgets(
        text, fd
    ) > 0) begin
      if ($sscanf(text, "%s %s", dir, out_path) == 2) begin
        dirs.push_back(dir);
        outs.push_back(out_path);
      end
    end
    $fclose(fd);
    if (dirs.size() == 0) begin
      tb_error($sformatf("targets: %s lists no experiment", list_path));
      return;
    end
  end else begin
    if (!$value$plusargs("target_case=%s", dir)) begin
      tb_error("targets: +target_case=<folder> or +target_list=<file> is missing");
      return;
    end
    if (!$value$plusargs("target_out=%s", out_path)) begin
      tb_error("targets: +target_out=<file> is missing");
      return;
    end
    dirs.push_back(dir);
    outs.push_back(out_path);
  end

  // Run every experiment in turn
  foreach (dirs[index]) begin
    tb_note($sformatf("targets: experiment %0d of %0d", index + 1, dirs.size()));
    targets_experiment(dirs[index], outs[index]);
  end
endtask
