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
function automatic longint targets_block_latency(kao_tb_sb board, int unsigned basis,
                                                 int unsigned k);
  longint reference = board.deadline_reference(basis, k);
  if (k >= board.windows[basis].size() || reference < 0) return -1;
  return longint'(board.windows[basis][k].end_cycle) - reference;
endfunction

// Write the observations of one block's experiment for the scoring script
task automatic targets_write(string out_path, int unsigned errors_before, int unsigned block = 0,
                             int unsigned running = 1);
  kao_tb_window window;
  kao_tb_sb board = block_sb[block];
  logic [CounterW-1:0] values[Counters] = block_counters[block];
  longint issued = -1;
  longint last_frame = 0;
  int fd = $fopen(out_path, "w");
  if (fd == 0) begin
    tb_error($sformatf("targets: cannot write %s", out_path));
    return;
  end
`ifdef KAO_TB_ISSUED
  issued = longint'(engine_block_cycles[block]);
`endif

  // Find the last frame beat of the run, which CNT_CYCLES must reach
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    foreach (board.windows[basis][k]) begin
      window = board.windows[basis][k];
      if (longint'(window.end_cycle) - longint'(block_run_cycle[block]) > last_frame) begin
        last_frame = longint'(window.end_cycle) - longint'(block_run_cycle[block]);
      end
    end
  end
  $fdisplay(fd, "memory %0d", code.memory_basis);
  $fdisplay(fd, "blocks %0d", running);
  $fdisplay(fd, "block %0d", block);
  $fdisplay(fd, "rounds %0d", board.accepted_rounds);
  $fdisplay(fd, "stalls %0d", block_source[block].stall_cycles);
  $fdisplay(fd, "cycles %0d", block_idle_cycle[block] - block_run_cycle[block]);
  $fdisplay(fd, "issued %0d", issued);
  $fdisplay(fd, "last_frame %0d", last_frame);
  $fdisplay(fd, "counter CNT_ROUNDS %0d", values[CntRounds]);
  $fdisplay(fd, "counter CNT_WINDOWS %0d", values[CntWindows]);
  $fdisplay(fd, "counter CNT_CONVERGED %0d", values[CntConverged]);
  $fdisplay(fd, "counter CNT_UNCONVERGED %0d", values[CntUnconverged]);
  $fdisplay(fd, "counter CNT_SKIPPED %0d", values[CntSkipped]);
  $fdisplay(fd, "counter CNT_ITERATIONS %0d", values[CntIterations]);
  $fdisplay(fd, "counter CNT_LEGS %0d", values[CntLegs]);
  $fdisplay(fd, "counter CNT_WM_CUTS %0d", values[CntWatermarkCuts]);
  $fdisplay(fd, "counter CNT_DL_CUTS %0d", values[CntDeadlineCuts]);
  $fdisplay(fd, "counter CNT_BACKPRESSURE %0d", values[CntBackpressure]);
  $fdisplay(fd, "counter CNT_ENGINE_BLOCK %0d", values[CntEngineActive]);
  $fdisplay(fd, "counter CNT_CYCLES %0d", values[CntTotal]);
  $fdisplay(fd, "counter CNT_SRAM %0d", values[CntSramAccess]);
  $fdisplay(fd, "counter CNT_ESCALATIONS %0d", values[CntEscalations]);
  $fdisplay(fd, "counter CNT_ESC_DROPS %0d", values[CntEscDrops]);
  $fdisplay(fd, "counter CNT_MAX_LATENCY %0d", values[CntMaxLatency]);
  $fdisplay(fd, "counter CNT_FORWARDS %0d", values[CntForwards]);
  $fdisplay(fd, "counter CNT_CORR_LEGS %0d", values[CntCorrLegs]);
  $fdisplay(fd, "counter CNT_CORR_WINS %0d", values[CntCorrWins]);

  // Global counters, the engine over every block since the first RUN after LOAD
  $fdisplay(fd, "counter CNT_ENGINE_ACTIVE %0d", global_counters[CntEngineActive]);
  $fdisplay(fd, "counter CNT_TOTAL %0d", global_counters[CntTotal]);
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    $fdisplay(fd, "last %0d %0d", basis, board.last_round[basis]);
    for (int unsigned k = 0; k < board.windows[basis].size(); k++) begin
      window = board.windows[basis][k];
      $fdisplay(fd, "window %0d %0d %0d %0d %08h", basis, k, board.window_latency(basis, k),
                targets_block_latency(board, basis, k), window.beats[0]);
      for (int unsigned position = 1; position < window.beats.size(); position++) begin
        if (window.users[position][2:1] == FrameRound) begin
          $fdisplay(fd, "frame %0d %0d %08h", basis, k, window.beats[position]);
        end
      end
    end
  end
  $fdisplay(fd, "mismatches %0d", board.mismatches);

  // Errors are not told apart by block, so every block of the run carries them all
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

