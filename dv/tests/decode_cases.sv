// Decoding of the generated codes

task automatic test_decode_case(string name);
  kao_tb_case tcase = open_case(name);
  cfg_debug = 1;
  run_case(tcase);
  if (tcase != null && sb.count_windows == 0) tb_error("no window left the block");
endtask

// Decoding of the generated codes in the operating mode, frame updates only
task automatic test_decode_case_op(string name);
  kao_tb_case tcase = open_case(name);
  cfg_debug = 0;
  tb_note($sformatf("%s in the operating mode (CTRL.DEBUG clear)", name));
  run_case(tcase);
  if (tcase != null && sb.count_windows == 0) tb_error("no window left the block");
  if (tcase != null && sb.debug) tb_error("the scoreboard ran in debug mode");
endtask

task automatic test_full_size(bit debug);
  kao_tb_case tcase = open_case("full_size");
  real per_iteration;
  cfg_debug = debug;
  tb_note($sformatf("full size in the %s mode", debug ? "debug" : "operating"));
  run_case(tcase);
  if (tcase == null) return;
  if (counters[CntIterations] == 0) begin
    tb_error("full size: no iteration counted");
    return;
  end

  // Report the engine rate over both windows
  per_iteration = 2.0 * real'(counters[CntEngineActive]) / real'(counters[CntIterations]);
  tb_note($sformatf(
          "full size: %0d iterations, %0d legs, %0d engine cycles, %0d cycles running",
          counters[CntIterations],
          counters[CntLegs],
          counters[CntEngineActive],
          idle_cycle - run_cycle
          ));
  tb_note(
      $sformatf(
      "full size: %0.1f engine cycles per iteration over both windows (schedule 96)", per_iteration
      ));
endtask

task automatic test_all_zero();
  kao_tb_case tcase = open_case("all_zero");
  cfg_debug = 1;
  run_case(tcase);
  if (tcase == null) return;
  if (sb.count_skipped != sb.count_windows || sb.count_windows == 0) begin
    tb_error($sformatf(
             "all-zero syndrome: %0d of %0d windows skipped", sb.count_skipped, sb.count_windows));
  end
  if (sb.count_iterations != 0 || sb.count_legs != 0) begin
    tb_error($sformatf(
             "all-zero syndrome: %0d iterations and %0d legs", sb.count_iterations, sb.count_legs));
  end
endtask

// Swapped mixed rows, and later solutions that beat the first
task automatic test_mixed_beats_z();
  kao_tb_case tcase = open_case("mixed_beats_z");
  int unsigned layer_ends[Contexts][MaxBeats];
  int unsigned better_windows;
  int unsigned seen_windows;
  if (tcase == null) return;
  cfg_debug = 1;

  // Let every window run its legs to their natural end
  cfg_deadline = 16'hFFFF;
  issue_log_start();
  run_case(tcase);
  issue_log_on = 0;

  // Count layer lengths per context at the issue point
  layer_ends = '{default: 0};
  foreach (issued[index]) begin
    if (issued[index].kind == BeatLayer && issued[index].last) begin
      layer_ends[issued[index].ctx][issued[index].beat]++;
    end
  end
  tb_note($sformatf("layers issued: X %0d/%0d/%0d/%0d, Z %0d/%0d/%0d/%0d (1 to 4 beats)",
                    layer_ends[0][0], layer_ends[0][1], layer_ends[0][2], layer_ends[0][3],
                    layer_ends[1][0], layer_ends[1][1], layer_ends[1][2], layer_ends[1][3]));
  if (layer_ends[0][0] == 0) tb_error("no 1-beat X layer issued");
  if (layer_ends[1][1] == 0) tb_error("no 2-beat Z layer issued");
  if (layer_ends[1][3] == 0) tb_error("no 4-beat Z layer issued");

  // Check the windows in which a later leg finds a lighter solution
  better_windows = 0;
  seen_windows = 0;
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    string key;
    string listed;
    string found;
    key = (basis == 0) ? "better_x" : "better_z";
    listed = tcase.info.exists(key) ? tcase.info[key] : "none";
    found = "";
    foreach (sb.windows[basis][k]) begin
      logic [31:0] status;
      status = sb.windows[basis][k].beats[0];
      if (model.later_better(basis[0], k) <= 0) continue;
      better_windows++;
      found = (found == "") ? $sformatf("%0d", k) : $sformatf("%s,%0d", found, k);
      if (status[28:27] != 2'b00) begin
        tb_error($sformatf("basis %0d window %0d was cut before its lighter solution", basis, k));
      end
      if (!status[25]) tb_error($sformatf("basis %0d window %0d is not converged", basis, k));
      if (model.later_better_seen(basis[0], k)) seen_windows++;
      tb_note($sformatf(
              "basis %0d window %0d: %0d legs, %0d iterations, %0d later solutions lighter%s",
              basis, k, status_legs(status), status_iterations(status),
              model.later_better(basis[0], k),
              model.later_better_seen(basis[0], k) ? ", committed rounds differ" : ""));
    end
    if (found == "") found = "none";
    if (found != listed) begin
      tb_error($sformatf("basis %0d: model finds lighter later solutions in windows %s, case lists %s",
                         basis, found, listed));
    end
  end
  if (better_windows == 0) tb_error("no later solution beats the first");
  if (seen_windows == 0) tb_error("no lighter later solution changes a committed round");
endtask
