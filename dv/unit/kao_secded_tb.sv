// SECDED codec and parity unit test

module kao_secded_tb;

  localparam int unsigned SecdedRuns = 14;
  localparam int unsigned ParityRuns = 9;

  // Store widths at 1, 2, 8 and 64 lanes
  localparam int unsigned SecdedWidth[SecdedRuns] = '{
      2, 4, 6, 8, 12, 16, 32, 48, 64, 128, 256, 384, 512, 1024};
  localparam int unsigned ParityWidth[ParityRuns] = '{8, 23, 46, 64, 184, 512, 47, 376, 3008};
  localparam int unsigned ParitySegment[ParityRuns] = '{64, 64, 64, 64, 64, 64, 47, 47, 47};

  logic start;
  logic [SecdedRuns-1:0] secded_done;
  int unsigned secded_singles[SecdedRuns];
  int unsigned secded_doubles[SecdedRuns];
  int unsigned secded_errors[SecdedRuns];
  logic [ParityRuns-1:0] parity_done;
  int unsigned parity_singles[ParityRuns];
  int unsigned parity_errors[ParityRuns];
  int unsigned seed;

  for (genvar run = 0; run < SecdedRuns; run++) begin : g_secded
    kao_secded_check #(
        .DataWidth(SecdedWidth[run]),
        .Words    (SecdedWidth[run] > 64 ? 2 : 10)
    ) u_check (
        .start_i  (start),
        .done_o   (secded_done[run]),
        .singles_o(secded_singles[run]),
        .doubles_o(secded_doubles[run]),
        .errors_o (secded_errors[run])
    );
  end

  for (genvar run = 0; run < ParityRuns; run++) begin : g_parity
    kao_parity_check #(
        .DataWidth   (ParityWidth[run]),
        .SegmentWidth(ParitySegment[run]),
        .Words       (ParityWidth[run] > 64 ? 2 : 10)
    ) u_check (
        .start_i  (start),
        .done_o   (parity_done[run]),
        .singles_o(parity_singles[run]),
        .errors_o (parity_errors[run])
    );
  end

  initial begin
    int unsigned failures;
    failures = 0;
    start = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("kao_secded_tb: seed %0d", seed);

    // Run every checker and wait for all of them
    #1;
    start = 1'b1;
    wait (&secded_done && &parity_done);

    // Report every width
    for (int run = 0; run < SecdedRuns; run++) begin
      $display("kao_secded_tb: SECDED %0d bits: %0d single and %0d double flips, %0d errors",
               SecdedWidth[run], secded_singles[run], secded_doubles[run], secded_errors[run]);
      if (secded_errors[run] != 0 || secded_singles[run] == 0 || secded_doubles[run] == 0) begin
        failures++;
      end
    end
    for (int run = 0; run < ParityRuns; run++) begin
      $display("kao_secded_tb: parity %0d bits in segments of %0d: %0d single flips, %0d errors",
               ParityWidth[run], ParitySegment[run], parity_singles[run], parity_errors[run]);
      if (parity_errors[run] != 0 || parity_singles[run] == 0) begin
        failures++;
      end
    end

    if (failures != 0) begin
      $display("FAIL kao_secded_tb: %0d failing width(s)", failures);
      $fatal(1);
    end
    $display("PASS kao_secded_tb: %0d SECDED widths, %0d parity shapes", SecdedRuns, ParityRuns);
    $finish;
  end

endmodule
