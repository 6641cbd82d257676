// Escalation writes under error responses, a full ring and slow memory

task automatic dma_run(string label);
  kao_tb_case tcase = open_case("bb72_x");
  if (tcase == null) return;
  tb_note($sformatf("escalation: %s", label));

  // Cut every window after its first iteration so most windows escalate
  cfg_deadline  = 1;
  u_source.pace = 300;
  run_case(tcase);
  if (sb.count_escalated == 0) tb_error({label, ": no window escalated"});
endtask

task automatic test_dma_errors();
  logic [ApbDataW-1:0] status;
  logic [ApbDataW-1:0] irq_status;

  // Write error responses
  u_mem.write_error[1] = 2'b10;
  u_mem.write_error[4] = 2'b11;
  cfg_ring_size = 64;
  cfg_ring_base = 32'h8000_0000 + 32'(rng.below(64)) * EscSlotBytes;
  dma_run("write errors");
  apb_read(RegStatus, status);
  apb_read(RegIrqStatus, irq_status);
  if (u_mem.write_bursts > 1 && (!status[7] || !irq_status[IrqDmaErr])) begin
    tb_error($sformatf(
             "write errors: STATUS 0x%08h IRQ_STATUS 0x%08h, expected DMA_ERR", status, irq_status
             ));
  end
  u_mem.write_error.delete();

  // Ring that firmware never frees
  cfg_ring_size = 4;
  cfg_ring_consume = 0;
  dma_run("ring full");
  apb_read(RegBlockBase + RegIrqStatus, irq_status);
  if (sb.count_escalated > cfg_ring_size - 1) begin
    if (counters[CntEscalations] != cfg_ring_size - 1) begin
      tb_error($sformatf(
               "ring full: %0d records written, the ring holds %0d",
               counters[CntEscalations],
               cfg_ring_size - 1
               ));
    end
    if (counters[CntEscDrops] == 0 || !irq_status[IrqEscDrop]) begin
      tb_error($sformatf(
               "ring full: %0d drops, IRQ_STATUS 0x%08h", counters[CntEscDrops], irq_status));
    end
  end

  // Slow host memory
  cfg_ring_size = 16;
  cfg_ring_consume = 1;
  u_mem.latency_min = 200;
  u_mem.latency_max = 900;
  u_mem.ready_percent = 30;
  u_mem.valid_percent = 40;
  dma_run("slow memory");
endtask
