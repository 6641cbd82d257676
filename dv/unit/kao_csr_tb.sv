// Register block and image checker unit test

`include "kao_assert.svh"

module kao_csr_tb;
  import kao_pkg::*;

  localparam int Trials = 72;
  localparam int MutateKinds = 9;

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
      6: begin
        bit_index = $urandom_range(31);
        image[CrcWord][bit_index] = !image[CrcWord][bit_index];
      end
      7: begin
        n = section + PartnerOffset;
        bit_index = $urandom_range(59);
        image[n][bit_index] = !image[n][bit_index];
      end
      default: begin
        case ($urandom_range(3))
          0: image[1][24] = !image[1][24];
          1: image[1][37:32] = $urandom_range(1) == 0 ? 6'd0 : 6'($urandom_range(63));
          2: image[2][47:0] = {8{6'(56 + $urandom_range(7))}};
          default: begin
            // Swap l and m of Z, which keeps Z and so passes the size check
            n = 3 + Sections;
            image[n][22:0] = {image[n][14:8], 1'b0, image[n][22:16], 1'b0, image[n][6:0]};
          end
        endcase
      end
    endcase
    if (kind != 5 && kind != 6) seal();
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

    // Read every counter at its reset value of zero
    for (int index = 0; index < Counters; index++) begin
      if (GlobalCounters[index]) begin
        read_ok(RegCounterBase + 12'(4 * index), value);
        check(value == 0, $sformatf("global counter %0d reset", index));
      end
      if (BlockCounters[index]) begin
        for (int block = 0; block < Blocks; block++) begin
          read_ok(bank(block, RegCounterBase) + 12'(4 * index), value);
          check(value == 0, $sformatf("block %0d counter %0d reset", block, index));
        end
      end
    end

    // Refuse unmapped addresses, read-only writes and IRQ_TEST reads
    apb_write(RegId, 32'h0, 4'hF, error);
    check(error, "write to ID refused");
    apb_write(12'h01C, 32'h0, 4'hF, error);
    check(error, "write to a hole refused");
    apb_read(bank(0, CounterEnd), value, error);
    check(error, "read past the bank counters refused");
    apb_write(bank(0, CounterEnd), 32'h0, 4'hF, error);
    check(error, "write past the bank counters refused");
    apb_read(bank(0, CntForwardsOffset), value, error);
    check(!error && value == 32'h0, "bank CNT_FORWARDS readable");
    apb_write(bank(0, CntForwardsOffset), 32'h0, 4'hF, error);
    check(error, "bank CNT_FORWARDS write refused");
    apb_read(CntForwardsOffset, value, error);
    check(error, "CNT_FORWARDS absent from the global map");
    apb_read(CntEccUncorrOffset, value, error);
    check(!error && value == 32'h0, "CNT_ECC_UNCORR readable at 0x0C8");
    apb_write(CntEccCorrOffset, 32'h0, 4'hF, error);
    check(error, "CNT_ECC_CORR write refused");
    apb_read(bank(0, CntEccCorrOffset), value, error);
    check(error, "CNT_ECC_CORR absent from the bank");
    apb_read(bank(0, CntCorrLegsOffset), value, error);
    check(!error && value == 32'h0, "bank CNT_CORR_LEGS readable");
    apb_read(bank(0, CntCorrWinsOffset), value, error);
    check(!error && value == 32'h0, "bank CNT_CORR_WINS readable");
    apb_write(bank(0, CntCorrWinsOffset), 32'h0, 4'hF, error);
    check(error, "bank CNT_CORR_WINS write refused");
    apb_read(EccLogOffset, value, error);
    check(!error && value == 32'h0, "ECC_LOG empty after reset");
    apb_read(RegIrqTest, value, error);
    check(error, "IRQ_TEST read refused");
    apb_read(bank(0, BankIrqTest), value, error);
    check(error, "bank IRQ_TEST read refused");
    apb_write(bank(0, RegCounterBase + 12'h4), 32'h0, 4'hF, error);
    check(error, "counter write refused");
    apb_read(bank(Blocks, BankStatus), value, error);
    check(error, "bank of a block that does not exist refused");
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
    write_ok(RegIrqTest, 32'hFFFF_FFFF);
    read_ok(RegIrqStatus, value);
    check(value == IrqAll, $sformatf("IRQ_TEST sets every bit, IRQ_STATUS 0x%08h", value));
    check(!irq, "irq low while disabled");
    write_ok(RegIrqEnable, 32'h020);
    repeat (2) @(posedge clk);
    check(irq, "irq high when enabled");
    write_ok(RegIrqStatus, 32'h0FF);
    read_ok(RegIrqStatus, value);
    check(value == (IrqAll & ~32'h0FF), $sformatf("IRQ_STATUS write one to clear, 0x%08h", value));
    repeat (2) @(posedge clk);
    check(!irq, "irq low after clear");
    write_ok(RegIrqStatus, IrqAll);
    write_ok(RegIrqEnable, 32'h0);

    // Status inputs
    fifo_level[0] = {7'd33, 7'd12};
    last_valid[0] = 2'b10;
    last_round[0] = {16'hBEEF, 16'h1234};
    read_ok(bank(0, BankFifoLevel), value);
    check(value == {9'h0, 7'd33, 9'h0, 7'd12}, "FIFO_LEVEL");
    read_ok(bank(0, BankLastRound), value);
    check(value == 32'hBEEF_0000, "LAST_ROUND with X not set");
    apb_read(RegFifoLevel, value, error);
    check(error, "FIFO_LEVEL absent from the global map");
    apb_read(RegLastRound, value, error);
    check(error, "LAST_ROUND absent from the global map");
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

    // List the global registers and counters, then the registers and counters of bank 0
    listed = '{RegId, RegVersion, RegCtrl, RegStatus, RegCfgBase, RegCfgLen, RegCfgStatus,
               RegEscBase, RegEscSize, RegEscProd, RegEscCons, RegWatermark, RegDeadline,
               RegIrqStatus, RegIrqEnable, RegIrqTest, RegClkCtrl, EccLogOffset, CntEngineOffset,
               CntCyclesOffset, CntEccCorrOffset, CntEccUncorrOffset};
    listed = {listed, bank(0, BankCtrl), bank(0, BankStatus), bank(0, BankIrqStatus),
              bank(0, BankIrqEnable), bank(0, BankIrqTest), bank(0, BankFifoLevel),
              bank(0, BankLastRound)};
    for (int offset = 'h080; offset < CounterEnd; offset += 4) begin
      if (offset != CntEccCorrOffset && offset != CntEccUncorrOffset) begin
        listed.push_back(bank(0, ApbAddrW'(offset)));
      end
    end

    // Probe the word holes of the global map and bank 0, byte offsets inside the
    // counters, the first bank past the last block and the top of the space
    for (int offset = 0; offset < 'h200; offset += 4) begin
      if (!(ApbAddrW'(offset) inside {listed})) probes.push_back(ApbAddrW'(offset));
    end
    probes = {probes, bank(Blocks, BankCtrl), bank(Blocks, 12'h080), 12'h880, 12'hFFC};
    probes = {probes, 12'h081, 12'h0AA, 12'h0C7, bank(0, 12'h081), bank(0, 12'h0A6),
              bank(0, 12'h0C3)};

    // Record every readable register with the counters of the run
    write_ok(RegIrqStatus, IrqAll);
    foreach (listed[index]) begin
      if (listed[index] != RegIrqTest && listed[index] != bank(0, BankIrqTest)) begin
        readable.push_back(listed[index]);
      end
    end
    nonzero = 0;
    foreach (readable[index]) begin
      read_ok(readable[index], value);
      recorded.push_back(value);
      if (readable[index][7] && value != 0) nonzero++;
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

  // Check CMD_ERR of the global map (LOAD) or of bank 0 (RUN, STOP) and clear both
  task automatic expect_cmd_err(bit expected, string what, bit global_cause = 0);
    logic [31:0] value;
    logic [31:0] block_value;
    read_ok(RegIrqStatus, value);
    read_ok(bank(0, BankIrqStatus), block_value);
    if (global_cause) begin
      check(value[IrqCmdErr] == expected && !block_value[IrqCmdErr], what);
    end else begin
      check(block_value[IrqCmdErr] == expected && !value[IrqCmdErr], what);
    end
    write_ok(RegIrqStatus, IrqAll);
    write_ok(bank(0, BankIrqStatus), IrqBlockAll);
  endtask

  task automatic test_commands();
    logic [31:0] value;
    int run_pulses = 0;
    int stop_pulses = 0;
    int legs_expected = 0;
    int wins_expected = 0;
    int windows_expected = 0;

    // Refuse RUN without an image, ignore STOP in IDLE
    write_ok(RegIrqStatus, IrqAll);
    write_ok(bank(0, BankCtrl), 32'h2);
    expect_cmd_err(1, "RUN without CFG_VALID refused");
    write_ok(bank(0, BankCtrl), 32'h4);
    expect_cmd_err(0, "STOP in IDLE ignored quietly");
    read_ok(bank(0, BankStatus), value);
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
        expect_cmd_err(1, "LOAD while LOADING refused", 1);
        read_ok(RegStatus, value);
        check(value[1:0] == 2'(StateLoading), "global STATUS LOADING");
        write_ok(bank(0, BankCtrl), 32'h2);
        expect_cmd_err(1, "RUN while LOADING refused");
        write_ok(bank(0, BankCtrl), 32'h4);
        expect_cmd_err(0, "STOP while LOADING ignored");
      end
    join
    do read_ok(RegCfgStatus, value); while (value[1:0] == 2'b00);
    check(value == 32'h1, "reload done");

    // Run, count, and check counters clear at RUN
    fork
      begin
        write_ok(bank(0, BankCtrl), 32'h32);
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
    check(running[0] && active[0] && debug_mode[0] && nostall[0],
          "running with DEBUG and NOSTALL");
    write_ok(RegCtrl, 32'h1);
    expect_cmd_err(1, "LOAD while RUNNING refused", 1);
    write_ok(bank(0, BankCtrl), 32'h3);
    expect_cmd_err(1, "RUN while RUNNING refused");

    @(negedge clk);
    result = '0;
    result.iterations = 9'd7;
    result.legs = 4'd2;
    result.flags.converged = 1'b1;
    result.flags.deadline_cut = 1'b1;
    result_fire = 1'b1;
    round_done = 1'b1;
    sram_access[0] = 7'd5;
    latency_valid = 1'b1;
    latency[0] = 32'd90;
    @(negedge clk);
    result.flags.converged = 1'b0;
    result.flags.unconverged = 1'b1;
    latency[0] = 32'd40;
    escalation = 1'b1;
    esc_drop = 1'b1;
    @(negedge clk);
    result_fire = 1'b0;
    round_done = 1'b0;
    sram_access[0] = 7'd0;
    latency_valid = 1'b0;
    escalation = 1'b0;
    esc_drop = 1'b0;
    read_ok(bank(0, RegCounterBase) + 4 * CntRounds, value);
    check(value == 2, "CNT_ROUNDS");
    read_ok(bank(0, RegCounterBase) + 4 * CntWindows, value);
    check(value == 2, "CNT_WINDOWS");
    read_ok(bank(0, RegCounterBase) + 4 * CntConverged, value);
    check(value == 1, "CNT_CONVERGED");
    read_ok(bank(0, RegCounterBase) + 4 * CntUnconverged, value);
    check(value == 1, "CNT_UNCONVERGED");
    read_ok(bank(0, RegCounterBase) + 4 * CntIterations, value);
    check(value == 14, "CNT_ITERATIONS");
    read_ok(bank(0, RegCounterBase) + 4 * CntLegs, value);
    check(value == 4, "CNT_LEGS");
    read_ok(bank(0, RegCounterBase) + 4 * CntDeadlineCuts, value);
    check(value == 2, "CNT_DL_CUTS");
    read_ok(bank(0, RegCounterBase) + 4 * CntSramAccess, value);
    check(value == 10, "CNT_SRAM");
    read_ok(bank(0, RegCounterBase) + 4 * CntEscalations, value);
    check(value == 1, "CNT_ESCALATIONS");
    read_ok(bank(0, RegCounterBase) + 4 * CntEscDrops, value);
    check(value == 1, "CNT_ESC_DROPS");
    read_ok(bank(0, RegCounterBase) + 4 * CntMaxLatency, value);
    check(value == 90, "CNT_MAX_LATENCY");
    read_ok(bank(0, CntForwardsOffset), value);
    check(value == 1, "CNT_FORWARDS after one unconverged window");

    // Count phase-2 legs from their pulses and correlated windows at the result
    $display("kao_csr_tb: correlated counters");
    for (int cycle = 0; cycle < 40; cycle++) begin
      @(negedge clk);
      corr_leg = cycle % 3 == 1 || cycle % 7 == 0;
      result = '0;
      result.correlated = cycle % 5 != 4;
      result.flags.converged = 1'b1;
      result_fire = cycle % 4 == 0;
      corr_win = result_fire && result.correlated;
      legs_expected += int'(corr_leg);
      wins_expected += int'(result_fire && result.correlated);
      windows_expected += int'(result_fire);
    end
    @(negedge clk);
    corr_leg = 1'b0;
    corr_win = 1'b0;
    result_fire = 1'b0;
    result = '0;
    read_ok(bank(0, CntCorrLegsOffset), value);
    check(value == 32'(legs_expected), $sformatf("CNT_CORR_LEGS %0d, expected %0d", value,
          legs_expected));
    read_ok(bank(0, CntCorrWinsOffset), value);
    check(value == 32'(wins_expected) && wins_expected < windows_expected, $sformatf(
          "CNT_CORR_WINS %0d, expected %0d", value, wins_expected));
    read_ok(bank(0, RegCounterBase) + 4 * CntWindows, value);
    check(value == 32'(2 + windows_expected), "CNT_WINDOWS with the correlated windows");
    read_ok(bank(0, RegCounterBase) + 4 * CntLegs, value);
    check(value == 4, "CNT_LEGS left to the scheduler's leg count");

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
    read_ok(bank(0, CntForwardsOffset), value);
    check(value == 4, $sformatf("CNT_FORWARDS %0d, expected 4", value));
    read_ok(bank(0, RegCounterBase) + 4 * CntWindows, value);
    check(value == 32'(8 + windows_expected), "CNT_WINDOWS with the forward cases");
    read_ok(bank(0, RegCounterBase) + 4 * CntUnconverged, value);
    check(value == 5, "CNT_UNCONVERGED with the forward cases");
    read_ok(bank(0, RegCounterBase) + 4 * CntConverged, value);
    check(value == 32'(2 + windows_expected), "CNT_CONVERGED leaves out the flagged window");

    // Read a counter while it counts
    @(negedge clk);
    round_done = 1'b1;
    read_ok(bank(0, RegCounterBase) + 4 * CntRounds, value);
    @(negedge clk);
    round_done = 1'b0;
    check(value >= 2, "CNT_ROUNDS counting");

    // Rising-edge interrupts and the sticky DMA error
    write_ok(RegIrqStatus, IrqAll);
    write_ok(bank(0, BankIrqStatus), IrqBlockAll);
    @(negedge clk);
    backpressure = 1'b1;
    dma_err = 1'b1;
    @(negedge clk);
    dma_err = 1'b0;
    read_ok(RegIrqStatus, value);
    check(value[IrqDmaErr] && !value[IrqBackpressure], "DMA error interrupt in the global map");
    read_ok(bank(0, BankIrqStatus), value);
    check(value[IrqBackpressure] && !value[IrqDmaErr], "backpressure interrupt in the bank");
    write_ok(RegIrqStatus, IrqAll);
    write_ok(bank(0, BankIrqStatus), IrqBlockAll);
    read_ok(bank(0, BankIrqStatus), value);
    check(!value[IrqBackpressure], "backpressure level does not re-raise");
    read_ok(bank(0, BankStatus), value);
    check(value[3], "bank STATUS backpressure");
    read_ok(RegStatus, value);
    check(value[7] && value[1:0] == 2'(StateRunning), "global STATUS DMA_ERR and RUNNING");
    backpressure = 1'b0;

    // Stop with RUN in the same write
    drained = 1'b1;
    stop_pulses = 0;
    fork
      write_ok(bank(0, BankCtrl), 32'h7);
      for (int cycle = 0; cycle < 12; cycle++) begin
        @(posedge clk);
        stop_pulses += stop;
      end
    join
    check(stop_pulses == 1, "one stop pulse");
    read_ok(bank(0, BankIrqStatus), value);
    check(value[IrqCmdErr] && value[IrqDrained], "STOP taken, RUN refused, then DRAINED");
    read_ok(bank(0, BankStatus), value);
    check(value[1:0] == 2'(StateIdle) && value[9], "back to IDLE after drain, DRAINED");
    drained = 1'b0;

    // Refuse the offsets that the register map leaves out
    test_unlisted_offsets();

    // Run again and check the counters clear and DMA_ERR stays until LOAD
    write_ok(RegIrqStatus, IrqAll);
    write_ok(bank(0, BankCtrl), 32'h2);
    read_ok(bank(0, BankStatus), value);
    check(value[1:0] == 2'(StateRunning), "RUNNING again");
    read_ok(RegStatus, value);
    check(value[7], "RUN leaves DMA_ERR");
    read_ok(bank(0, RegCounterBase) + 4 * CntWindows, value);
    check(value == 0, "counters clear at RUN");
    read_ok(bank(0, CntForwardsOffset), value);
    check(value == 0, "CNT_FORWARDS clears at RUN");
    read_ok(bank(0, RegCounterBase) + 4 * CntTotal, value);
    check(value > 0 && value < 10, "CNT_CYCLES counts from RUN");
    read_ok(bank(0, CntCorrLegsOffset), value);
    check(value == 0, "CNT_CORR_LEGS clears at RUN");
    read_ok(bank(0, CntCorrWinsOffset), value);
    check(value == 0, "CNT_CORR_WINS clears at RUN");
    write_ok(bank(0, BankCtrl), 32'h4);
    repeat (5) @(posedge clk);
    read_ok(bank(0, BankStatus), value);
    check(value[1:0] == 2'(StateDraining) && !value[9], "DRAINING until drained");
    drained = 1'b1;
    repeat (3) @(posedge clk);
    read_ok(bank(0, BankStatus), value);
    check(value[1:0] == 2'(StateIdle), "IDLE after drained");
    drained = 1'b0;
    build_image();
    load_and_check(32'h0001_0000, 32'(ImageBytes), "LOAD clears DMA_ERR");
    read_ok(RegStatus, value);
    check(!value[7], "DMA_ERR clear after LOAD");
  endtask

  // Store error rules, kept apart from the design
  int unsigned ecc_corr_expected;
  int unsigned ecc_uncorr_expected;
  bit log_valid_expected;
  bit log_uncorr_expected;
  int unsigned log_store_expected;
  int unsigned log_addr_expected;
  int unsigned log_ctx_expected;
  bit irq_corr_expected;
  bit irq_store_expected;
  int unsigned rule_seen[6];

  localparam int RuleFirstCorrected = 0;
  localparam int RuleFirstUncorr = 1;
  localparam int RuleReplaced = 2;
  localparam int RuleKeptUncorr = 3;
  localparam int RuleKeptCorrected = 4;
  localparam int RulePriority = 5;

  function automatic ecc_report_t make_report(int corrected, int uncorrectable, int store,
                                              int addr);
    ecc_report_t report = '0;
    if (corrected == 0 && uncorrectable == 0) return report;
    report.corrected = EccCountW'(corrected);
    report.uncorrectable = EccCountW'(uncorrectable);
    report.store = store_e'(store);
    report.addr = EccAddrW'(addr);
    report.ctx = CtxFieldW'($urandom_range(Contexts - 1));
    return report;
  endfunction

  // Draw one cycle of reports, most units quiet, counts up to the field maximum
  function automatic void random_reports(output ecc_report_t [EccUnits-1:0] reports);
    for (int unit = 0; unit < EccUnits; unit++) begin
      int corrected = 0;
      int uncorrectable = 0;
      case ($urandom_range(9))
        0, 1: corrected = $urandom_range(3) == 0 ? 31 : $urandom_range(1, 3);
        2: uncorrectable = $urandom_range(1, 2);
        3: begin
          corrected = $urandom_range(1, 31);
          uncorrectable = $urandom_range(1, 31);
        end
        default: ;
      endcase
      reports[unit] = make_report(corrected, uncorrectable, $urandom_range(9),
                                  $urandom_range(4095));
    end
  endfunction

  // Apply one cycle of reports to the expected counters, log and interrupts
  function automatic void ecc_rule(ecc_report_t [EccUnits-1:0] reports);
    int pick = -1;
    int uncorrectable_units = 0;
    for (int unit = 0; unit < EccUnits; unit++) begin
      ecc_corr_expected += int'(reports[unit].corrected);
      ecc_uncorr_expected += int'(reports[unit].uncorrectable);
      if (reports[unit].corrected != 0) irq_corr_expected = 1'b1;
      if (reports[unit].uncorrectable != 0) irq_store_expected = 1'b1;
    end
    for (int unit = EccUnits - 1; unit >= 0; unit--) begin
      if (reports[unit].corrected != 0) pick = unit;
    end
    for (int unit = EccUnits - 1; unit >= 0; unit--) begin
      if (reports[unit].uncorrectable != 0) begin
        pick = unit;
        uncorrectable_units++;
      end
    end
    if (pick < 0) return;
    if (uncorrectable_units > 1 || (uncorrectable_units == 1 && reports[0].corrected != 0 &&
                                    reports[0].uncorrectable == 0)) begin
      rule_seen[RulePriority]++;
    end
    if (!log_valid_expected) begin
      rule_seen[uncorrectable_units > 0 ? RuleFirstUncorr : RuleFirstCorrected]++;
    end else if (uncorrectable_units > 0 && !log_uncorr_expected) begin
      rule_seen[RuleReplaced]++;
    end else begin
      rule_seen[log_uncorr_expected ? RuleKeptUncorr : RuleKeptCorrected]++;
      return;
    end
    log_valid_expected = 1'b1;
    log_uncorr_expected = uncorrectable_units > 0;
    log_store_expected = int'(reports[pick].store);
    log_addr_expected = int'(reports[pick].addr);
    log_ctx_expected = int'(reports[pick].ctx);
  endfunction

  function automatic void ecc_rule_clear();
    log_valid_expected = 1'b0;
    log_uncorr_expected = 1'b0;
    log_store_expected = 0;
    log_addr_expected = 0;
    log_ctx_expected = 0;
  endfunction

  // Present reports for one cycle each, then let the last one reach the registers
  task automatic drive_reports(ecc_report_t [EccUnits-1:0] reports[$]);
    foreach (reports[index]) begin
      @(negedge clk);
      ecc = reports[index];
      ecc_rule(reports[index]);
    end
    @(negedge clk);
    ecc = '0;
    repeat (3) @(negedge clk);
  endtask

  task automatic drive_random(int cycles);
    ecc_report_t [EccUnits-1:0] reports[$];
    for (int cycle = 0; cycle < cycles; cycle++) begin
      ecc_report_t [EccUnits-1:0] one;
      if ($urandom_range(2) == 0) begin
        one = '0;
      end else begin
        random_reports(one);
      end
      reports.push_back(one);
    end
    drive_reports(reports);
  endtask

  // Compare the counters, the log and the two interrupt bits with the rules
  task automatic check_ecc(string name);
    logic [31:0] value;
    logic [31:0] log_expected;
    read_ok(CntEccCorrOffset, value);
    check(value == ecc_corr_expected, $sformatf("%s: CNT_ECC_CORR %0d, expected %0d", name, value,
          ecc_corr_expected));
    read_ok(CntEccUncorrOffset, value);
    check(value == ecc_uncorr_expected, $sformatf("%s: CNT_ECC_UNCORR %0d, expected %0d", name,
          value, ecc_uncorr_expected));
    log_expected = '0;
    if (log_valid_expected) begin
      log_expected[0] = 1'b1;
      log_expected[1] = log_uncorr_expected;
      log_expected[7:4] = 4'(log_store_expected);
      log_expected[27:16] = 12'(log_addr_expected);
      log_expected[30:28] = 3'(log_ctx_expected);
    end
    read_ok(EccLogOffset, value);
    check(value == log_expected, $sformatf("%s: ECC_LOG 0x%08h, expected 0x%08h", name, value,
          log_expected));
    read_ok(RegIrqStatus, value);
    check(value[IrqEccCorrBit] == irq_corr_expected && value[IrqStoreErrBit] == irq_store_expected,
          $sformatf("%s: IRQ_STATUS 0x%08h, expected ECC_CORR %0d STORE_ERR %0d", name, value,
          irq_corr_expected, irq_store_expected));
    write_ok(RegIrqStatus, (32'h1 << IrqEccCorrBit) | (32'h1 << IrqStoreErrBit));
    irq_corr_expected = 1'b0;
    irq_store_expected = 1'b0;
  endtask

  task automatic clear_log();
    write_ok(EccLogOffset, 32'h1);
    ecc_rule_clear();
  endtask

  // Counters, error log and interrupts of the store read checks
  task automatic test_ecc();
    ecc_report_t [EccUnits-1:0] reports[$];
    ecc_report_t [EccUnits-1:0] one;
    logic [31:0] value;
    int run_pulses = 0;
    ecc_corr_expected = 0;
    ecc_uncorr_expected = 0;
    irq_corr_expected = 1'b0;
    irq_store_expected = 1'b0;
    foreach (rule_seen[rule]) rule_seen[rule] = 0;
    ecc_rule_clear();
    write_ok(RegIrqStatus, IrqAll);
    check_ecc("no error yet");

    // Keep the first corrected error until an uncorrectable one replaces it
    one = '0;
    one[2] = make_report(1, 0, 6, 'h123);
    reports.delete();
    reports.push_back(one);
    one = '0;
    one[0] = make_report(2, 0, 0, 'h045);
    reports.push_back(one);
    drive_reports(reports);
    check_ecc("first corrected error held");
    one = '0;
    one[0] = make_report(1, 0, 0, 'h001);
    one[3] = make_report(0, 1, 3, 'hABC);
    reports.delete();
    reports.push_back(one);
    one = '0;
    one[1] = make_report(0, 2, 7, 'h800);
    reports.push_back(one);
    drive_reports(reports);
    check_ecc("uncorrectable error replaces the corrected one and is held");

    // Clear with a write of 1 to VALID, and ignore a write of 0
    clear_log();
    check_ecc("log cleared");
    one = '0;
    one[4] = make_report(0, 3, 5, 'h7FF);
    one[2] = make_report(4, 1, 9, 'h00F);
    reports.delete();
    reports.push_back(one);
    drive_reports(reports);
    check_ecc("lowest unit wins");
    write_ok(EccLogOffset, 32'hFFFF_FFFE);
    check_ecc("write of 0 to VALID keeps the log");

    // Take an error that arrives with the clearing write, after the clear
    one = '0;
    one[1] = make_report(5, 0, 8, 'h456);
    fork
      write_ok(EccLogOffset, 32'h1);
      begin
        @(negedge clk);
        ecc = one;
        @(negedge clk);
        ecc = '0;
      end
    join
    ecc_rule_clear();
    ecc_rule(one);
    repeat (3) @(negedge clk);
    check_ecc("error in the cycle of the clear is logged");

    // Sum all five units at the field maximum in one cycle
    one = '0;
    for (int unit = 0; unit < EccUnits; unit++) one[unit] = make_report(31, 31, unit, unit);
    reports.delete();
    reports.push_back(one);
    drive_reports(reports);
    check_ecc("five full reports in one cycle");

    // Draw reports at random, clearing the log between some bursts
    for (int burst = 0; burst < 12; burst++) begin
      if ($urandom_range(1) == 0) clear_log();
      drive_random($urandom_range(1, 40));
      check_ecc($sformatf("random burst %0d", burst));
    end
    foreach (rule_seen[rule]) begin
      check(rule_seen[rule] > 0, $sformatf("store error rule %0d exercised", rule));
    end
    $display("kao_csr_tb: store error rules seen %p", rule_seen);

    // Count and log while LOADING, and keep the counts through LOAD
    clear_log();
    build_image();
    fork
      load_and_check(32'h2000, 32'(ImageBytes), "image loaded under store errors");
      begin
        while (!fetch_busy) @(negedge clk);
        drive_random(30);
      end
    join
    check_ecc("errors while loading");

    // Keep the counters and the log through RUN
    fork
      write_ok(bank(0, BankCtrl), 32'h2);
      for (int cycle = 0; cycle < 8; cycle++) begin
        @(posedge clk);
        run_pulses += run;
      end
    join
    check(run_pulses == 1 && running[0], "RUN taken for the store error counters");
    check_ecc("RUN keeps the counters and the log");
    drive_random(25);
    check_ecc("errors while running");
    write_ok(bank(0, BankCtrl), 32'h4);
    drained = 1'b1;
    repeat (3) @(posedge clk);
    read_ok(bank(0, BankStatus), value);
    check(value[1:0] == 2'(StateIdle), "IDLE after the store error run");
    drained = 1'b0;
    drive_random(25);
    check_ecc("errors while idle");

    // Raise irq from each new bit alone, by a report and by IRQ_TEST
    for (int source = 0; source < 2; source++) begin
      int bit_index = source == 0 ? IrqEccCorrBit : IrqStoreErrBit;
      write_ok(RegIrqStatus, IrqAll);
      write_ok(RegIrqEnable, 32'h1 << bit_index);
      repeat (2) @(posedge clk);
      check(!irq, $sformatf("irq low before IRQ bit %0d is set", bit_index));
      write_ok(RegIrqTest, 32'h1 << bit_index);
      read_ok(RegIrqStatus, value);
      check(value == (32'h1 << bit_index), $sformatf("IRQ_TEST sets bit %0d alone", bit_index));
      repeat (2) @(posedge clk);
      check(irq, $sformatf("irq high from IRQ_TEST bit %0d", bit_index));
      write_ok(RegIrqStatus, 32'h1 << bit_index);
      repeat (2) @(posedge clk);
      check(!irq, $sformatf("irq low after bit %0d is cleared", bit_index));
      one = '0;
      one[3] = source == 0 ? make_report(1, 0, 1, 'h010) : make_report(0, 1, 2, 'h020);
      reports.delete();
      reports.push_back(one);
      drive_reports(reports);
      repeat (2) @(posedge clk);
      check(irq, $sformatf("irq high from a report on bit %0d", bit_index));
      read_ok(RegIrqStatus, value);
      check(value == (32'h1 << bit_index), $sformatf(
            "report sets IRQ bit %0d alone, IRQ_STATUS 0x%08h", bit_index, value));
      check_ecc($sformatf("interrupt source %0d", source));
    end
    write_ok(RegIrqEnable, 32'h0);
    write_ok(RegIrqStatus, IrqAll);
  endtask

  // Block counters kept by the testbench, cleared at each block's RUN pulse
  longint unsigned block_expected[Blocks][Counters];
  longint unsigned global_cycles;
  longint unsigned global_engine;
  bit global_fresh;
  int unsigned run_seen[Blocks];
  int unsigned ring_clears;
  int unsigned fetch_starts;

  always @(posedge clk) begin
    if (rst_n) begin
      if (global_fresh && run != '0) begin
        global_cycles = 0;
        global_engine = 0;
        global_fresh  = 0;
      end else if (running != '0) begin
        global_cycles++;
      end
      for (int b = 0; b < Blocks; b++) begin
        if (run[b]) begin
          run_seen[b]++;
          for (int slot = 0; slot < Counters; slot++) block_expected[b][slot] = 0;
        end else if (running[b]) begin
          block_expected[b][CntTotal]++;
        end
      end
      ring_clears += int'(ring_clear);
      fetch_starts += int'(fetch_start);
    end
  end

  // Drive random events for the blocks in a mask, and count them
  task automatic drive_block_events(logic [Blocks-1:0] mask, int cycles);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      result_fire = 1'b0;
      result = '0;
      engine_active = $urandom_range(1);
      if (engine_active && running != '0) global_engine++;
      for (int b = 0; b < Blocks; b++) begin
        if (!mask[b]) continue;
        round_done[b] = $urandom_range(3) == 0;
        issue_block[b] = $urandom_range(1);
        backpressure[b] = $urandom_range(4) == 0;
        sram_access[b] = 7'($urandom_range(100));
        escalation[b] = $urandom_range(7) == 0;
        esc_drop[b] = $urandom_range(9) == 0;
        corr_leg[b] = $urandom_range(5) == 0;
        corr_win[b] = $urandom_range(6) == 0;
        latency_valid[b] = $urandom_range(3) == 0;
        latency[b] = $urandom_range(5000);
        block_expected[b][CntRounds] += longint'(round_done[b]);
        block_expected[b][CntEngineActive] += longint'(issue_block[b]);
        block_expected[b][CntBackpressure] += longint'(backpressure[b]);
        block_expected[b][CntSramAccess] += longint'(sram_access[b]);
        block_expected[b][CntEscalations] += longint'(escalation[b]);
        block_expected[b][CntEscDrops] += longint'(esc_drop[b]);
        block_expected[b][CntCorrLegs] += longint'(corr_leg[b]);
        block_expected[b][CntCorrWins] += longint'(corr_win[b]);
        if (latency_valid[b] && longint'(latency[b]) > block_expected[b][CntMaxLatency]) begin
          block_expected[b][CntMaxLatency] = longint'(latency[b]);
        end
      end

      // Put one window result of a random block of the mask on the shared bus
      if (mask != '0 && $urandom_range(2) == 0) begin
        int b;
        do b = $urandom_range(Blocks - 1); while (!mask[b]);
        result.ctx = block_ctx(BlockW'(b), basis_e'($urandom_range(1)));
        result.iterations = IterW'($urandom_range(40));
        result.legs = LegW'($urandom_range(8));
        result.flags.converged = $urandom_range(1);
        result.flags.unconverged = !result.flags.converged;
        result.flags.skipped = $urandom_range(5) == 0;
        result.flags.watermark_cut = $urandom_range(3) == 0;
        result.flags.deadline_cut = $urandom_range(3) == 0;
        result.flags.final_window = $urandom_range(4) == 0;
        result_fire = 1'b1;
        block_expected[b][CntWindows]++;
        block_expected[b][CntIterations] += longint'(result.iterations);
        block_expected[b][CntLegs] += longint'(result.legs);
        block_expected[b][CntConverged] += longint'(result.flags.converged);
        block_expected[b][CntUnconverged] += longint'(result.flags.unconverged);
        block_expected[b][CntSkipped] += longint'(result.flags.skipped);
        block_expected[b][CntWatermarkCuts] += longint'(result.flags.watermark_cut);
        block_expected[b][CntDeadlineCuts] += longint'(result.flags.deadline_cut);
        block_expected[b][CntForwards] += longint'(result.flags.unconverged &&
                                                   !result.flags.final_window);
      end
    end

    // Quiet every input and let the last events reach the counters
    @(negedge clk);
    result_fire = 1'b0;
    result = '0;
    engine_active = 1'b0;
    round_done = '0;
    issue_block = '0;
    backpressure = '0;
    sram_access = '0;
    escalation = '0;
    esc_drop = '0;
    corr_leg = '0;
    corr_win = '0;
    latency_valid = '0;
    latency = '0;
    repeat (3) @(negedge clk);
  endtask

  // Compare every counter of a bank with the testbench's count
  task automatic check_block_counters(int b, string name);
    logic [31:0] value;
    for (int slot = 0; slot < Counters; slot++) begin
      longint unsigned expected;
      if (slot == CntEccCorr || slot == CntEccUncorr) continue;
      read_ok(bank(b, RegCounterBase + ApbAddrW'(4 * slot)), value);
      expected = block_expected[b][slot];
      // Take the cycle count at the setup phase, two edges before the read returns
      if (slot == CntTotal && running[b]) expected -= 2;
      check(value == 32'(expected), $sformatf(
            "%s: block %0d counter slot %0d reads %0d, expected %0d", name, b, slot, value,
            expected));
    end
  endtask

  task automatic run_block(int b);
    int pulses = run_seen[b];
    write_ok(bank(b, BankCtrl), 32'h2);
    repeat (2) @(negedge clk);
    check(run_seen[b] == pulses + 1 && running[b] && active[b], $sformatf("block %0d runs", b));
  endtask

  task automatic stop_block(int b);
    logic [31:0] value;
    int pulses = 0;
    bit in_access = 1'b0;

    // Expect one STOP pulse, in the access phase of the write while the block still runs
    fork
      write_ok(bank(b, BankCtrl), 32'h4);
      for (int cycle = 0; cycle < 4; cycle++) begin
        @(negedge clk);
        #2;
        if (stop[b]) begin
          pulses++;
          in_access = psel && penable && pwrite && active[b];
        end
      end
    join
    check(pulses == 1 && in_access, $sformatf("block %0d STOP pulse in the access phase", b));
    check(running[b] && !active[b], $sformatf("block %0d draining after STOP", b));
    read_ok(bank(b, BankStatus), value);
    check(value[1:0] == 2'(StateDraining), $sformatf("block %0d DRAINING to the next read", b));
    repeat (2) @(negedge clk);
    check(running[b] && !active[b], $sformatf("block %0d draining", b));
    drained[b] = 1'b1;
    repeat (3) @(negedge clk);
    read_ok(bank(b, BankStatus), value);
    check(value[1:0] == 2'(StateIdle) && !running[b], $sformatf("block %0d idle after drain", b));
    drained[b] = 1'b0;
  endtask

  // Banks, per-block counters, LOAD rules and the interrupt summary
  task automatic test_blocks();
    int target = Blocks > 2 ? 2 : Blocks - 1;
    logic [Blocks-1:0] others = '1;
    logic [31:0] snapshot[Blocks][Counters];
    logic [31:0] value;
    int unsigned seen[Blocks];
    int clears;
    int starts;
    bit error;
    others[target] = 1'b0;

    // Check VERSION against the build's block count
    read_ok(RegVersion, value);
    check(value == {4'(`KAO_BLOCKS), 12'd1, 16'd4}, $sformatf("VERSION 0x%08h", value));
    check(int'(value[31:28]) == `KAO_BLOCKS, "VERSION Blocks field");
    apb_write(RegVersion, 32'h0, 4'hF, error);
    check(error, "VERSION write refused");

    // Refuse every bank past the last block and start nothing
    seen = run_seen;
    for (int b = Blocks; b < 15; b++) begin
      apb_read(bank(b, BankStatus), value, error);
      check(error && value == 0, $sformatf("STATUS of missing block %0d refused", b));
      apb_write(bank(b, BankCtrl), 32'h2, 4'hF, error);
      check(error, $sformatf("CTRL of missing block %0d refused", b));
      apb_read(bank(b, RegCounterBase), value, error);
      check(error, $sformatf("counter of missing block %0d refused", b));
    end
    check(run_seen == seen, "no RUN from a missing bank");

    // Load, then start every block but the target
    build_image();
    load_and_check(32'h3000, 32'(ImageBytes), "image for the block tests");
    global_fresh = 1;
    write_ok(RegIrqStatus, IrqAll);
    for (int b = 0; b < Blocks; b++) write_ok(bank(b, BankIrqStatus), IrqBlockAll);
    for (int b = 0; b < Blocks; b++) if (others[b]) run_block(b);
    check(int'(running_blocks) == Blocks - 1, $sformatf("%0d running blocks", running_blocks));
    if (Blocks > 1) begin
      read_ok(RegStatus, value);
      check(value[1:0] == 2'(StateRunning), "global STATUS RUNNING with any block running");
    end

    // Refuse LOAD while any block runs
    if (Blocks > 1) begin
      clears = ring_clears;
      starts = fetch_starts;
      write_ok(RegCtrl, 32'h1);
      repeat (4) @(negedge clk);
      expect_global_cmd_err(1, "LOAD refused while a block runs");
      read_ok(RegStatus, value);
      check(value[2] && value[1:0] == 2'(StateRunning), "CFG_VALID kept after the refused LOAD");
      check(ring_clears == clears && fetch_starts == starts, "refused LOAD fetches nothing");
    end

    // Count every block's own events
    $display("kao_csr_tb: block counters");
    drive_block_events(others, 300);
    for (int b = 0; b < Blocks; b++) begin
      if (!others[b]) continue;
      check_block_counters(b, "blocks running");
      stop_block(b);
    end

    // Start the target alone and leave the other banks as they were
    for (int b = 0; b < Blocks; b++) begin
      for (int slot = 0; slot < Counters; slot++) begin
        if (slot == CntEccCorr || slot == CntEccUncorr) continue;
        read_ok(bank(b, RegCounterBase + ApbAddrW'(4 * slot)), snapshot[b][slot]);
      end
    end
    seen = run_seen;
    run_block(target);
    for (int b = 0; b < Blocks; b++) begin
      check(run_seen[b] == seen[b] + (b == target ? 1 : 0), $sformatf("RUN pulses of block %0d", b));
      if (b != target) check(!running[b], $sformatf("block %0d stays idle", b));
    end
    drive_block_events(1 << target, 200);
    check_block_counters(target, "target running");
    for (int b = 0; b < Blocks; b++) begin
      if (b == target) continue;
      for (int slot = 0; slot < Counters; slot++) begin
        if (slot == CntEccCorr || slot == CntEccUncorr) continue;
        read_ok(bank(b, RegCounterBase + ApbAddrW'(4 * slot)), value);
        check(value == snapshot[b][slot], $sformatf(
              "block %0d slot %0d unchanged by the RUN of block %0d", b, slot, target));
      end
    end

    // Restart block 0 while the target runs, as after a long run of the target
    if (target != 0) begin
      run_block(0);
      drive_block_events((1 << target) | 1, 150);
      check_block_counters(0, "block 0 restarted");
      check_block_counters(target, "target after the restart of block 0");
      stop_block(0);
    end
    stop_block(target);
    check_block_counters(target, "target stopped");

    // Check the global counters from the first RUN after LOAD
    read_ok(CntCyclesOffset, value);
    check(value == 32'(global_cycles), $sformatf("CNT_TOTAL %0d, expected %0d", value,
          global_cycles));
    read_ok(CntEngineOffset, value);
    check(value == 32'(global_engine) && global_engine > 0, $sformatf(
          "CNT_ENGINE_ACTIVE %0d, expected %0d", value, global_engine));

    // Refuse LOAD while the engine is busy, then take it
    clears = ring_clears;
    starts = fetch_starts;
    @(negedge clk);
    engine_busy = 1'b1;
    write_ok(RegCtrl, 32'h1);
    repeat (4) @(negedge clk);
    expect_global_cmd_err(1, "LOAD refused while the engine is busy");
    check(ring_clears == clears && fetch_starts == starts, "busy LOAD fetches nothing");
    engine_busy = 1'b0;
    load_and_check(32'h3000, 32'(ImageBytes), "LOAD with the engine idle");
    check(ring_clears == clears + 1, "one ring clear at LOAD");
    expect_global_cmd_err(0, "LOAD taken with every block idle");

    // Raise each block's summary bit alone and follow it to irq_o
    $display("kao_csr_tb: interrupt summary");
    write_ok(RegIrqStatus, IrqAll);
    write_ok(RegIrqEnable, 32'h0);
    for (int b = 0; b < Blocks; b++) begin
      logic [31:0] summary = 32'h1 << (IrqSummaryLsb + b);
      write_ok(bank(b, BankIrqTest), 32'hFFFF_FFFF);
      read_ok(bank(b, BankIrqStatus), value);
      check(value == IrqBlockAll, $sformatf("bank %0d IRQ_TEST sets the block causes, 0x%08h", b,
            value));
      read_ok(RegIrqStatus, value);
      check(value == 0, $sformatf("no summary of block %0d while its bank enable is clear", b));
      write_ok(bank(b, BankIrqEnable), 32'h1 << IrqOverflow);
      read_ok(RegIrqStatus, value);
      check(value == summary, $sformatf("summary bit of block %0d alone, 0x%08h", b, value));
      repeat (2) @(negedge clk);
      check(!irq, $sformatf("irq low with summary %0d disabled", b));
      write_ok(RegIrqEnable, summary);
      repeat (2) @(negedge clk);
      check(irq, $sformatf("irq high from summary %0d", b));
      write_ok(RegIrqStatus, summary);
      write_ok(RegIrqTest, summary);
      read_ok(RegIrqStatus, value);
      check(value == summary, $sformatf("summary %0d ignores W1C and IRQ_TEST", b));
      write_ok(bank(b, BankIrqStatus), 32'h1 << IrqOverflow);
      repeat (2) @(negedge clk);
      read_ok(RegIrqStatus, value);
      check(value == 0 && !irq, $sformatf("summary %0d and irq clear with the cause", b));
      write_ok(bank(b, BankIrqStatus), IrqBlockAll);
      write_ok(bank(b, BankIrqEnable), 32'h0);
      write_ok(RegIrqEnable, 32'h0);
    end

    // Keep RUN of one block from raising CMD_ERR elsewhere
    write_ok(bank(target, BankCtrl), 32'h2);
    write_ok(bank(target, BankCtrl), 32'h2);
    for (int b = 0; b < Blocks; b++) begin
      read_ok(bank(b, BankIrqStatus), value);
      check(value[IrqCmdErr] == (b == target), $sformatf("CMD_ERR of block %0d", b));
      write_ok(bank(b, BankIrqStatus), IrqBlockAll);
    end
    read_ok(RegIrqStatus, value);
    check(!value[IrqCmdErr], "refused RUN leaves the global CMD_ERR");
    stop_block(target);
  endtask

  task automatic expect_global_cmd_err(bit expected, string what);
    logic [31:0] value;
    read_ok(RegIrqStatus, value);
    check(value[IrqCmdErr] == expected, what);
    write_ok(RegIrqStatus, IrqAll);
  endtask

  // Draw good images until one has the mode asked for
  task automatic build_image_mode(bit corr);
    do build_image(); while (image[1][24] != corr);
  endtask

  // Load an image whose verdict the specification fixes, and check the reference agrees
  task automatic load_expect(string name, int code, int index);
    int ref_code;
    int ref_index;
    ref_check(32'h2000, 32'(ImageBytes), ref_code, ref_index);
    check(ref_code == code && ref_index == index, $sformatf(
          "%s: reference verdict %0d at word %0d, expected %0d at word %0d", name, ref_code,
          ref_index, code, index));
    load_and_check(32'h2000, 32'(ImageBytes), name);
  endtask

  function automatic void set_partner(int b, int j, bit paired, int col);
    image[3+b*Sections+PartnerOffset][5*j+:5] = {paired, 4'(col)};
  endfunction

  function automatic void clear_partners();
    image[3+PartnerOffset] = '0;
    image[3+Sections+PartnerOffset] = '0;
  endfunction

  // Phase-2 cap, iteration sum, partner, pairing and geometry checks
  // The partner words are 613 (X) and 1224 (Z), and the Z section starts at word 614.
  task automatic test_correlated_checks();
    build_image_mode(1);
    image[1][37:32] = 6'd0;
    seal();
    load_expect("phase-2 cap 0", 3, 1);
    build_image_mode(0);
    image[1][37:32] = 6'd0;
    seal();
    load_expect("phase-2 cap 0 with the mode clear", 0, 0);

    // Add the caps of legs 0 to 7 and phase 2 to 512, then to 511
    build_image_mode(1);
    image[1][7:4] = 4'd8;
    image[1][37:32] = 6'd63;
    image[2][47:0] = {6'd8, {7{6'd63}}};
    seal();
    load_expect("caps add up to 512", 3, 2);
    image[2][47:42] = 6'd7;
    seal();
    load_expect("caps add up to 511", 0, 0);
    image[1][24] = 1'b0;
    image[2][47:42] = 6'd63;
    seal();
    load_expect("caps add up to 567 with the mode clear", 0, 0);

    // Leave the caps of legs at or above the limit out of the sum
    build_image_mode(1);
    image[1][7:4] = 4'd4;
    image[1][37:32] = 6'd63;
    image[2][47:0] = {8{6'd63}};
    seal();
    load_expect("caps of 4 legs and phase 2 add up to 315", 0, 0);

    // Partner columns of 12 and above
    build_image_mode(1);
    set_partner(0, 5, 1, 12);
    seal();
    load_expect("X partner names column 12", 14, 613);
    build_image_mode(1);
    set_partner(1, 11, 1, 15);
    seal();
    load_expect("Z partner names column 15", 14, 1224);
    build_image_mode(1);
    clear_partners();
    set_partner(0, 0, 1, 0);
    set_partner(1, 0, 1, 0);
    set_partner(0, 2, 1, 7);
    set_partner(1, 4, 1, 13);
    seal();
    load_expect("Z partner fault ahead of its pairing fault", 14, 1224);
    build_image_mode(1);
    set_partner(0, 1, 1, 14);
    image[3+Sections][22:16] = image[3+Sections][22:16] + 7'd1;
    seal();
    load_expect("X partner fault ahead of a Z geometry fault", 14, 613);
    build_image_mode(1);
    bus_error[1224] = 1;
    load_expect("bus error at the Z partner word", 13, 1224);

    // Pairs that are not mutual
    build_image_mode(1);
    clear_partners();
    set_partner(0, 2, 1, 7);
    seal();
    load_expect("X column paired, Z column unpaired", 15, 1224);
    build_image_mode(1);
    clear_partners();
    set_partner(1, 9, 1, 1);
    seal();
    load_expect("Z column paired, X column unpaired", 15, 1224);
    build_image_mode(1);
    clear_partners();
    set_partner(0, 2, 1, 7);
    set_partner(1, 7, 1, 3);
    seal();
    load_expect("Z column names another X column", 15, 1224);
    build_image_mode(1);
    clear_partners();
    set_partner(0, 0, 1, 5);
    set_partner(0, 1, 1, 5);
    set_partner(1, 5, 1, 0);
    seal();
    load_expect("two X columns name one Z column", 15, 1224);
    build_image_mode(1);
    clear_partners();
    for (int j = 0; j < Cols; j++) begin
      set_partner(0, j, 1, Cols - 1 - j);
      set_partner(1, Cols - 1 - j, 1, j);
    end
    seal();
    load_expect("every column paired", 0, 0);
    for (int j = 0; j < Cols; j++) begin
      set_partner(0, j, 0, 15);
      set_partner(1, j, 0, 15);
    end
    seal();
    load_expect("no column paired, column fields of 15", 0, 0);

    // Partner faults with the mode clear
    build_image_mode(0);
    set_partner(0, 0, 1, 15);
    set_partner(1, 3, 1, 9);
    seal();
    load_expect("partner faults with the mode clear", 0, 0);

    // Z sizes that differ from X
    do build_image_mode(1); while (image[3][14:8] == image[3][22:16]);
    image[3+Sections][22:0] = {image[3][14:8], 1'b0, image[3][22:16], 1'b0, image[3][6:0]};
    seal();
    load_expect("Z swaps l and m", 16, 614);
    do build_image_mode(1); while (image[3][6:0] == 7'd1);
    image[3+Sections][22:0] = {7'd1, 1'b0, 7'd1, 1'b0, 7'd1};
    seal();
    load_expect("Z of 1 against a larger X", 16, 614);
    build_image_mode(1);
    image[3+Sections][22:0] = {7'd5, 1'b0, 7'd3, 1'b0, 7'd16};
    seal();
    load_expect("Z size fault ahead of its geometry fault", 4, 614);
    build_image_mode(0);
    image[3][22:0] = {7'd8, 1'b0, 7'd8, 1'b0, 7'd64};
    image[3+Sections][22:0] = {7'd4, 1'b0, 7'd2, 1'b0, 7'd8};
    for (int n = 2; n < PriorOffset; n++) begin
      image[3+n] = '0;
      image[3+Sections+n] = '0;
    end
    seal();
    load_expect("Z sizes differ with the mode clear", 0, 0);
  endtask

  initial begin
    start_bench("kao_csr_tb", $sformatf("%0d random images", Trials));

    $display("kao_csr_tb: registers");
    test_registers();
    $display("kao_csr_tb: commands and counters");
    test_commands();
    $display("kao_csr_tb: store errors");
    test_ecc();

    // Good images, then one change each
    $display("kao_csr_tb: good and faulty images");
    for (int trial = 0; trial < Trials; trial++) begin
      build_image();
      load_and_check(32'h2000, 32'(ImageBytes), $sformatf("image %0d", trial));
      mutate(trial % MutateKinds);
      load_and_check(32'h2000, 32'(ImageBytes), $sformatf("image %0d changed", trial));
    end

    // Directed codes
    $display("kao_csr_tb: directed checks");
    build_image_mode(0);
    load_and_check(32'h2004, 32'(ImageBytes), "unaligned base");
    load_and_check(32'h2000, 32'(ImageBytes) - 8, "short length");
    build_image_mode(0);
    image[0][39:32] = 8'd1;
    seal();
    load_expect("version 1", 2, 0);
    build_image_mode(1);
    image[0][39:32] = 8'd3;
    seal();
    load_expect("version 3", 2, 0);
    build_image_mode(0);
    image[1][7:4] = 4'd9;
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "leg limit above 8");
    build_image_mode(0);
    image[1][12] = 1'b1;
    image[1][20:16] = 5'd17;
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "normalized parameter above 16");
    build_image_mode(0);
    image[1][7:4]   = 4'd8;
    image[2][47:42] = 6'd0;
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "zero cap of leg 7");
    build_image_mode(0);
    image[3][14:8]  = 7'd3;
    image[3][22:16] = 7'd5;
    image[3][6:0]   = 7'd16;
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "l * m differs from Z");
    build_image_mode(0);
    build_full_table(BasisZ);
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "too many entries");
    build_image_mode(0);
    build_full_table(BasisX, 48);
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "exactly 48 entries");
    build_image_mode(0);
    build_full_table(BasisX, 49);
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "49 entries");
    build_image_mode(0);
    build_full_table(BasisX);
    for (int n = 5; n < 37; n++) image[n] = '0;
    put_entry(BasisX, 0, 0, 3, make_entry(0, 2, 1, 1));
    put_entry(BasisX, 0, 2, 6, make_entry(0, 2, 1, 1));
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "duplicate two beats apart");
    build_image_mode(0);
    build_full_table(BasisX);
    for (int n = 5; n < 37; n++) image[n] = '0;
    put_entry(BasisX, 1, 0, 7, make_entry(1, 3, 1, 1));
    put_entry(BasisX, 1, 1, 0, make_entry(0, 4, 1, 1));
    put_entry(BasisX, 1, 1, 1, make_entry(0, 2, 1, 1));
    put_entry(BasisX, 1, 2, 2, make_entry(1, 3, 2, 1));
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "placement across another column");
    build_image_mode(0);
    build_full_table(BasisX);
    for (int n = 5; n < 37; n++) image[n] = '0;
    put_entry(BasisX, 0, 0, 0, make_entry(0, 5, 1, 1));
    put_entry(BasisX, 0, 1, 1, make_entry(0, 5, 2, 1));
    put_entry(BasisX, 0, 2, 1, make_entry(0, 5, 3, 1));
    put_entry(BasisX, 0, 2, 0, make_entry(1, 6, 3, 1));
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "merge chain over three beats");
    build_image_mode(0);
    put_entry(BasisZ, 0, 0, 4, make_entry(1, 13, 0, 0));
    put_entry(BasisZ, 0, 0, 5, make_entry(1, 3, 60, 0));
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "two faults in one word");

    // Block banks
    test_blocks();

    // Correlated mode checks
    $display("kao_csr_tb: correlated mode checks");
    test_correlated_checks();

    for (int code = 0; code <= 16; code++) begin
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
