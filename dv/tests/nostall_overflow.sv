// No-stall mode with a blocked frame consumer

task automatic test_nostall_overflow();
  kao_tb_case tcase = open_case("bb72_120", 1);
  logic [ApbDataW-1:0] status;
  logic [ApbDataW-1:0] irq_status;
  logic [ApbDataW-1:0] level;
  logic [ApbDataW-1:0] last_rounds;
  int unsigned last_x;
  int unsigned last_z;
  int unsigned kept;
  if (tcase == null) return;
  cfg_nostall = 1;
  u_sink.hold = 1;
  u_source.pace = 40;
  u_source.jitter = 5;
  sb.defer = 1;
  start_case(tcase);

  // Check the overflow and the halt
  apb_read(RegBlockBase + RegStatus, status);
  apb_read(RegBlockBase + RegIrqStatus, irq_status);
  apb_read(RegBlockBase + RegFifoLevel, level);
  tb_note($sformatf(
          "no-stall: STATUS 0x%08h IRQ_STATUS 0x%08h FIFO_LEVEL 0x%08h", status, irq_status, level
          ));
  if (!status[4] || !status[6] || !irq_status[IrqOverflow]) begin
    tb_error($sformatf("no-stall overflow: STATUS 0x%08h IRQ_STATUS 0x%08h", status, irq_status));
  end
  if (u_source.stall_cycles != 0) begin
    tb_error($sformatf("no-stall: TREADY was low for %0d cycles", u_source.stall_cycles));
  end

  // Find the dropped beat from the last rounds that STOP sets
  fw_stop(0);
  apb_read(RegBlockBase + RegLastRound, last_rounds);
  last_x = last_rounds[15:0];
  last_z = last_rounds[31:16];
  if (last_x == last_z) begin
    kept = 2 * (last_x + 1);
    if (level[6:0] != FifoRounds)
      tb_error($sformatf("X beat dropped, but X FIFO level is %0d", level[6:0]));
  end else if (last_x == last_z + 1) begin
    kept = 2 * (last_z + 1) + 1;
    if (level[22:16] != FifoRounds)
      tb_error($sformatf("Z beat dropped, but Z FIFO level is %0d", level[22:16]));
  end else begin
    tb_error($sformatf("LAST_ROUND 0x%08h is no prefix of the stream", last_rounds));
    kept = 0;
  end
  if (kept < 2 * FifoRounds || kept >= sb.deferred.size()) begin
    tb_error($sformatf(
             "overflow after %0d of %0d beats, the FIFOs hold %0d rounds",
             kept,
             sb.deferred.size(),
             FifoRounds
             ));
  end
  tb_note($sformatf("no-stall: the block kept the first %0d of %0d beats", kept, sb.deferred.size()
          ));
  sb.release_deferred(kept);
  sb.stop_command();

  // Let the frames out and drain
  u_sink.hold = 0;
  fw_drain();
  ring_consumer_on = 0;
  wait_cycles(500);
  finish_checks();
endtask
