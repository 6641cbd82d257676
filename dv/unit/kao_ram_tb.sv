// RAM wrapper unit test

module kao_ram_tb;

  localparam int unsigned SinglePortRuns = 5;
  localparam int unsigned TwoPortRuns = 11;
  localparam int unsigned Cycles = 4000;
  localparam int unsigned TimeoutCycles = 20000;

  logic clk;
  logic rst_n;
  logic [SinglePortRuns-1:0] single_done;
  int unsigned single_checks[SinglePortRuns];
  int unsigned single_errors[SinglePortRuns];
  int unsigned single_flips[SinglePortRuns];
  int unsigned single_flip_reads[SinglePortRuns];
  logic [TwoPortRuns-1:0] two_done;
  int unsigned two_checks[TwoPortRuns];
  int unsigned two_errors[TwoPortRuns];
  int unsigned two_collisions[TwoPortRuns];
  int unsigned two_copies[TwoPortRuns];
  int unsigned two_flips[TwoPortRuns];
  int unsigned two_flip_reads[TwoPortRuns];
  int unsigned seed;

  // Single-port shapes: flops, exact macro, depth and width tiling, padding
  localparam int unsigned SingleDepth[SinglePortRuns] = '{100, 64, 2048, 24, 40};
  localparam int unsigned SingleWidth[SinglePortRuns] = '{7, 256, 128, 512, 200};

  // Two-port shapes: flops, depth and width tiling, collisions allowed, each
  // with direct and with registered controls, then the shapes of both line
  // stores, and the message store and a tiled shape with buffered controls
  localparam int unsigned TwoDepth[TwoPortRuns] = '{
      40, 512, 32, 100, 40, 512, 100, 32, 32, 32, 512};
  localparam int unsigned TwoWidth[TwoPortRuns] = '{
      9, 200, 512, 70, 9, 200, 70, 1472, 4096, 3008, 200};
  localparam bit TwoCollision[TwoPortRuns] = '{0, 0, 0, 1, 0, 0, 1, 0, 0, 0, 0};
  localparam bit TwoRegister[TwoPortRuns] = '{0, 0, 0, 0, 1, 1, 1, 0, 1, 0, 0};
  localparam bit TwoBuffer[TwoPortRuns] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1};

  // Expect one control copy per group of at most 15 macro pins in the macro
  // build (90 tiles of 32x46 give 6 groups, 66 give 5, and 4 x 4 tiles of
  // 128x64 give 2), and a single copy in the flop build
`ifdef KAO_ASAP7
  localparam int unsigned TwoCopies[TwoPortRuns] = '{1, 1, 1, 1, 1, 2, 1, 1, 6, 5, 2};
`else
  localparam int unsigned TwoCopies[TwoPortRuns] = '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1};
`endif

  // Expect flips only in the flop build, which alone has the backdoor
`ifdef KAO_ASAP7
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif

  for (genvar run = 0; run < SinglePortRuns; run++) begin : g_single
    kao_ram_1rw_check #(
        .Depth (SingleDepth[run]),
        .Width (SingleWidth[run]),
        .Cycles(Cycles)
    ) u_check (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .done_o      (single_done[run]),
        .checks_o    (single_checks[run]),
        .errors_o    (single_errors[run]),
        .flips_o     (single_flips[run]),
        .flip_reads_o(single_flip_reads[run])
    );
  end

  for (genvar run = 0; run < TwoPortRuns; run++) begin : g_two
    kao_ram_1r1w_check #(
        .Depth          (TwoDepth[run]),
        .Width          (TwoWidth[run]),
        .AllowCollision (TwoCollision[run]),
        .RegisterControl(TwoRegister[run]),
        .BufferControl  (TwoBuffer[run]),
        .Cycles         (Cycles)
    ) u_check (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .done_o      (two_done[run]),
        .checks_o    (two_checks[run]),
        .errors_o    (two_errors[run]),
        .collisions_o(two_collisions[run]),
        .copies_o    (two_copies[run]),
        .flips_o     (two_flips[run]),
        .flip_reads_o(two_flip_reads[run])
    );
  end

  // Clock, first edge after reset is asserted
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  initial begin
    int unsigned failures;
    int unsigned cycles;
    failures = 0;
    cycles   = 0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
`ifdef KAO_ASAP7
    $display("kao_ram_tb: seed %0d, macro build, no flip backdoor", seed);
`else
    $display("kao_ram_tb: seed %0d, flop build, flips through the backdoor", seed);
`endif

    // Reset, then wait for every checker
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    while (!(&single_done && &two_done) && cycles < TimeoutCycles) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= TimeoutCycles) begin
      $display("FAIL kao_ram_tb: checkers did not finish in %0d cycles", TimeoutCycles);
      failures++;
    end

    // Report every shape
    for (int run = 0; run < SinglePortRuns; run++) begin
      $display("kao_ram_tb: 1rw %0dx%0d: %0d reads checked, %0d errors, %0d flips, %0d flipped reads",
               SingleDepth[run], SingleWidth[run], single_checks[run], single_errors[run],
               single_flips[run], single_flip_reads[run]);
      if (single_errors[run] != 0 || single_checks[run] < Cycles / 4) begin
        failures++;
      end
      if (!MacroBuild && single_flip_reads[run] == 0) begin
        $display("FAIL kao_ram_tb: 1rw %0dx%0d read no flipped word", SingleDepth[run],
                 SingleWidth[run]);
        failures++;
      end
    end
    for (int run = 0; run < TwoPortRuns; run++) begin
      string controls;
      controls = TwoRegister[run] ? ", registered controls" :
          TwoBuffer[run] ? ", buffered controls" : "";
      $display(
          "kao_ram_tb: 1r1w %0dx%0d%s: %0d reads checked, %0d errors, %0d collisions, %0d copies, %0d flips, %0d flipped reads",
          TwoDepth[run], TwoWidth[run], controls, two_checks[run], two_errors[run],
          two_collisions[run], two_copies[run], two_flips[run], two_flip_reads[run]);
      if (two_errors[run] != 0 || two_checks[run] < Cycles / 4) begin
        failures++;
      end
      if (!MacroBuild && two_flip_reads[run] == 0) begin
        $display("FAIL kao_ram_tb: 1r1w %0dx%0d read no flipped word", TwoDepth[run],
                 TwoWidth[run]);
        failures++;
      end
      if (TwoCollision[run] && two_collisions[run] == 0) begin
        $display("FAIL kao_ram_tb: 1r1w %0dx%0d drove no collision", TwoDepth[run], TwoWidth[run]);
        failures++;
      end
      if (two_copies[run] != TwoCopies[run]) begin
        $display("FAIL kao_ram_tb: 1r1w %0dx%0d has %0d control copies, expected %0d",
                 TwoDepth[run], TwoWidth[run], two_copies[run], TwoCopies[run]);
        failures++;
      end
    end

    if (failures != 0) begin
      $display("FAIL kao_ram_tb: %0d failing shape(s)", failures);
      $fatal(1);
    end
    $display("PASS kao_ram_tb: %0d shapes", SinglePortRuns + TwoPortRuns);
    $finish;
  end

endmodule
