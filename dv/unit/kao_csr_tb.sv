// Register block and image checker unit test

`include "kao_assert.svh"

module kao_csr_tb;
  import kao_pkg::*;

  localparam int Trials = 60;

  `include "kao_csr_env.svh"

  // Model the steering's settled report
  // The report drops in the update cycle and returns 16 to 49 cycles later, within the bound
  // of the steering walks. kao_csr_settle_tb runs the real steering.
  int unsigned settle_count;

  initial settle_count = 0;

  always @(posedge clk) begin
    if (table_update) begin
      settle_count <= $urandom_range(49, 16);
    end else if (settle_count > 0) begin
      settle_count <= settle_count - 1;
    end
  end

  assign tables_settled = !table_update && settle_count == 0;

  // Check that CFG_DONE is never set with the steering unsettled
  always @(posedge clk) begin
    if (rst_n && u_dut.cfg_done_q) begin
      check(tables_settled === 1'b1, "CFG_DONE with the steering unsettled");
    end
  end

  // Change the image in one of several ways
  task automatic mutate(int kind);
    int b = $urandom_range(1);
    int section = 3 + b * Sections;
    int n;
    int half = $urandom_range(1);
    int bit_index;
    case (kind)
      0: begin
        n = $urandom_range(2);
        bit_index = $urandom_range(47);
        image[n][bit_index] = !image[n][bit_index];
      end
      1: begin
        bit_index = $urandom_range(30);
        image[section][bit_index] = !image[section][bit_index];
      end
      2: begin
        n = section + 2 + $urandom_range(31);
        image[n][half*32+:32] = make_entry($urandom_range(1), $urandom_range(15),
                                           $urandom_range(63) % 9, $urandom_range(9));
      end
      3: begin
        int from = section + 2 + $urandom_range(31);
        int from_half = $urandom_range(1);
        n = section + 2 + $urandom_range(31);
        image[n][half*32+:32] = image[from][from_half*32+:32];
      end
      4: begin
        n = section + 2 + $urandom_range(31);
        bit_index = half * 32 + $urandom_range(21);
        image[n][bit_index] = !image[n][bit_index];
      end
      5: bus_error[$urandom_range(CrcWord)] = 1;
      default: begin
        bit_index = $urandom_range(31);
        image[CrcWord][bit_index] = !image[CrcWord][bit_index];
      end
    endcase
    if (kind < 5) seal();
  endtask

  // Registers, commands and counters
  task automatic test_registers();
    logic [31:0] value;
    bit error;
    read_ok(RegId, value);
    check(value == BlockId, "ID");
    read_ok(RegVersion, value);
    check(value == BlockVersion, "VERSION");
    read_ok(RegWatermark, value);
    check(value == 32'd48, "FIFO_WMARK reset");
    read_ok(RegDeadline, value);
    check(value == 32'd3420, "DEADLINE reset");
    read_ok(RegClkCtrl, value);
    check(value == 32'h1 && clk_gate_en && !clk_force, "CLK_CTRL reset");

    // Refuse unmapped addresses, read-only writes and IRQ_TEST reads
    apb_write(RegId, 32'h0, 4'hF, error);
    check(error, "write to ID refused");
    apb_write(12'h01C, 32'h0, 4'hF, error);
    check(error, "write to a hole refused");
    apb_read(12'h0C4, value, error);
    check(error, "read past the counters refused");
    apb_write(12'h0C4, 32'h0, 4'hF, error);
    check(error, "write past the counters refused");
    apb_read(12'h0C0, value, error);
    check(!error && value == 32'h0, "CNT_FORWARDS readable at 0x0C0");
    apb_write(12'h0C0, 32'h0, 4'hF, error);
    check(error, "CNT_FORWARDS write refused");
    apb_read(RegIrqTest, value, error);
    check(error, "IRQ_TEST read refused");
    apb_write(RegCounterBase + 12'h4, 32'h0, 4'hF, error);
    check(error, "counter write refused");
    read_ok(RegId, value);
    check(value == BlockId, "ID unchanged");

    // Honor byte strobes
    write_ok(RegDeadline, 32'h0000_1234);
    apb_write(RegDeadline, 32'h0000_5678, 4'b0010, error);
    read_ok(RegDeadline, value);
    check(value == 32'h5634 && deadline == 16'h5634, "DEADLINE byte strobe");
    write_ok(RegEscBase, 32'h1234_56FF);
    read_ok(RegEscBase, value);
    check(value == 32'h1234_5600 && esc_base == 32'h1234_5600, "ESC_RING_BASE low byte");
    write_ok(RegClkCtrl, 32'h2);
    check(!clk_gate_en && clk_force, "CLK_CTRL outputs");

    // Set, enable, clear interrupts
    write_ok(RegIrqTest, 32'h1FF);
    read_ok(RegIrqStatus, value);
    check(value == 32'h1FF, "IRQ_TEST sets every bit");
    check(!irq, "irq low while disabled");
    write_ok(RegIrqEnable, 32'h080);
    repeat (2) @(posedge clk);
    check(irq, "irq high when enabled");
    write_ok(RegIrqStatus, 32'h0FF);
    read_ok(RegIrqStatus, value);
    check(value == 32'h100, "IRQ_STATUS write one to clear");
    repeat (2) @(posedge clk);
    check(!irq, "irq low after clear");
    write_ok(RegIrqStatus, 32'h1FF);
    write_ok(RegIrqEnable, 32'h0);

    // Status inputs
    fifo_level = {7'd33, 7'd12};
    last_valid = 2'b10;
    last_round = {16'hBEEF, 16'h1234};
    read_ok(RegFifoLevel, value);
    check(value == {9'h0, 7'd33, 9'h0, 7'd12}, "FIFO_LEVEL");
    read_ok(RegLastRound, value);
    check(value == 32'hBEEF_0000, "LAST_ROUND with X not set");
  endtask

  // Access every offset that the register map leaves out
  task automatic test_unlisted_offsets();
    logic [ApbAddrW-1:0] listed[$];
    logic [ApbAddrW-1:0] readable[$];
    logic [ApbAddrW-1:0] probes[$];
    logic [31:0] recorded[$];
    logic [31:0] value;
    int unsigned nonzero;
    bit error;

    // List the registers, then the counters at 0x080 to 0x0C0
    listed = '{RegId, RegVersion, RegCtrl, RegStatus, RegCfgBase, RegCfgLen, RegCfgStatus,
               RegEscBase, RegEscSize, RegEscProd, RegEscCons, RegWatermark, RegDeadline,
               RegIrqStatus, RegIrqEnable, RegIrqTest, RegClkCtrl, RegFifoLevel, RegLastRound};
    for (int offset = 'h080; offset <= 'h0C0; offset += 4) begin
      listed.push_back(ApbAddrW'(offset));
    end

    // Probe the word holes up to 0x0FC, offsets whose counter index field
    // matches a counter, and byte offsets inside the counters
    for (int offset = 0; offset < 'h100; offset += 4) begin
      if (!(ApbAddrW'(offset) inside {listed})) probes.push_back(ApbAddrW'(offset));
    end
    probes = {probes, 12'h100, 12'h104, 12'h140, 12'h17C, 12'h880, 12'hFFC};
    probes = {probes, 12'h081, 12'h082, 12'h083, 12'h0A6, 12'h0C1, 12'h0C3};

    // Record every readable register with the counters of the run
    write_ok(RegIrqStatus, 32'h1FF);
    foreach (listed[index]) begin
      if (listed[index] != RegIrqTest) readable.push_back(listed[index]);
    end
    nonzero = 0;
    foreach (readable[index]) begin
      read_ok(readable[index], value);
      recorded.push_back(value);
      if (readable[index] >= 12'h080 && value != 0) nonzero++;
    end
    check(nonzero >= 5, $sformatf("%0d counters hold a count before the probes", nonzero));

    // Refuse a read and a write of ones at every probe
    $display("kao_csr_tb: %0d unlisted offsets", probes.size());
    foreach (probes[index]) begin
      apb_read(probes[index], value, error);
      check(error, $sformatf("read of unlisted 0x%03h refused", probes[index]));
      apb_write(probes[index], 32'hFFFF_FFFF, 4'hF, error);
      check(error, $sformatf("write of unlisted 0x%03h refused", probes[index]));
    end

    // Check that no register or counter moved
    foreach (readable[index]) begin
      read_ok(readable[index], value);
      check(value == recorded[index], $sformatf("0x%03h reads 0x%08h after the probes, 0x%08h before",
            readable[index], value, recorded[index]));
    end
  endtask

  task automatic expect_cmd_err(bit expected, string what);
    logic [31:0] value;
    read_ok(RegIrqStatus, value);
    check(value[IrqCmdErr] == expected, what);
    write_ok(RegIrqStatus, 32'h1FF);
  endtask

  task automatic test_commands();
    logic [31:0] value;
    int run_pulses = 0;
    int stop_pulses = 0;

    // Refuse RUN without an image, ignore STOP in IDLE
    write_ok(RegIrqStatus, 32'h1FF);
    write_ok(RegCtrl, 32'h2);
    expect_cmd_err(1, "RUN without CFG_VALID refused");
    write_ok(RegCtrl, 32'h4);
    expect_cmd_err(0, "STOP in IDLE ignored quietly");
    read_ok(RegStatus, value);
    check(value[1:0] == 2'(StateIdle), "still IDLE");

    // Load a good image, then refuse LOAD and RUN while LOADING
    build_image();
    load_and_check(32'h0001_0000, 32'(ImageBytes), "good image for commands");
    write_compare = 0;
    fork
      begin
        write_ok(RegCtrl, 32'h1);
        serve_fetch(32'h0001_0000, 32'(ImageBytes));
      end
      begin
        repeat (30) @(posedge clk);
        write_ok(RegCtrl, 32'h1);
        expect_cmd_err(1, "LOAD while LOADING refused");
        write_ok(RegCtrl, 32'h2);
        expect_cmd_err(1, "RUN while LOADING refused");
        write_ok(RegCtrl, 32'h4);
        expect_cmd_err(0, "STOP while LOADING ignored");
      end
    join
    do read_ok(RegCfgStatus, value); while (value[1:0] == 2'b00);
    check(value == 32'h1, "reload done");

    // Run, count, and check counters clear at RUN
    fork
      begin
        write_ok(RegCtrl, 32'h32);
      end
      begin
        for (int cycle = 0; cycle < 20; cycle++) begin
          @(posedge clk);
          run_pulses += run;
          stop_pulses += stop;
        end
      end
    join
    check(run_pulses == 1 && stop_pulses == 0, "one run pulse");
    check(running && debug_mode && nostall, "running with DEBUG and NOSTALL");
    write_ok(RegCtrl, 32'h3);
    expect_cmd_err(1, "LOAD and RUN while RUNNING refused");

    @(negedge clk);
    result = '0;
    result.iterations = 9'd7;
    result.legs = 4'd2;
    result.flags.converged = 1'b1;
    result.flags.deadline_cut = 1'b1;
    result_fire = 1'b1;
    round_done = 1'b1;
    sram_access = 6'd5;
    latency_valid = 1'b1;
    latency = 32'd90;
    @(negedge clk);
    result.flags.converged = 1'b0;
    result.flags.unconverged = 1'b1;
    latency = 32'd40;
    escalation = 1'b1;
    esc_drop = 1'b1;
    @(negedge clk);
    result_fire = 1'b0;
    round_done = 1'b0;
    sram_access = 6'd0;
    latency_valid = 1'b0;
    escalation = 1'b0;
    esc_drop = 1'b0;
    read_ok(RegCounterBase + 4 * CntRounds, value);
    check(value == 2, "CNT_ROUNDS");
    read_ok(RegCounterBase + 4 * CntWindows, value);
    check(value == 2, "CNT_WINDOWS");
    read_ok(RegCounterBase + 4 * CntConverged, value);
    check(value == 1, "CNT_CONVERGED");
    read_ok(RegCounterBase + 4 * CntUnconverged, value);
    check(value == 1, "CNT_UNCONVERGED");
    read_ok(RegCounterBase + 4 * CntIterations, value);
    check(value == 14, "CNT_ITERATIONS");
    read_ok(RegCounterBase + 4 * CntLegs, value);
    check(value == 4, "CNT_LEGS");
    read_ok(RegCounterBase + 4 * CntDeadlineCuts, value);
    check(value == 2, "CNT_DL_CUTS");
    read_ok(RegCounterBase + 4 * CntSramAccess, value);
    check(value == 10, "CNT_SRAM");
    read_ok(RegCounterBase + 4 * CntEscalations, value);
    check(value == 1, "CNT_ESCALATIONS");
    read_ok(RegCounterBase + 4 * CntEscDrops, value);
    check(value == 1, "CNT_ESC_DROPS");
    read_ok(RegCounterBase + 4 * CntMaxLatency, value);
    check(value == 90, "CNT_MAX_LATENCY");
    read_ok(12'h0C0, value);
    check(value == 1, "CNT_FORWARDS after one unconverged window");

    // Count forwards only for unconverged windows that are not final
    // Kind 5 converged in kao_sched and was flagged STORE_ERR at its commit, so it
    // counts as unconverged and forwarded.
    $display("kao_csr_tb: forward counter");
    for (int kind = 0; kind < 6; kind++) begin
      @(negedge clk);
      result = '0;
      result.flags.converged = kind inside {0, 5};
      result.flags.unconverged = kind inside {1, 3, 4};
      result.flags.skipped = kind == 2;
      result.flags.final_window = kind inside {0, 1, 2};
      result.flags.watermark_cut = kind == 4;
      result_flagged = kind == 5;
      result_fire = 1'b1;
      @(negedge clk);
      result_fire = 1'b0;
      result_flagged = 1'b0;
      result = '0;
    end
    repeat (2) @(negedge clk);
    read_ok(12'h0C0, value);
    check(value == 4, $sformatf("CNT_FORWARDS %0d, expected 4", value));
    read_ok(RegCounterBase + 4 * CntWindows, value);
    check(value == 8, "CNT_WINDOWS with the forward cases");
    read_ok(RegCounterBase + 4 * CntUnconverged, value);
    check(value == 5, "CNT_UNCONVERGED with the forward cases");
    read_ok(RegCounterBase + 4 * CntConverged, value);
    check(value == 2, "CNT_CONVERGED leaves out the flagged window");

    // Read a counter while it counts
    @(negedge clk);
    round_done = 1'b1;
    read_ok(RegCounterBase + 4 * CntRounds, value);
    @(negedge clk);
    round_done = 1'b0;
    check(value >= 2, "CNT_ROUNDS counting");

    // Rising-edge interrupts and the sticky DMA error
    write_ok(RegIrqStatus, 32'h1FF);
    @(negedge clk);
    backpressure = 1'b1;
    dma_err = 1'b1;
    @(negedge clk);
    dma_err = 1'b0;
    read_ok(RegIrqStatus, value);
    check(value[IrqBackpressure] && value[IrqDmaErr], "backpressure and DMA error interrupts");
    write_ok(RegIrqStatus, 32'h1FF);
    read_ok(RegIrqStatus, value);
    check(!value[IrqBackpressure], "backpressure level does not re-raise");
    read_ok(RegStatus, value);
    check(value[3] && value[7], "STATUS backpressure and DMA_ERR");
    backpressure = 1'b0;

    // Stop with LOAD and RUN in the same write
    drained = 1'b1;
    stop_pulses = 0;
    fork
      write_ok(RegCtrl, 32'h7);
      for (int cycle = 0; cycle < 12; cycle++) begin
        @(posedge clk);
        stop_pulses += stop;
      end
    join
    check(stop_pulses == 1, "one stop pulse");
    read_ok(RegIrqStatus, value);
    check(value[IrqCmdErr] && value[IrqDrained], "STOP taken, others refused, then DRAINED");
    read_ok(RegStatus, value);
    check(value[1:0] == 2'(StateIdle), "back to IDLE after drain");
    drained = 1'b0;

    // Refuse the offsets that the register map leaves out
    test_unlisted_offsets();

    // Run again and check counters and DMA_ERR clear
    write_ok(RegIrqStatus, 32'h1FF);
    write_ok(RegCtrl, 32'h2);
    read_ok(RegStatus, value);
    check(value[1:0] == 2'(StateRunning) && !value[7], "RUN clears DMA_ERR");
    read_ok(RegCounterBase + 4 * CntWindows, value);
    check(value == 0, "counters clear at RUN");
    read_ok(12'h0C0, value);
    check(value == 0, "CNT_FORWARDS clears at RUN");
    read_ok(RegCounterBase + 4 * CntTotal, value);
    check(value > 0 && value < 10, "CNT_CYCLES counts from RUN");
    write_ok(RegCtrl, 32'h4);
    repeat (5) @(posedge clk);
    read_ok(RegStatus, value);
    check(value[1:0] == 2'(StateDraining), "DRAINING until drained");
    drained = 1'b1;
    repeat (3) @(posedge clk);
    read_ok(RegStatus, value);
    check(value[1:0] == 2'(StateIdle), "IDLE after drained");
    drained = 1'b0;
  endtask

  initial begin
    start_bench("kao_csr_tb", $sformatf("%0d random images", Trials));

    $display("kao_csr_tb: registers");
    test_registers();
    $display("kao_csr_tb: commands and counters");
    test_commands();

    // Good images, then one change each
    $display("kao_csr_tb: good and faulty images");
    for (int trial = 0; trial < Trials; trial++) begin
      build_image();
      load_and_check(32'h2000, 32'(ImageBytes), $sformatf("image %0d", trial));
      mutate(trial % 7);
      load_and_check(32'h2000, 32'(ImageBytes), $sformatf("image %0d changed", trial));
    end

    // Directed codes
    $display("kao_csr_tb: directed checks");
    build_image();
    load_and_check(32'h2004, 32'(ImageBytes), "unaligned base");
    load_and_check(32'h2000, 32'(ImageBytes) - 8, "short length");
    build_image();
    image[0][39:32] = 8'd2;
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "wrong version");
    build_image();
    image[1][7:4] = 4'd9;
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "leg limit above 8");
    build_image();
    image[1][12] = 1'b1;
    image[1][20:16] = 5'd17;
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "normalized parameter above 16");
    build_image();
    image[1][7:4]   = 4'd8;
    image[2][47:42] = 6'd0;
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "zero cap of leg 7");
    build_image();
    image[3][14:8]  = 7'd3;
    image[3][22:16] = 7'd5;
    image[3][6:0]   = 7'd16;
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "l * m differs from Z");
    build_image();
    build_full_table(BasisZ);
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "too many entries");
    build_image();
    build_full_table(BasisX, 48);
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "exactly 48 entries");
    build_image();
    build_full_table(BasisX, 49);
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "49 entries");
    build_image();
    build_full_table(BasisX);
    for (int n = 5; n < 37; n++) image[n] = '0;
    put_entry(BasisX, 0, 0, 3, make_entry(0, 2, 1, 1));
    put_entry(BasisX, 0, 2, 6, make_entry(0, 2, 1, 1));
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "duplicate two beats apart");
    build_image();
    build_full_table(BasisX);
    for (int n = 5; n < 37; n++) image[n] = '0;
    put_entry(BasisX, 1, 0, 7, make_entry(1, 3, 1, 1));
    put_entry(BasisX, 1, 1, 0, make_entry(0, 4, 1, 1));
    put_entry(BasisX, 1, 1, 1, make_entry(0, 2, 1, 1));
    put_entry(BasisX, 1, 2, 2, make_entry(1, 3, 2, 1));
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "placement across another column");
    build_image();
    build_full_table(BasisX);
    for (int n = 5; n < 37; n++) image[n] = '0;
    put_entry(BasisX, 0, 0, 0, make_entry(0, 5, 1, 1));
    put_entry(BasisX, 0, 1, 1, make_entry(0, 5, 2, 1));
    put_entry(BasisX, 0, 2, 1, make_entry(0, 5, 3, 1));
    put_entry(BasisX, 0, 2, 0, make_entry(1, 6, 3, 1));
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "merge chain over three beats");
    build_image();
    put_entry(BasisZ, 0, 0, 4, make_entry(1, 13, 0, 0));
    put_entry(BasisZ, 0, 0, 5, make_entry(1, 3, 60, 0));
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "two faults in one word");

    for (int code = 0; code <= 13; code++) begin
      check(code_seen[code] > 0, $sformatf("reference verdict %0d exercised", code));
    end
    $display("kao_csr_tb: verdicts seen %p", code_seen);

    finish_bench("kao_csr_tb");
  end

  initial begin
    #(64'd200_000_000);
    $display("FAIL kao_csr_tb: timeout");
    $finish;
  end

endmodule
