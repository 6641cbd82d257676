// Late table writes and RUN right after CFG_DONE

localparam int unsigned SettleHoldCycles = 400;
localparam int unsigned SettleTransferLimit = 20000;

longint unsigned settle_irq_cycle;
longint unsigned settle_running_cycle;
bit settle_watch;

// Note the first cycles of irq_o and of TREADY, which rises with RUNNING
always @(posedge clk_i) begin
  if (settle_watch && rst_ni) begin
    if (irq_o && settle_irq_cycle == 0) settle_irq_cycle = cycle;
    if (syn_tready_o && settle_running_cycle == 0) settle_running_cycle = cycle;
  end
end

// Drive APB directly, because the shared APB process leaves an idle cycle after every
// access. Polls and the RUN write that follows them run back to back.
task automatic settle_fast_run(input bit run_repeat, output int unsigned polls_before,
                               output int unsigned refused);
  logic [ApbDataW-1:0] run_word;
  logic [ApbDataW-1:0] cfg_status;
  bit done = 0;
  int unsigned transfers = 0;
  run_word = CtrlRun | (cfg_debug ? CtrlDebug : 0) | (cfg_nostall ? CtrlNostall : 0);
  polls_before = 0;
  refused = 0;
  while (apb_busy) @(posedge clk_i) #(HalfPeriodPs / 2);
  apb_busy = 1;
  @(posedge clk_i) #(HalfPeriodPs / 2);

  while (!done && transfers < SettleTransferLimit) begin
    // Start a poll or a RUN write
    psel_i <= 1'b1;
    penable_i <= 1'b0;
    pwrite_i <= run_repeat;
    paddr_i <= run_repeat ? RegBlockBase + RegCtrl : RegCfgStatus;
    pwdata_i <= run_word;
    pstrb_i <= run_repeat ? '1 : '0;
    @(posedge clk_i) #(HalfPeriodPs / 2);
    penable_i <= 1'b1;

    // Sample the response in the middle of the access phase
    @(negedge clk_i);
    if (!pready_o || pslverr_o) begin
      tb_error($sformatf("fast APB: PREADY %0b PSLVERR %0b", pready_o, pslverr_o));
    end
    cfg_status = prdata_o;
    @(posedge clk_i) #(HalfPeriodPs / 2);
    transfers++;

    if (run_repeat) begin
      // Look for RUNNING one idle cycle after the write
      psel_i <= 1'b0;
      penable_i <= 1'b0;
      @(negedge clk_i);
      if (syn_tready_o) done = 1;
      else refused++;
      @(posedge clk_i) #(HalfPeriodPs / 2);
    end else if (cfg_status[1]) begin
      tb_error($sformatf("late image rejected: CFG_STATUS 0x%08h", cfg_status));
      break;
    end else if (cfg_status[0]) begin
      // Write RUN at once
      pwrite_i <= 1'b1;
      paddr_i <= RegBlockBase + RegCtrl;
      pwdata_i <= run_word;
      pstrb_i <= '1;
      penable_i <= 1'b0;
      @(posedge clk_i) #(HalfPeriodPs / 2);
      penable_i <= 1'b1;
      @(negedge clk_i);
      if (!pready_o || pslverr_o) tb_error("fast APB: RUN write not taken");
      @(posedge clk_i) #(HalfPeriodPs / 2);
      done = 1;
    end else begin
      polls_before++;
    end
  end
  psel_i <= 1'b0;
  penable_i <= 1'b0;
  apb_busy = 0;
  engine_block_cycles[0] = 0;
  if (!done) tb_error($sformatf("no RUN taken after %0d transfers", transfers));
endtask

