// Deadline and round-number cases from the design review

localparam int unsigned CommitLimit = 4264;

// Both last windows of every basis commit within the limit after their last round
task automatic test_last_windows_deadline();
  kao_tb_case tcase = open_case("last_windows_deadline");
  longint latency;
  longint worst = 0;
  cfg_debug = 1;
  run_case(tcase);
  if (tcase == null) return;
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    for (int unsigned k = 0; k < sb.windows[basis].size(); k++) begin
      latency = sb.window_latency(basis, k);
      if (latency < 0) begin
        tb_error($sformatf("basis %0d window %0d: no arrival or commit time", basis, k));
      end else if (latency > CommitLimit) begin
        tb_error($sformatf(
                 "basis %0d window %0d committed %0d cycles after its last round, limit %0d",
                 basis,
                 k,
                 latency,
                 CommitLimit
                 ));
      end
      if (latency > worst) worst = latency;
    end
  end
  tb_note($sformatf("last windows: worst commit latency %0d cycles", worst));
endtask

// Windows released by a late STOP get their own decoding time
task automatic test_stop_flush_deadline();
  kao_tb_case tcase = open_case("stop_flush_deadline");
  logic [FrmDataW-1:0] status;
  cfg_debug = 1;
  start_case(tcase);
  if (tcase == null) return;

  // Pause for 20 us before STOP sets the last round
  wait_cycles(20 * RoundCycles);
  end_case();
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    for (int unsigned k = 1; k < sb.windows[basis].size(); k++) begin
      status = sb.windows[basis][k].beats[0];
      tb_note($sformatf(
              "basis %0d window %0d after STOP: %0d iterations, %0d legs, flags 0x%02h",
              basis,
              k,
              status[20:12],
              status[24:21],
              status[31:25]
              ));
      if (status[28] && status[20:12] <= 1) begin
        tb_error($sformatf(
                 "basis %0d window %0d was cut by its deadline after %0d iteration",
                 basis,
                 k,
                 status[20:12]
                 ));
      end
    end
  end
endtask

// Round numbers wrap modulo 65,536 in a long all-zero run
task automatic test_round_wrap();
  kao_tb_case base_case = open_case("all_zero");
  kao_tb_case tcase;
  int unsigned rounds = 65600;
  if (base_case == null) return;
  tcase = new(base_case.dir);
  tcase.image = base_case.image;
  for (int unsigned round = 0; round < rounds; round++) tcase.add_round(round, '0);
  tcase.add_readout(rounds, bit'(code.memory_basis), '0);
  u_source.pace = 12;
  u_source.jitter = 0;
  cfg_debug = 0;
  run_case(tcase);
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    if (sb.windows[basis].size() != sb.expected_windows(basis)) begin
      tb_error($sformatf(
               "basis %0d: %0d windows left the block, expected %0d",
               basis,
               sb.windows[basis].size(),
               sb.expected_windows(basis)
               ));
    end
  end
  tb_note($sformatf("round wrap: %0d rounds, last round tag %0d", rounds, RoundW'(rounds)));
endtask
