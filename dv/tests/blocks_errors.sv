// Errors, refused commands and reset with several blocks

task automatic test_blocks_seq_err();
  int unsigned target = last_block();
  logic [ApbDataW-1:0] status;
  logic [ApbDataW-1:0] irq_status;
  blocks_load("blocks_streams");
  block_source[target].inject_kind = InjectWrongRound;
  block_source[target].inject_round = 9 + rng.below(8);
  tb_note($sformatf("wrong round number in block %0d at round %0d", target,
                    block_source[target].inject_round));
  for (int unsigned block = 0; block < Blocks; block++) block_start(block);
  block_wait_stream(target);

  // Check only the target halted
  apb_read(block_reg(target, RegStatus), status);
  apb_read(block_reg(target, RegIrqStatus), irq_status);
  if (!block_source[target].injected_done) tb_error("no beat was corrupted");
  if (!status[5] || !status[6] || !irq_status[IrqSeqErr]) begin
    tb_error($sformatf("block %0d STATUS 0x%08h IRQ_STATUS 0x%08h, expected SEQ_ERR and HALTED",
                       target, status, irq_status));
  end
  for (int unsigned block = 0; block < Blocks; block++) begin
    if (block != target) expect_block_clean(block, "sequence error in another block");
  end
  blocks_finish();
  block_source[target].inject_kind = InjectNone;
endtask

task automatic test_blocks_overflow();
  int unsigned target = last_block();
  logic [Blocks-1:0] others = '1;
  logic [ApbDataW-1:0] status;
  logic [ApbDataW-1:0] level;
  logic [ApbDataW-1:0] last_rounds;
  int unsigned kept;
  kao_tb_sb board;
  blocks_load("blocks_streams");
  board = block_sb[target];
  others[target] = 0;

  // Overflow the target in no-stall mode with its consumer held, the others at the round rate
  block_sink[target].hold = 1;
  block_source[target].pace = 40;
  block_source[target].jitter = 5;
  board.defer = 1;
  for (int unsigned block = 0; block < Blocks; block++) begin
    block_start(block, null, 0, block == target);
  end
  block_wait_stream(target);
  apb_read(block_reg(target, RegStatus), status);
  apb_read(block_reg(target, RegFifoLevel), level);
  tb_note($sformatf("block %0d: STATUS 0x%08h FIFO_LEVEL 0x%08h after its stream", target, status,
                    level));
  if (!status[4] || !status[6]) begin
    tb_error($sformatf("block %0d STATUS 0x%08h, expected OVERFLOW and HALTED", target, status));
  end
  if (level[6:0] <= cfg_watermark && level[22:16] <= cfg_watermark) begin
    tb_error($sformatf("block %0d halted at FIFO_LEVEL 0x%08h, not above the watermark %0d",
                       target, level, cfg_watermark));
  end

  // Let the other blocks run their streams while the target stays halted
  for (int unsigned block = 0; block < Blocks; block++) begin
    if (others[block]) block_wait_stream(block);
  end
  for (int unsigned block = 0; block < Blocks; block++) begin
    if (others[block]) expect_block_clean(block, "overflow in another block");
  end

  // Find the dropped beat of the target from LAST_ROUND, as the single-block test does
  fw_stop(0, target);
  apb_read(block_reg(target, RegLastRound), last_rounds);
  if (last_rounds[15:0] == last_rounds[31:16]) begin
    kept = 2 * (last_rounds[15:0] + 1);
  end else if (last_rounds[15:0] == last_rounds[31:16] + 1) begin
    kept = 2 * (last_rounds[31:16] + 1) + 1;
  end else begin
    tb_error($sformatf("block %0d LAST_ROUND 0x%08h is no prefix of the stream", target,
                       last_rounds));
    kept = 0;
  end
  if (kept < 2 * FifoRounds || kept >= board.deferred.size()) begin
    tb_error($sformatf("block %0d: overflow after %0d of %0d beats", target, kept,
                       board.deferred.size()));
  end
  board.release_deferred(kept);
  board.stop_command();
  block_sink[target].hold = 0;
  block_wait_drained(target);

  // Finish the others and check none of them was cut by the watermark
  blocks_finish(others);
  block_check(target);
  for (int unsigned block = 0; block < Blocks; block++) begin
    if (!others[block]) continue;
    tb_note($sformatf("block %0d: %0d legs over %0d windows, %0d watermark cuts", block,
                      block_counters[block][CntLegs], block_counters[block][CntWindows],
                      block_counters[block][CntWatermarkCuts]));
    if (block_counters[block][CntWatermarkCuts] != 0 || block_sb[block].count_wm_cuts != 0) begin
      tb_error($sformatf("block %0d: %0d watermark cuts while only block %0d was above the watermark",
                         block, block_counters[block][CntWatermarkCuts], target));
    end
  end
