// AXI manager proof harness

module kao_dma_props
  import kao_pkg::*;
(
    input logic clk_i,

    input logic                        fetch_start_i,
    input logic        [ AxiAddrW-1:0] fetch_base_i,
    input logic        [ AxiAddrW-1:0] fetch_len_i,
    input logic                        fetch_abort_i,
    input logic                        ring_clear_i,
    input logic                        esc_valid_i,
    input logic        [   BlockW-1:0] esc_block_i,
    input esc_header_t                 esc_header_i,
    input logic        [     DetW-1:0] esc_data_i,
    input logic        [ AxiAddrW-1:0] esc_base_i,
    input logic        [EscIndexW-1:0] esc_size_i,
    input logic        [EscIndexW-1:0] esc_cons_i,
    input logic                        arready_i,
    input logic        [ AxiDataW-1:0] rdata_i,
    input logic        [          1:0] rresp_i,
    input logic                        rlast_i,
    input logic                        rvalid_i,
    input logic        [          1:0] bresp_i,
    input logic                        bvalid_i
);

  localparam int unsigned MaxReads = 4;
  localparam int unsigned RecordBeats = EscRecordWords;
  localparam int unsigned ResponseDelay = 4;
  // Cycles a filled record waits for its launch
  // The record ahead may still have all of its 16 data words to send, and after an
  // error the responses of every write in flight are waited for.
  localparam int unsigned AwBound = 40;

  // Release reset after the first cycle
  logic rst_ni;
  logic reset_done_q = 1'b0;

  always_ff @(posedge clk_i) begin
    reset_done_q <= 1'b1;
  end

  assign rst_ni = reset_done_q;

  // Hold the ring configuration from reset
  logic [ AxiAddrW-1:0] esc_base_q;
  logic [EscIndexW-1:0] esc_size_q;

  always_ff @(posedge clk_i) begin
    if (!reset_done_q) begin
      esc_base_q <= esc_base_i;
      esc_size_q <= esc_size_i;
    end
  end

  // Shape records as 8 consecutive beats of one block, started under its grant
  logic [WinRoundW:0] record_beat_q;
  block_t record_block_q;
  block_t beat_block;
  logic beat_valid;
  logic [Blocks-1:0] esc_ready;
  esc_beat_t [Blocks-1:0] esc;

  assign beat_block = record_beat_q != '0 ? record_block_q : block_t'(32'(esc_block_i) % Blocks);
  assign beat_valid = (esc_valid_i && esc_ready[beat_block]) || record_beat_q != '0;

  always_comb begin
    esc = '0;
    esc[beat_block].valid = beat_valid;
    esc[beat_block].first = beat_valid && record_beat_q == '0;
    esc[beat_block].last = beat_valid && record_beat_q == (WinRoundW + 1)'(WinRounds - 1);
    esc[beat_block].header = esc_header_i;
    esc[beat_block].header.block = BlockFieldW'(beat_block);
    esc[beat_block].header.reserved = '0;
    esc[beat_block].data = esc_data_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_beat_q  <= '0;
      record_block_q <= '0;
    end else if (beat_valid) begin
      record_beat_q  <= record_beat_q == (WinRoundW + 1)'(WinRounds - 1) ? '0 : record_beat_q + 1'b1;
      record_block_q <= beat_block;
    end
  end

  logic [AxiIdW-1:0] awid;
  logic [AxiAddrW-1:0] awaddr;
  logic [AxiLenW-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic [AxiDataW-1:0] wdata;
  logic [AxiDataW/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;
  logic [AxiIdW-1:0] arid;
  logic [AxiAddrW-1:0] araddr;
  logic [AxiLenW-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic rready;
  logic img_valid;
  logic [ImageWordW-1:0] img_data;
  logic img_err;
  logic img_last;
  logic fetch_busy;
  logic [EscIndexW-1:0] esc_prod;
  logic [Blocks-1:0] escalation;
  logic [Blocks-1:0] esc_drop;
  logic dma_err;
  logic [Blocks-1:0] idle;
  ecc_report_t ecc;

  kao_dma u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fetch_start_i  (fetch_start_i),
      .fetch_base_i   (fetch_base_i),
      .fetch_len_i    (fetch_len_i),
      .fetch_abort_i  (fetch_abort_i),
      .img_valid_o    (img_valid),
      .img_data_o     (img_data),
      .img_err_o      (img_err),
      .img_last_o     (img_last),
      .fetch_busy_o   (fetch_busy),
      .ring_clear_i   (ring_clear_i),
      .esc_i          (esc),
      .esc_ready_o    (esc_ready),
      .esc_base_i     (esc_base_q),
      .esc_size_i     (esc_size_q),
      .esc_cons_i     (esc_cons_i),
      .esc_prod_o     (esc_prod),
      .escalation_o   (escalation),
      .esc_drop_o     (esc_drop),
      .dma_err_o      (dma_err),
      .idle_o         (idle),
      .ecc_o          (ecc),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(1'b1),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (1'b1),
      .m_axi_bid_i    (AxiIdW'(1)),
      .m_axi_bresp_i  (bresp_i),
      .m_axi_bvalid_i (bvalid_i),
      .m_axi_bready_o (bready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready_i),
      .m_axi_rid_i    (AxiIdW'(0)),
      .m_axi_rdata_i  (rdata_i),
      .m_axi_rresp_i  (rresp_i),
      .m_axi_rlast_i  (rlast_i),
      .m_axi_rvalid_i (rvalid_i),
      .m_axi_rready_o (rready)
  );

  // Count read bursts from request to last beat
  logic [3:0] reads_accepted_q;
  logic read_accept;
  logic read_last;

  assign read_accept = arvalid && arready_i;
  assign read_last   = rvalid_i && rready && rlast_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_accepted_q <= '0;
    end else begin
      reads_accepted_q <= reads_accepted_q + 4'(read_accept) - 4'(read_last);
    end
  end

  // Count write beats of the current burst and the responses owed
  logic [4:0] write_beat_q;
  logic burst_open_q;
  logic [2:0] owed_q;
  logic [2:0] response_wait_q;
  logic write_accept;
  logic write_beat;
  logic response;

  assign write_accept = awvalid;
  assign write_beat   = wvalid;
  assign response     = bvalid_i && bready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_beat_q <= '0;
      burst_open_q <= 1'b0;
      owed_q <= '0;
      response_wait_q <= '0;
    end else begin
      if (write_beat) begin
        write_beat_q <= wlast ? '0 : write_beat_q + 5'(1);
      end
      if (write_accept) begin
        burst_open_q <= 1'b1;
      end
      if (write_beat && wlast) begin
        burst_open_q <= 1'b0;
      end
      owed_q <= owed_q + 3'(write_beat && wlast) - 3'(response);
      if (response || owed_q == '0) begin
        response_wait_q <= '0;
      end else if (!bvalid_i) begin
        response_wait_q <= response_wait_q + 3'(1);
      end
    end
  end

  // Age the oldest filled record until its address goes out
  localparam int unsigned Depth = EscQueueDepth;
  logic [6:0] age_q;
  logic waiting;

  assign waiting = u_dut.u_queue.issue_q != u_dut.u_queue.filled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (!waiting || u_dut.u_queue.launch_write) begin
      age_q <= '0;
    end else if (age_q != '1) begin
      age_q <= age_q + 7'(1);
    end
  end

  // Measure the queue positions
  localparam int unsigned EntryW = $clog2(Depth);

  function automatic int unsigned distance(logic [EntryW:0] later, logic [EntryW:0] earlier);
    return later[EntryW] == earlier[EntryW] ? 32'(later[EntryW-1:0]) - 32'(earlier[EntryW-1:0])
        : Depth + 32'(later[EntryW-1:0]) - 32'(earlier[EntryW-1:0]);
  endfunction

  // Count the queued records of each block
  logic [Blocks-1:0][3:0] block_count;

  always_comb begin
    block_count = '0;
    for (int unsigned ahead = 0; ahead < Depth; ahead++) begin
      if (ahead < 32'(u_dut.u_queue.queued_q)) begin
        block_count[ctx_block(u_dut.u_queue.entry_ctx_q[(32'(u_dut.u_queue.head_q.index) + ahead)
            % Depth])] += 4'(1);
      end
    end
  end

  // Constrain the environment
  always_comb begin
    if (rst_ni) begin
      // Start aligned image reads only when the previous fetch is over, as the loader does
      assume (!fetch_start_i || (fetch_base_i[2:0] == '0 && !fetch_busy));
      // Read data only for an accepted burst
      assume (!rvalid_i || reads_accepted_q != '0);
      // Responses in order after each last write beat, within a few cycles
      assume (!bvalid_i || owed_q != '0);
      assume (!(owed_q != '0 && response_wait_q >= 3'(ResponseDelay)) || bvalid_i);
      // Clear the ring only while every block is idle
      assume (!ring_clear_i || idle == '1);
      // Keep the ring in aligned slots
      assume (esc_base_q[7:0] == '0);
    end
  end

  // Check the AXI rules
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // ReadsBounded in the RTL
      reads_bounded : assert (5'(reads_accepted_q) + 5'(arvalid) <= 5'(MaxReads));
      // ReadWithinPage in the RTL
      read_within_page :
      assert (!arvalid || 13'(araddr[11:0]) + 13'({arlen, 3'b000}) + 13'd8 <= 13'd4096);
      // WriteWithinPage in the RTL
      write_within_page : assert (!awvalid || 13'(awaddr[11:0]) + 13'(8 * RecordBeats) <= 13'd4096);
      // WriteLastOnFinalBeat in the RTL checks the word index only
      write_last_17th : assert (!wvalid || wlast == (write_beat_q == 5'(RecordBeats - 1)));
      write_length : assert (!awvalid || awlen == AxiLenW'(RecordBeats - 1));
      // No RTL counterpart
      address_before_data : assert (!wvalid || burst_open_q || awvalid);
      // OutstandingBounded has no RTL counterpart either
      outstanding_bounded : assert (32'(owed_q) + 32'(burst_open_q || awvalid) <= Depth);
    end
  end

`ifdef KAO_PROGRESS
  // Check that every filled record is sent in time
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      address_in_time : assert (age_q <= 7'(AwBound));
    end
  end
`else
  // Strengthen the induction with the queue and read state
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      data_while_sending : assert (!(wvalid || awvalid) || u_dut.u_queue.sending_q);
      open_while_sending : assert ((burst_open_q || awvalid) == u_dut.u_queue.sending_q);
      outstanding_counted :
      assert (32'(u_dut.u_queue.outstanding_q) == 32'(owed_q) + 32'(u_dut.u_queue.sending_q));
      queue_counted :
      assert (32'(u_dut.u_queue.queued_q) ==
          distance(u_dut.u_queue.tail_q, u_dut.u_queue.head_q) &&
          32'(u_dut.u_queue.queued_q) <= Depth);
      queue_order :
      assert (distance(u_dut.u_queue.issue_q, u_dut.u_queue.head_q) <=
          distance(u_dut.u_queue.filled_q, u_dut.u_queue.head_q) &&
          distance(u_dut.u_queue.filled_q, u_dut.u_queue.head_q) <= 32'(u_dut.u_queue.queued_q));
      issued_outstanding :
      assert (u_dut.u_queue.rewind_q ? u_dut.u_queue.issue_q == u_dut.u_queue.head_q :
          32'(u_dut.u_queue.outstanding_q) ==
          distance(u_dut.u_queue.issue_q, u_dut.u_queue.head_q));
      block_counted : assert (block_count == u_dut.u_queue.block_queued_q);
      fill_in_record : assert (!u_dut.u_queue.fill_active_q || record_beat_q != '0);
      fill_block :
      assert (!u_dut.u_queue.fill_active_q ||
          ctx_block(u_dut.u_queue.entry_ctx_q[u_dut.u_queue.fill_entry_q]) == record_block_q);
      fill_at_tail :
      assert (u_dut.u_queue.fill_active_q ?
          u_dut.u_queue.filled_q.index == u_dut.u_queue.fill_entry_q &&
          distance(u_dut.u_queue.tail_q, u_dut.u_queue.filled_q) == 1 :
          u_dut.u_queue.filled_q == u_dut.u_queue.tail_q);
      grant_locked :
      assert (u_dut.u_queue.locked_q == (record_beat_q != '0) &&
          (record_beat_q == '0 || u_dut.u_queue.grant_q == record_block_q));
      words_idle :
      assert (u_dut.u_queue.sending_q || (u_dut.u_queue.next_word_q == '0 && !wvalid));
      words_loaded :
      assert (!wvalid || 32'(u_dut.u_queue.word_q) + 1 == 32'(u_dut.u_queue.next_word_q));
      beats_match :
      assert (u_dut.u_queue.next_word_q == 6'(RecordBeats) ?
          write_beat_q == (wvalid ? 5'(RecordBeats - 1) : '0) :
          32'(write_beat_q) + 32'(wvalid) == 32'(u_dut.u_queue.next_word_q));
      read_aligned : assert (u_dut.read_addr_q[2:0] == '0);
      plan_fresh :
      assert (!(u_dut.plan_ready_q && u_dut.read_left_q != '0) || u_dut.plan_q == u_dut.plan);
      reads_match : assert (5'(u_dut.reads_q) == 5'(reads_accepted_q) + 5'(arvalid));
    end
  end
`endif

endmodule
