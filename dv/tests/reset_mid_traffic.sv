// Resets in the middle of traffic on every port, then a normal run

localparam logic [ApbDataW-1:0] CutDeadline = 32'd777;
localparam logic [ApbDataW-1:0] FirstWatermark = 32'd17;
localparam int unsigned QuietCycles = 300;
localparam int unsigned LineUpLimit = 200000;

// Start an APB write and assert reset inside its access phase, with a syndrome beat offered
task automatic reset_in_access(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data,
                               input int unsigned low_cycles, input bit offer = 0,
                               input tb_line_t line = '{default: '0});
  while (apb_busy) @(posedge clk_i);
  apb_busy = 1;

  // Set up the write, then enter its access phase on the next edge
  @(apb_cb);
  apb_pins(1'b1, 1'b0, 1'b1, addr, data);
  @(apb_cb);
  apb_pins(1'b1, 1'b1, 1'b1, addr, data);

  // Queue the beat after the edge, so the source offers it at the falling edge with PENABLE
  #1;
  if (offer) u_source.queue_beat(line, line.basis || line.final_flag, 1'b0);
  @(apb_cb);
  #(rng.between(100, 1700));
  if (offer && !syn_tvalid_i) tb_error("no syndrome beat offered when reset is asserted");
  rst_ni = 1'b0;
  tb_note($sformatf("reset asserted in the access phase of a write of 0x%08h to 0x%03h", data,
                    addr));
  apb_pins(1'b0, 1'b0);
  wait_cycles(low_cycles);
endtask

// Release reset, write in the first accepting cycle, and check the block is idle and clean
task automatic release_and_check(string label);
  int unsigned waited;

  // Place the access phase of a write on the fourth edge after the release
  #(rng.between(100, 1700));
  rst_ni = 1'b1;
  axi_quiet = 1;
  @(apb_cb);
  @(apb_cb);
  apb_pins(1'b1, 1'b0, 1'b1, RegWatermark, FirstWatermark);
  @(apb_cb);
  apb_pins(1'b1, 1'b1, 1'b1, RegWatermark, FirstWatermark);
  @(apb_cb);
  if (!apb_cb.pready_o || apb_cb.pslverr_o) begin
    tb_error($sformatf("%s: first write after reset: PREADY %0b PSLVERR %0b", label,
                       apb_cb.pready_o, apb_cb.pslverr_o));
  end
  waited = 0;
  while (!apb_cb.pready_o && waited < ApbTimeout) begin
    @(apb_cb);
    waited++;
  end

  // Read ID in the next access
  apb_pins(1'b1, 1'b0, 1'b0, RegId);
  @(apb_cb);
  apb_pins(1'b1, 1'b1, 1'b0, RegId);
  @(apb_cb);
  if (!apb_cb.pready_o || apb_cb.pslverr_o || apb_cb.prdata_o != BlockId) begin
    tb_error($sformatf("%s: ID read after reset: PREADY %0b PSLVERR %0b PRDATA 0x%08h", label,
                       apb_cb.pready_o, apb_cb.pslverr_o, apb_cb.prdata_o));
  end
  apb_pins(1'b0, 1'b0);
  @(apb_cb);
  apb_busy = 0;

  // Check the registers are back at reset and the write took
  apb_expect(RegWatermark, '1, FirstWatermark, {label, ": FIFO_WMARK written first"});
  apb_expect(RegStatus, '1, 32'h0, {label, ": STATUS after reset"});
  apb_expect(RegBlockBase + RegStatus, '1, 32'h0, {label, ": block STATUS after reset"});
  apb_expect(RegCfgStatus, '1, 32'h0, {label, ": CFG_STATUS after reset"});
  apb_expect(RegBlockBase + RegFifoLevel, '1, 32'h0, {label, ": FIFO_LEVEL after reset"});
  apb_expect(RegIrqStatus, '1, 32'h0, {label, ": IRQ_STATUS after reset"});
  apb_expect(RegBlockBase + RegIrqStatus, '1, 32'h0, {label, ": block IRQ_STATUS after reset"});
  apb_expect(RegEscBase, '1, 32'h0, {label, ": ESC_RING_BASE after reset"});
  apb_expect(RegEscProd, '1, 32'h0, {label, ": ESC_PROD after reset"});
  apb_expect(RegDeadline, '1, 32'(DeadlineReset), {label, ": DEADLINE after reset"});
  apb_expect(RegCtrl, '1, 32'h0, {label, ": CTRL after reset"});
  apb_expect(RegBlockBase + RegCtrl, '1, 32'h0, {label, ": block CTRL after reset"});
  apb_write(RegWatermark, 32'(WatermarkReset));
  tb_note($sformatf("%s: registers at reset values, first write taken", label));

  // Check nothing abandoned by the reset comes back
  repeat (QuietCycles) begin
    @(posedge clk_i);
    if (frm_tvalid_o || syn_tready_o) begin
      tb_error($sformatf("%s: stream active after reset (frm_tvalid %0b syn_tready %0b)", label,
                         frm_tvalid_o, syn_tready_o));
      break;
    end
  end
  axi_quiet = 0;
  expect_run_refused({label, ": RUN after reset"});
endtask

task automatic test_reset_mid_traffic();
  kao_tb_case tcase = open_case("bb72_x");
  logic [ApbDataW-1:0] status;
  int unsigned stop_round;
  int unsigned waited;
  tb_line_t early;
  if (tcase == null) return;
  cfg_debug = 1;

  // Reset during the image fetch, reads in flight
  reset_dut();
  tb_note("loading an image to reset it in flight");
  foreach (tcase.image[index]) u_mem.write_word(32'h2000_0000 + 32'(8 * index), tcase.image[index]);
  u_mem.latency_min = 20;
  u_mem.latency_max = 80;
  apb_write(RegCfgBase, 32'h2000_0000);
  apb_write(RegCfgLen, ImageBytes);
  apb_write(RegCtrl, CtrlLoad);
  waited = 0;
  while ((u_mem.reads_outstanding < 2 || u_mem.read_beats < 100) && waited < LineUpLimit) begin
    @(posedge clk_i);
    waited++;
  end
  if (u_mem.reads_outstanding == 0) tb_error("fetch: no read burst in flight at the reset");
  tb_note($sformatf("fetch: %0d bursts in flight, %0d beats read", u_mem.reads_outstanding,
                    u_mem.read_beats));
  reset_in_access(RegEscBase, 32'hABCD_EF00, rng.between(2, 12));
  release_and_check("reset during the fetch");
  u_mem.latency_min = 2;
  u_mem.latency_max = 20;

  // Decode with escalations, slow write responses and a slow frame consumer
  tb_note("decoding to reset it in flight");
  code.parse(tcase.image);
  load_checked(tcase.image, random_image_base());
  cfg_deadline = 1;
  u_mem.latency_min = 300;
  u_mem.latency_max = 900;
  u_sink.ready_percent = 30;
  fw_run();
  stop_round = rng.between(12, 20);
  fork
    u_source.play(tcase.lines);
  join_none
  while (u_source.sent_rounds < stop_round) @(posedge clk_i);

  // Line up a write in flight and a waiting frame beat
  waited = 0;
  while (!((u_mem.write_addr_queue.size() != 0 || u_mem.response_queue.size() != 0) &&
           frm_tvalid_o) && waited < LineUpLimit) begin
    @(posedge clk_i);
    waited++;
  end
  u_sink.hold = 1;
  wait_cycles(2);
  if (u_mem.write_addr_queue.size() == 0 && u_mem.response_queue.size() == 0)
    tb_error("decode: no escalation write in flight at the reset");
  if (!frm_tvalid_o || frm_tready_i) tb_error("decode: no frame beat waiting at the reset");
  tb_note($sformatf("reset after round %0d, %0d windows out, %0d writes in flight", stop_round,
                    sb.count_windows, u_mem.write_addr_queue.size() + u_mem.response_queue.size()));

  // Stop the stream between rounds, then offer the next beat in the cycle the reset arrives
  while (u_source.queue_line.size() != 0 || syn_tvalid_i) @(posedge clk_i);
  u_source.abort = 1;
  while (u_source.busy) @(posedge clk_i);
  early = tcase.lines[2*u_source.sent_rounds];
  reset_in_access(RegDeadline, CutDeadline, rng.between(2, 12), 1, early);
  u_source.flush();
  u_sink.hold = 0;
  u_sink.ready_percent = 100;
  u_mem.latency_min = 2;
  u_mem.latency_max = 20;
  release_and_check("reset during decoding");

  // Run the whole experiment again
  cfg_deadline = DeadlineReset;
  start_case(tcase);
  end_case();
endtask

// Round 0 offered from the first cycle after reset must wait for RUN and open the run
task automatic test_round0_before_run();
  kao_tb_case tcase = open_case("bb72_x");
  logic [ApbDataW-1:0] status;
  if (tcase == null) return;
  cfg_debug = 1;

  // Queue the beat in reset, so that TVALID rises on the first edge after the release
  rst_ni <= 1'b0;
  stream_closed = 1;
  axi_quiet = 1;
  wait_cycles(rng.between(3, 24));
  u_source.queue_beat(tcase.lines[0], 1'b0, 1'b0);
  #(rng.between(50, 1500));
  rst_ni = 1'b1;
  tb_note("reset released with round 0 offered");
  wait_cycles(QuietCycles);
  if (!syn_tvalid_i) tb_error("round 0 is not offered");
  axi_quiet = 0;

  // Load with the beat still waiting, then RUN
  code.parse(tcase.image);
  load_checked(tcase.image, random_image_base());
  if (sb.accepted_beats != 0) tb_error("a beat was taken before RUN");
  stream_closed = 0;
  fw_run();
  tcase.lines.delete(0);
  u_source.play(tcase.lines);
  if (sb.accepted_beats != tcase.lines.size() + 1) begin
    tb_error($sformatf("%0d beats taken after RUN, %0d offered", sb.accepted_beats,
                       tcase.lines.size() + 1));
  end

  // Check the waiting beat opened the experiment as round 0
  apb_read(RegBlockBase + RegStatus, status);
  tb_note($sformatf("stream done: STATUS 0x%08h, RUN at %0d, round 0 taken at %0d", status,
                    run_cycle, sb.arrival[0].size() != 0 ? sb.arrival[0][0] : 0));
  if (sb.arrival[0].size() == 0 || sb.arrival[0][0] <= run_cycle) begin
    tb_error("round 0 was not taken after RUN");
  end
  if (status[6:4] != 3'b000) begin
    tb_error($sformatf("STATUS 0x%08h after a stream whose round 0 waited for RUN", status));
  end
  end_case();
endtask