// Several blocks through streams of their own, from the folders block<b> of one experiment
task automatic targets_blocks_experiment(string dir, string out_name, int unsigned running);
  int unsigned rounds = 0;
  int unsigned errors_before = errors;
  logic [Blocks-1:0] started = '0;

  // Load each block's case, which must all hold the one image
  for (int unsigned block = 0; block < running; block++) begin
    block_case[block] = new($sformatf("%s/block%0d", dir, block));
    if (!block_case[block].load() || block_case[block].image.size() != ImageWords ||
        block_case[block].lines.size() == 0) begin
      tb_error($sformatf("targets: case %s/block%0d cannot be used", dir, block));
      return;
    end
    if (!same_words(block_case[block].image, block_case[0].image)) begin
      tb_error($sformatf("targets: %s/block%0d has an image of its own, the blocks share one",
                         dir, block));
      return;
    end
    started[block] = 1;
  end
  for (int unsigned index = 0; index < block_case[0].lines.size(); index++) begin
    rounds += block_case[0].lines[index].basis || block_case[0].lines[index].final_flag;
  end

  // Reset, load the image and set up the ring for every block
  reset_dut();
  code.parse(block_case[0].image);
  load_checked(block_case[0].image, random_image_base());
  fw_setup_globals();
  if (!ring_consumer_on && cfg_ring_consume && cfg_ring_size != 0) begin
    ring_consumer_on = 1;
    fork
      ring_consumer();
    join_none
  end

  // Run every block at the round pacing with its consumer always ready
  for (int unsigned block = 0; block < running; block++) begin
    block_source[block].pace = RoundCycles;
    block_sink[block].ready_percent = 100;
  end
  tb_note($sformatf("targets: %s, %0d blocks of %0d rounds at %0d-cycle pacing, jitter %0d", dir,
                    running, rounds, RoundCycles, u_source.jitter));
  for (int unsigned block = 0; block < running; block++) block_start(block);
  fork
    targets_progress(rounds);
  join_none
  blocks_finish(started);

  // Write the observations of each block
  for (int unsigned block = 0; block < running; block++) begin
    string out_path = $sformatf("%s/block%0d/%s", dir, block, out_name);
    targets_write(out_path, errors_before, block, running);
    tb_note($sformatf("targets: wrote %s", out_path));
  end
  tb_note($sformatf("targets: %s done, %0d errors", dir, errors - errors_before));
  $fflush;
endtask

// One experiment, or a list of them run one after the other in this simulation. With
// +target_blocks above 1 the second field of a list line is the file name of the observations
// in the folder of each block.
task automatic test_targets();
  string dir;
  string out_path;
  string list_path;
  string text;
  string dirs[$];
  string outs[$];
  int fd;
  int unsigned running = 1;

  void'($value$plusargs("target_blocks=%d", running));
  if (running < 1 || running > Blocks) begin
    tb_error($sformatf("targets: +target_blocks=%0d, this build has 1 to %0d blocks", running,
                       Blocks));
    return;
  end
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
    if (running == 1) targets_experiment(dirs[index], outs[index]);
    else targets_blocks_experiment(dirs[index], outs[index], running);
  end
endtask
