// Slow frame consumer and a fast stream

task automatic test_backpressure();
  kao_tb_case tcase = open_case("bb72_120", 1);
  logic [ApbDataW-1:0] irq_status;
  if (tcase == null) return;
  cfg_debug = 1;
  u_sink.ready_percent = 20;
  u_source.pace = 60;
  u_source.jitter = 10;
  start_case(tcase);

  // Check back-pressure reached the stream
  apb_read(RegBlockBase + RegIrqStatus, irq_status);
  if (u_source.stall_cycles == 0) tb_error("the stream never waited for TREADY");
  if (!irq_status[IrqBackpressure]) tb_error("IRQ_STATUS.BACKPRESSURE is clear");
  end_case();
endtask