endtask

task automatic test_blocks_load_refused();
  int unsigned target = last_block();
  logic [Blocks-1:0] started = '0;
  logic [ApbDataW-1:0] cfg_before;
  logic [ApbDataW-1:0] value;
  int unsigned bursts;
  blocks_load("blocks_streams");
  block_start(target);
  started[target] = 1;
  wait_block_rounds(target, 12);

  // Write LOAD while the block runs
  apb_read(RegCfgStatus, cfg_before);
  apb_write(RegIrqStatus, 32'(1) << IrqCmdErr);
  apb_write(block_reg(target, RegIrqStatus), 32'(1) << IrqCmdErr);
  bursts = u_mem.read_bursts;
  apb_write(RegCtrl, CtrlLoad);
  wait_cycles(200);
  apb_expect(RegIrqStatus, 32'(1) << IrqCmdErr, 32'(1) << IrqCmdErr, "LOAD while a block runs");
  apb_expect(block_reg(target, RegIrqStatus), 32'(1) << IrqCmdErr, 32'h0,
             "block CMD_ERR after a global LOAD");
  apb_expect(RegCfgStatus, '1, cfg_before, "CFG_STATUS after a refused LOAD");
  apb_expect(RegStatus, 32'h7, 32'h4 | StateRunning, "global STATUS after a refused LOAD");
  if (u_mem.read_bursts != bursts) begin
    tb_error($sformatf("%0d image reads after a refused LOAD", u_mem.read_bursts - bursts));
  end

  // Check the registers the global map no longer holds
  apb_read(RegFifoLevel, value, 1);
  apb_read(RegLastRound, value, 1);
  apb_read(ApbAddrW'(RegCounterBase + 4 * CntRounds), value, 1);
  apb_read(block_reg(target, ApbAddrW'(RegCounterBase + 4 * CntEccCorr)), value, 1);
  apb_read(block_reg(target, RegCfgBase), value, 1);

  // Let the stream end, then check the image decoded it unchanged
  blocks_finish(started);
endtask

task automatic test_blocks_reset();
  blocks_load("blocks_streams");
  for (int unsigned block = 0; block < Blocks; block++) block_start(block);
  wait_block_rounds(0, 14 + rng.below(8));

  // Stop every stream between rounds, then reset inside an APB write
  for (int unsigned block = 0; block < Blocks; block++) block_source[block].abort = 1;
  for (int unsigned block = 0; block < Blocks; block++) block_wait_stream(block);
  tb_note($sformatf("reset with %0d blocks decoding", Blocks));
  reset_in_access(RegDeadline, CutDeadline, rng.between(2, 12));
  for (int unsigned block = 0; block < Blocks; block++) begin
    block_source[block].flush();
    block_running[block] = 0;
  end
  release_and_check("reset with every block running");

  // Check every bank is back at reset
  for (int unsigned block = 0; block < Blocks; block++) begin
    string label = $sformatf("block %0d after reset", block);
    apb_expect(block_reg(block, RegCtrl), '1, 32'h0, {label, ": CTRL"});
    apb_expect(block_reg(block, RegStatus), '1, 32'h0, {label, ": STATUS"});
    apb_expect(block_reg(block, RegIrqStatus), block == 0 ? ~(32'(1) << IrqCmdErr) : '1, 32'h0,
               {label, ": IRQ_STATUS"});
    apb_expect(block_reg(block, RegFifoLevel), '1, 32'h0, {label, ": FIFO_LEVEL"});
    apb_expect(block_reg(block, ApbAddrW'(RegCounterBase + 4 * CntRounds)), '1, 32'h0,
               {label, ": CNT_ROUNDS"});
  end

  // Run every block again from the start
  ring_consumer_on = 0;
  wait_cycles(500);
  blocks_load("blocks_streams");
  for (int unsigned block = 0; block < Blocks; block++) block_start(block);
  blocks_finish();
endtask

`ifndef KAO_GATE

// Ingress FIFO of the last block, reached by path
`define KAO_TB_BLOCK_FIFO u_dut.g_block[Blocks-1].u_ingress.u_fifo

typedef struct {
  longint unsigned cycle;
  int unsigned addr;
} tb_block_write_t;

tb_block_write_t block_fifo_writes[$];

// Log the FIFO writes of the last block
always @(posedge clk_i) begin
  if (!rst_ni) begin
    block_fifo_writes.delete();
  end else if (`KAO_TB_BLOCK_FIFO.req_i && `KAO_TB_BLOCK_FIFO.we_i) begin
    block_fifo_writes.push_back('{cycle, int'(`KAO_TB_BLOCK_FIFO.addr_i)});
  end
end

// Flip two check bits of the FIFO word of X round 9 in the last block, so the word reads as
// written and only the windows that hold it are flagged
task automatic flip_block_fifo(int unsigned round, output int addr);
  kao_tb_sb board = block_sb[last_block()];
  longint unsigned start = cycle;
  longint unsigned taken;
  addr = -1;
  while (board.arrival[0].size() <= round && cycle < start + 400000) @(posedge clk_i);
  if (board.arrival[0].size() <= round) begin
    tb_error($sformatf("round %0d of block %0d never arrived", round, last_block()));
    return;
  end
  taken = board.arrival[0][round];
  while (addr < 0 && cycle < start + 400000) begin
    foreach (block_fifo_writes[index]) begin
      if (addr < 0 && block_fifo_writes[index].cycle >= taken) addr = block_fifo_writes[index].addr;
    end
    if (addr < 0) @(posedge clk_i);
  end
  if (addr < 0) begin
    tb_error($sformatf("no FIFO write of block %0d after round %0d", last_block(), round));
    return;
  end
  @(negedge clk_i);
  `KAO_TB_BLOCK_FIFO.flip_bit(addr, SynDataW);
  `KAO_TB_BLOCK_FIFO.flip_bit(addr, SynDataW + 1);
  tb_note($sformatf("block %0d: FIFO word 0x%03h of X round %0d flipped at two check bits",
                    last_block(), addr, round));
endtask

task automatic test_blocks_store_err();
  int unsigned target = last_block();
  int addr;
  logic [ApbDataW-1:0] log_value;
  blocks_load("blocks_streams");
  blocks_store_errors = 1;
  for (int unsigned block = 0; block < Blocks; block++) block_start(block, null, 1);
  block_sb[target].allow_store_err(0, 1, 1);
  block_sb[target].allow_store_err(0, 2, 1);
  flip_block_fifo(9, addr);
  blocks_finish();

  // Check the flags stayed in the target and the log names its X context
  for (int unsigned block = 0; block < Blocks; block++) begin
    tb_note($sformatf("block %0d: %0d windows flagged STORE_ERR", block,
                      block_sb[block].count_store_err));
    if (block != target && block_sb[block].count_store_err != 0) begin
      tb_error($sformatf("block %0d: %0d windows flagged by an error in block %0d", block,
                         block_sb[block].count_store_err, target));
    end
  end
  if (block_sb[target].count_store_err == 0) tb_error("no window of the target was flagged");
  apb_read(RegEccLog, log_value);
  if (!log_value[0] || !log_value[1] || log_value[7:4] != StoreFifo ||
      log_value[27:16] != 12'(addr) || log_value[30:28] != 3'(2 * target)) begin
    tb_error($sformatf("ECC_LOG 0x%08h, expected an uncorrectable error of store %0d at word %0d in context %0d",
                       log_value, StoreFifo, addr, 2 * target));
  end

  // Check the counts, one uncorrectable read for each of the two windows that hold the word
  if (global_counters[CntEccCorr] != 0 || global_counters[CntEccUncorr] != 2) begin
    tb_error($sformatf("CNT_ECC_CORR %0d and CNT_ECC_UNCORR %0d, expected 0 and 2",
                       global_counters[CntEccCorr], global_counters[CntEccUncorr]));
  end
  blocks_store_errors = 0;
endtask

`else

task automatic test_blocks_store_err();
  tb_error("the store test needs the block hierarchy, which a netlist does not have");
endtask

`endif