// Load an image whose last table word is held by the host, then RUN at once
task automatic settle_load_run(kao_tb_case tcase, bit run_repeat);
  logic [AxiAddrW-1:0] base = random_image_base();
  logic [ApbDataW-1:0] cfg_status;
  logic [ApbDataW-1:0] status;
  int unsigned model_index;
  int unsigned polls_before;
  int unsigned refused;
  int last_word;
  longint unsigned table_cycle;
  longint unsigned crc_cycle;
  int unsigned table_word;
  int unsigned crc_word;

  // Load the model
  last_word = tcase.info_int("last_table_word", -1);
  if (last_word < 0) begin
    tb_error("case gives no last_table_word");
    return;
  end
  if (model.load_image(tcase.image, model_index) != CfgOk) begin
    tb_error($sformatf("model rejects the image at word %0d", model_index));
    return;
  end
  code.parse(tcase.image);

  // Fill the host memory and hold the beat of the last table word
  foreach (tcase.image[index]) u_mem.write_word(base + AxiAddrW'(8 * index), tcase.image[index]);
  u_mem.clear_observations();
  u_mem.latency_min = 0;
  u_mem.latency_max = 0;
  u_mem.ready_percent = 100;
  u_mem.valid_percent = 100;
  u_mem.hold_read(base + AxiAddrW'(8 * last_word), SettleHoldCycles);
  table_word = (base >> 3) + last_word;
  crc_word = (base >> 3) + ImageWords - 1;

  // Program the run registers before LOAD
  apb_write(RegEscBase, cfg_ring_base);
  apb_write(RegEscSize, cfg_ring_size);
  apb_write(RegEscCons, 0);
  apb_write(RegWatermark, cfg_watermark);
  apb_write(RegDeadline, cfg_deadline);
  apb_write(RegCfgBase, base);
  apb_write(RegCfgLen, ImageBytes);
  apb_write(RegIrqEnable, 32'(1) << IrqCfgDone);
  apb_write(RegIrqStatus, '1);

  // Load and run
  sb.start_run(cfg_debug, cfg_ring_size != 0);
  u_source.stall_cycles = 0;
  u_source.halted_stalls = 0;
  u_source.count_from = '1;
  settle_irq_cycle = 0;
  settle_running_cycle = 0;
  settle_watch = 1;
  apb_write(RegCtrl, CtrlLoad);
  settle_fast_run(run_repeat, polls_before, refused);
  u_source.count_from = cycle;
  run_cycle = cycle;
  wait_cycles(2);
  settle_watch = 0;

  // Restore the host memory
  u_mem.hold_word = '1;
  u_mem.latency_min = 2;
  u_mem.latency_max = 20;
  u_mem.ready_percent = 70;
  u_mem.valid_percent = 80;

  // Check the load
  apb_read(RegStatus, status);
  apb_read(RegCfgStatus, cfg_status);
  apb_write(RegIrqStatus, '1);
  apb_write(RegBlockBase + RegIrqStatus, '1);
  apb_write(RegIrqEnable, 32'(IrqAll));
  apb_write(RegBlockBase + RegIrqEnable, 32'(IrqAll));
  if (status[1:0] != StateRunning || !status[2] || cfg_status[1:0] != 2'b01) begin
    tb_error($sformatf("after RUN: STATUS 0x%08h CFG_STATUS 0x%08h", status, cfg_status));
  end
  if (u_mem.read_words.num() != ImageWords) begin
    tb_error($sformatf("fetch read %0d distinct words", u_mem.read_words.num()));
  end
  if (!u_mem.read_taken.exists(table_word) || !u_mem.read_taken.exists(crc_word)) begin
    tb_error("the last table word or the CRC word was never taken");
    return;
  end
  table_cycle = u_mem.read_taken[table_word];
  crc_cycle = u_mem.read_taken[crc_word];
  if (u_mem.hold_until == 0 || table_cycle < u_mem.hold_until) begin
    tb_error("the last table word was not held");
  end
  if (settle_running_cycle == 0 || settle_running_cycle <= crc_cycle) begin
    tb_error($sformatf(
             "RUNNING from cycle %0d, CRC word taken at cycle %0d",
             settle_running_cycle,
             crc_cycle
             ));
  end
  if (run_repeat ? refused == 0 : polls_before == 0) begin
    tb_error("CFG_DONE was already set at the first poll or RUN, so RUN did not follow it at once");
  end
  tb_note($sformatf(
          "image at 0x%08h: table word %0d taken at cycle %0d, CRC word %0d cycles later",
          base,
          last_word,
          table_cycle,
          crc_cycle - table_cycle
          ));
  tb_note($sformatf(
          "irq_o %0d and RUNNING %0d cycles after the table word, %0s",
          longint'(settle_irq_cycle) - longint'(table_cycle),
          longint'(settle_running_cycle) - longint'(table_cycle),
          run_repeat ? $sformatf("%0d RUN writes refused before", refused) :
              $sformatf("%0d polls before CFG_DONE", polls_before)
          ));
endtask

// Send the stream and check every window
task automatic settle_stream(kao_tb_case tcase);
  ring_consumer_on = cfg_ring_consume && cfg_ring_size != 0;
  level_checker_on = 0;
  fork
    if (ring_consumer_on) ring_consumer();
  join_none
  u_source.play(tcase.lines, cfg_max_rounds);
  tb_note($sformatf(
          "stream done: %0d beats sent, %0d rounds accepted", u_source.sent_beats, sb.accepted_rounds
          ));
  wait_cycles(u_source.pace);
  end_case();
  if (sb.count_windows == 0) tb_error("no window left the block");
  if (sb.mismatches != 0) tb_error($sformatf("%0d windows differ from the model", sb.mismatches));
endtask

task automatic test_cfg_settle_late();
  kao_tb_case tcase = open_case("late_tables");
  if (tcase == null) return;
  cfg_debug = 1;
  reset_dut();

  // Poll CFG_STATUS, then RUN
  tb_note("late_tables after reset, RUN after a poll");
  settle_load_run(tcase, 0);
  settle_stream(tcase);
endtask

task automatic test_cfg_settle_reload();
  kao_tb_case first = open_case("late_tables");
  kao_tb_case second = open_case("late_geometry");
  if (first == null || second == null) return;
  if (first.image[3+BasisSectionWords][22:0] == second.image[3+BasisSectionWords][22:0]) begin
    tb_error("the two cases have the same Z geometry");
    return;
  end
  cfg_debug = 1;
  reset_dut();

  // Run the first image
  tb_note("late_tables after reset, RUN after a poll");
  settle_load_run(first, 0);
  settle_stream(first);

  // Change the Z geometry and RUN in the first cycle that takes it
  tb_note("late_geometry without reset, RUN repeated during the load");
  settle_load_run(second, 1);
  settle_stream(second);

  // Change it back
  tb_note("late_tables again, RUN after a poll");
  settle_load_run(first, 0);
  settle_stream(first);
endtask
