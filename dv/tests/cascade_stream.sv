// Runs of unconverged windows on a long stream

localparam int unsigned CascadeRunLimit = 3;

// Before the best hard decision and the residual forward, the block gave a longest run of
// 26 windows in X (windows 600 to 625, up to the end) and 363 in Z (windows 116 to 478).
task automatic test_cascade_stream();
  kao_tb_case tcase = open_case("cascade_stream", 1);
  int unsigned longest[Bases];
  int unsigned unconverged[Bases];
  int unsigned run;
  logic [31:0] status;
  if (tcase == null) return;
  cfg_debug = 0;
  tb_note("cascade stream in the operating mode (CTRL.DEBUG clear)");
  run_case(tcase);

  // Measure the longest run of unconverged windows per basis
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    longest[basis] = 0;
    unconverged[basis] = 0;
    run = 0;
    foreach (sb.windows[basis][k]) begin
      status = sb.windows[basis][k].beats[0];
      if (status[26]) begin
        run++;
        unconverged[basis]++;
        if (run > longest[basis]) longest[basis] = run;
      end else begin
        run = 0;
      end
    end
    tb_note($sformatf(
            "cascade stream: basis %0d, %0d windows, %0d unconverged, longest run %0d",
            basis,
            sb.windows[basis].size(),
            unconverged[basis],
            longest[basis]
            ));
  end

  // Check the run lengths
  if (sb.windows[0].size() == 0 || sb.windows[1].size() == 0) begin
    tb_error("cascade stream: a basis committed no window");
  end
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    if (longest[basis] > CascadeRunLimit) begin
      tb_error($sformatf(
               "cascade stream: basis %0d has a run of %0d unconverged windows, at most %0d allowed",
               basis,
               longest[basis],
               CascadeRunLimit
               ));
    end
  end
endtask
