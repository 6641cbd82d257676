// Multi-block test tasks
//
// blocks_load(name)                       reset, check and LOAD the image of <name>/block<b>
// block_start(b, tcase, debug, nostall)   RUN block b and play its stream (block_case[b] if null)
// block_wait_stream(b)                    wait until block b's stream has been sent
// block_stop(b), block_wait_drained(b)    STOP block b, then wait for DRAINED and read its counters
// block_stall_consumer(b, rounds)         hold block b's frame TREADY low for that many rounds
// block_check(b)                          block b's frames, records, counters and flags
// blocks_check_global()                   ring, global counters, status and interrupt summary
// blocks_run(name, extra, b, rounds)      every block through its own stream, then every check

  bit block_play[Blocks];
  int unsigned block_stall_rounds[Blocks];

  // Play each block's stream and release each stalled consumer in a process of its own
  for (genvar b = 0; b < Blocks; b++) begin : g_player
    initial begin
      forever begin
        wait (block_play[b]);
        block_source[b].play(block_case[b].lines, cfg_max_rounds);
        tb_note($sformatf("block %0d stream done: %0d beats sent, %0d rounds accepted", b,
                          block_source[b].sent_beats, block_sb[b].accepted_rounds));
        block_play[b] = 0;
      end
    end

    initial begin
      forever begin
        wait (block_stall_rounds[b] != 0);
        block_sink[b].hold = 1;
        tb_note($sformatf("block %0d consumer stalled for %0d rounds", b, block_stall_rounds[b]));
        wait_cycles(block_stall_rounds[b] * block_source[b].pace);
        block_sink[b].hold = 0;
        block_stall_rounds[b] = 0;
        tb_note($sformatf("block %0d consumer released", b));
      end
    end
  end

  // Body of one block request, run by the block's own server process
  task automatic block_serve(int unsigned block);
    case (block_op[block])
      BlockOpStart: begin
        block_run_body(block, block_op_debug[block], block_op_nostall[block]);
        block_source[block].busy = 1;
        block_play[block] = 1;
      end
      BlockOpStop: fw_stop(1, block);
      BlockOpDrain: block_drain_body(block);
      BlockOpCheck: block_check_body(block);
      default: ;
    endcase
  endtask

  task automatic block_request(int unsigned block, block_op_e op);
    if (block >= Blocks) begin
      tb_error($sformatf("block %0d requested, the build has %0d", block, Blocks));
      return;
    end
    block_op[block] = op;
    wait (block_op[block] == BlockOpNone);
  endtask

  function automatic bit same_words(logic [ImageWordW-1:0] left[$], logic [ImageWordW-1:0] right[$]);
    if (left.size() != right.size()) return 0;
    foreach (left[index]) if (left[index] !== right[index]) return 0;
    return 1;
  endfunction

  task automatic blocks_load(string name, bit extra = 1, bit do_reset = 1);
    for (int unsigned block = 0; block < Blocks; block++) begin
      block_case[block] = open_case($sformatf("%s/block%0d", name, block), extra);
      if (block_case[block] == null) return;
      if (!same_words(block_case[block].image, block_case[0].image)) begin
        tb_error($sformatf("%s: block %0d has an image of its own, the blocks share one", name,
                           block));
      end
    end
    if (do_reset) reset_dut();
    code.parse(block_case[0].image);
    load_checked(block_case[0].image, random_image_base());
    fw_setup_globals();

    // Start the firmware's ring consumer once for every block
    if (!ring_consumer_on && cfg_ring_consume && cfg_ring_size != 0) begin
      ring_consumer_on = 1;
      fork
        ring_consumer();
      join_none
    end
  endtask

  task automatic block_start(int unsigned block, kao_tb_case tcase = null, bit debug = 0,
                             bit nostall = 0);
    if (block >= Blocks) begin
      tb_error($sformatf("block %0d started, the build has %0d", block, Blocks));
      return;
    end
    if (tcase != null) block_case[block] = tcase;
    if (block_case[block] == null) begin
      tb_error($sformatf("block %0d started with no case", block));
      return;
    end
    block_op_debug[block] = debug;
    block_op_nostall[block] = nostall;
    if (block == 0) begin
      cfg_debug   = debug;
      cfg_nostall = nostall;
    end
    block_request(block, BlockOpStart);
  endtask

  task automatic block_wait_stream(int unsigned block);
    if (block >= Blocks) return;
    while (block_play[block] || block_source[block].busy) @(posedge clk_i);
  endtask

  task automatic block_stop(int unsigned block);
    block_request(block, BlockOpStop);
  endtask

  task automatic block_wait_drained(int unsigned block);
    block_request(block, BlockOpDrain);
  endtask

  task automatic block_stall_consumer(int unsigned block, int unsigned rounds);
    if (block >= Blocks || rounds == 0) return;
    block_stall_rounds[block] = rounds;
  endtask

  task automatic block_check(int unsigned block);
    block_request(block, BlockOpCheck);
  endtask

  // Every end-of-run check of one block against its own model and its own run
  task automatic block_check_body(int unsigned block);
    logic [ApbDataW-1:0] status;
    kao_tb_sb board = block_sb[block];
    tb_note($sformatf("block %0d: checking %0d X and %0d Z windows", block,
                      board.windows[0].size(), board.windows[1].size()));
    board.check_rounds();
    board.check_corrections();
    board.check_forwards();
    board.check_deadline_cuts(cfg_deadline, ShareAllowance * block_share_max[block]);
    check_block_counters(block);

    // Check the state and flags of the bank after the drain
    apb_read(block_reg(block, RegStatus), status);
    if (status[1:0] != StateIdle || !status[9]) begin
      tb_error($sformatf("block %0d STATUS 0x%08h after the drain, expected IDLE and DRAINED",
                         block, status));
    end
    if (!board.halted && !block_op_nostall[block] && status[6:4] != 3'b000) begin
      tb_error($sformatf("block %0d STATUS 0x%08h: OVERFLOW, SEQ_ERR or HALTED with none caused",
                         block, status));
    end
    tb_note($sformatf("block %0d done: %0d model mismatches", block, board.mismatches));
  endtask

  // Set by a test that injects store errors, which then checks the store report itself
  bit blocks_store_errors;

  // Expect no store error counted, logged or raised since the reset
  task automatic blocks_check_store_clean();
    logic [ApbDataW-1:0] log_value;
    logic [ApbDataW-1:0] irq_status;
    apb_read(RegEccLog, log_value);
    apb_read(RegIrqStatus, irq_status);
    tb_note($sformatf("store checks: CNT_ECC_CORR %0d, CNT_ECC_UNCORR %0d, ECC_LOG 0x%08h",
                      global_counters[CntEccCorr], global_counters[CntEccUncorr], log_value));
    if (global_counters[CntEccCorr] != 0 || global_counters[CntEccUncorr] != 0) begin
      tb_error($sformatf("CNT_ECC_CORR %0d and CNT_ECC_UNCORR %0d in a run with no store error",
                         global_counters[CntEccCorr], global_counters[CntEccUncorr]));
    end
    if (log_value[0]) begin
      tb_error($sformatf("ECC_LOG 0x%08h in a run with no store error: %0s of store %0d at word %0d, context %0d",
                         log_value, log_value[1] ? "uncorrectable" : "corrected", log_value[7:4],
                         log_value[27:16], log_value[30:28]));
    end
    if (irq_status[IrqEccCorr] || irq_status[IrqStoreErr]) begin
      tb_error($sformatf("global IRQ_STATUS 0x%08h shows a store error in a run with none",
                         irq_status));
    end
  endtask

  // Checks over every block: the shared ring, the global counters and the interrupt summary
  task automatic blocks_check_global();
    logic [ApbDataW-1:0] value;
    logic [ApbDataW-1:0] summary;
    longint unsigned issued_sum = 0;
    check_ring_global();
    for (int unsigned index = 0; index < Counters; index++) begin
      if (GlobalCounters[index]) apb_read(global_counter_reg(index), global_counters[index]);
    end

    // Issue cycles of the blocks fit in the engine's active cycles, which fit in the total
    // Read each bank again, because a block that never ran was never read
    for (int unsigned block = 0; block < Blocks; block++) begin
      apb_read(counter_reg(CntEngineActive, block), value);
      issued_sum += value;
    end
    if (issued_sum > global_counters[CntEngineActive] ||
        global_counters[CntEngineActive] > global_counters[CntTotal]) begin
      tb_error($sformatf("CNT_ENGINE_BLOCK sum %0d, CNT_ENGINE_ACTIVE %0d, CNT_TOTAL %0d out of order",
                         issued_sum, global_counters[CntEngineActive], global_counters[CntTotal]));
    end

    // Check the global state, VERSION and the absent banks
    apb_read(RegStatus, value);
    if (value[1:0] != StateIdle || value[8]) begin
      tb_error($sformatf("global STATUS 0x%08h after every drain, expected IDLE and no engine activity",
                         value));
    end
    apb_expect(RegVersion, '1, BlockVersion, "VERSION");
    if (Blocks < 4) apb_read(block_reg(Blocks, RegStatus), value, 1);

    // Each summary bit is its bank's enabled causes
    apb_read(RegIrqStatus, summary);
    for (int unsigned block = 0; block < Blocks; block++) begin
      logic [ApbDataW-1:0] causes;
      logic [ApbDataW-1:0] enabled;
      apb_read(block_reg(block, RegIrqStatus), causes);
      apb_read(block_reg(block, RegIrqEnable), enabled);
      if (summary[IrqBlockLsb+block] != |(causes & enabled)) begin
        tb_error($sformatf("global IRQ_STATUS 0x%08h, block %0d causes 0x%08h enabled 0x%08h",
                           summary, block, causes, enabled));
      end
    end
    tb_note($sformatf("global: engine active %0d of %0d cycles, blocks issued in %0d",
                      global_counters[CntEngineActive], global_counters[CntTotal], issued_sum));
    if (!blocks_store_errors) blocks_check_store_clean();
  endtask

  // Every block through its own stream of case <name>, started together, with one
  // block's consumer stalled for some rounds from the eighth round on if asked
  task automatic blocks_run(string name, bit extra = 1, int stall_block = -1,
                            int unsigned stall_rounds = 0);
    blocks_load(name, extra);
    for (int unsigned block = 0; block < Blocks; block++) block_start(block);
    if (stall_block >= 0) begin
      wait_cycles(8 * u_source.pace);
      block_stall_consumer(stall_block, stall_rounds);
    end
    for (int unsigned block = 0; block < Blocks; block++) block_wait_stream(block);
    wait_cycles(u_source.pace);
    for (int unsigned block = 0; block < Blocks; block++) block_stop(block);
    for (int unsigned block = 0; block < Blocks; block++) block_wait_drained(block);
    ring_consumer_on = 0;
    wait_cycles(500);
    for (int unsigned block = 0; block < Blocks; block++) block_check(block);
    blocks_check_global();
  endtask

  // Testbench check of the tasks above, with the last block's consumer stalled
  task automatic test_tb_blocks();
    blocks_run("blocks_bb72", 1, Blocks - 1, 10);
  endtask
