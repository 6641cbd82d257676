// AXI4 manager for image fetch and escalation ring

`include "kao_assert.svh"

module kao_dma
  import kao_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Image fetch
    input  logic                  fetch_start_i,
    input  logic [  AxiAddrW-1:0] fetch_base_i,
    input  logic [  AxiAddrW-1:0] fetch_len_i,
    input  logic                  fetch_abort_i,
    output logic                  img_valid_o,
    output logic [ImageWordW-1:0] img_data_o,
    output logic                  img_err_o,
    output logic                  img_last_o,
    output logic                  fetch_busy_o,

    // Escalation ring
    input  logic                      run_i,
    input  esc_beat_t                 esc_i,
    input  logic      [ AxiAddrW-1:0] esc_base_i,
    input  logic      [EscIndexW-1:0] esc_size_i,
    input  logic      [EscIndexW-1:0] esc_cons_i,
    output logic      [EscIndexW-1:0] esc_prod_o,
    output logic                      escalation_o,
    output logic                      esc_drop_o,
    output logic                      dma_err_o,
    output logic                      idle_o,

    // AXI4 write address
    output logic [  AxiIdW-1:0] m_axi_awid_o,
    output logic [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [ AxiLenW-1:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,
    output logic [         3:0] m_axi_awcache_o,
    output logic [         2:0] m_axi_awprot_o,
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,

    // AXI4 write data
    output logic [  AxiDataW-1:0] m_axi_wdata_o,
    output logic [AxiDataW/8-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,

    // AXI4 write response
    input  logic [AxiIdW-1:0] m_axi_bid_i,
    input  logic [       1:0] m_axi_bresp_i,
    input  logic              m_axi_bvalid_i,
    output logic              m_axi_bready_o,

    // AXI4 read address
    output logic [  AxiIdW-1:0] m_axi_arid_o,
    output logic [AxiAddrW-1:0] m_axi_araddr_o,
    output logic [ AxiLenW-1:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic [         3:0] m_axi_arcache_o,
    output logic [         2:0] m_axi_arprot_o,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,

    // AXI4 read data
    input  logic [  AxiIdW-1:0] m_axi_rid_i,
    input  logic [AxiDataW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o
);

  localparam int unsigned BeatBytesW = 3;
  localparam int unsigned BeatsW = AxiAddrW - BeatBytesW;
  localparam int unsigned PageBeats = 4096 / 8;
  localparam int unsigned MaxBurst = 256;
  localparam int unsigned BurstW = $clog2(MaxBurst + 1);
  localparam int unsigned MaxReads = 4;
  localparam int unsigned ReadCountW = $clog2(MaxReads + 1);
  localparam int unsigned RecordRounds = WinRounds;
  localparam int unsigned WordIndexW = $clog2(EscRecordWords);
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0011;
  localparam logic [AxiIdW-1:0] ReadId = AxiIdW'(0);
  localparam logic [AxiIdW-1:0] WriteId = AxiIdW'(1);

  // Read state
  logic [AxiAddrW-1:0] read_addr_q;
  logic [BeatsW-1:0] read_left_q;
  logic [BeatsW-1:0] receive_left_q;
  logic [BurstW-1:0] plan_q;
  logic plan_ready_q;
  logic [ReadCountW-1:0] reads_q;
  logic abort_q;
  logic arvalid_q;
  logic [AxiAddrW-1:0] araddr_q;
  logic [AxiLenW-1:0] arlen_q;
  logic rready_q;
  logic img_valid_q;
  logic [ImageWordW-1:0] img_data_q;
  logic img_err_q;
  logic img_last_q;

  logic [BeatsW:0] page_left;
  logic [BurstW-1:0] page_limit;
  logic [BurstW-1:0] plan;
  logic launch_read;
  logic read_beat;
  logic read_done;

  // Size the next burst by length, page and burst limit
  assign page_left = (BeatsW + 1)'(PageBeats) - (BeatsW + 1)'(read_addr_q[11:BeatBytesW]);
  assign page_limit = (page_left > (BeatsW + 1)'(MaxBurst)) ? BurstW'(MaxBurst)
      : BurstW'(page_left);
  assign plan = (read_left_q < BeatsW'(page_limit)) ? BurstW'(read_left_q) : page_limit;

  // A new fetch takes the cycle, so no burst of the old one launches in it
  assign launch_read = plan_ready_q && read_left_q != '0 && !abort_q && !fetch_abort_i
      && !fetch_start_i && (!arvalid_q || m_axi_arready_i) && reads_q < ReadCountW'(MaxReads);
  assign read_beat = m_axi_rvalid_i && rready_q;
  assign read_done = read_beat && m_axi_rlast_i;

  // Issue read bursts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_addr_q <= '0;
      read_left_q <= '0;
      plan_q <= '0;
      plan_ready_q <= 1'b0;
      reads_q <= '0;
      abort_q <= 1'b0;
      arvalid_q <= 1'b0;
      araddr_q <= '0;
      arlen_q <= '0;
    end else begin
      plan_q <= plan;
      plan_ready_q <= !launch_read && !fetch_start_i;
      reads_q <= reads_q + ReadCountW'(launch_read) - ReadCountW'(read_done);
      if (m_axi_arready_i) begin
        arvalid_q <= 1'b0;
      end
      if (fetch_start_i) begin
        read_addr_q <= fetch_base_i;
        read_left_q <= fetch_len_i[AxiAddrW-1:BeatBytesW];
        abort_q <= 1'b0;
      end else if (fetch_abort_i) begin
        read_left_q <= '0;
        abort_q <= 1'b1;
      end else if (launch_read) begin
        read_addr_q <= read_addr_q + AxiAddrW'({plan_q, BeatBytesW'(0)});
        read_left_q <= read_left_q - BeatsW'(plan_q);
        arvalid_q <= 1'b1;
        araddr_q <= read_addr_q;
        arlen_q <= AxiLenW'(plan_q - 1'b1);
      end
    end
  end

  // Pass read beats to the checker, drop them after an abort
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q <= 1'b0;
      receive_left_q <= '0;
      img_valid_q <= 1'b0;
      img_data_q <= '0;
      img_err_q <= 1'b0;
      img_last_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
      img_valid_q <= read_beat && !abort_q && !fetch_abort_i;
      if (fetch_start_i) begin
        receive_left_q <= fetch_len_i[AxiAddrW-1:BeatBytesW];
      end else if (read_beat && receive_left_q != '0) begin
        receive_left_q <= receive_left_q - 1'b1;
      end
      if (read_beat) begin
        img_data_q <= m_axi_rdata_i;
        img_err_q  <= m_axi_rresp_i[1];
        img_last_q <= receive_left_q == BeatsW'(1);
      end
    end
  end

  // Escalation queue
  logic [EscQueueDepth-1:0][AxiDataW-1:0] header_q;
  logic [EscQueueDepth-1:0][RecordRounds-1:0][DetW-1:0] record_q;
  logic [EscQueueDepth-1:0] complete_q;
  logic [1:0] queued_q;
  logic fill_q;
  logic fill_active_q;
  logic [WinRoundW-1:0] fill_round_q;
  logic send_q;
  logic sending_q;
  logic [EscIndexW-1:0] prod_q;
  logic escalation_q;
  logic esc_drop_q;
  logic dma_err_q;

  // Write channel state
  logic awvalid_q;
  logic [AxiAddrW-1:0] awaddr_q;
  logic wvalid_q;
  logic [AxiDataW-1:0] wdata_q;
  logic [WordIndexW-1:0] word_q;
  logic bready_q;

  logic [EscIndexW:0] ring_next;
  logic [EscIndexW:0] full_slot;
  logic ring_full;
  logic record_start;
  logic record_take;
  logic record_drop;
  logic launch_write;
  logic write_beat;
  logic write_last;
  logic response;
  logic response_okay;
  logic [WordIndexW-1:0] word_next;
  logic [AxiDataW-1:0] word_data;

  // Test the ring with every queued record counted
  // The wrapped slot is compared as ring_next == cons + size, which takes the
  // subtract off the path into the record-take enables.
  logic [3:0][EscIndexW:0] slot_ahead;
  logic [EscIndexW:0] cons_wrapped;
  for (genvar ahead = 0; ahead < 4; ahead++) begin : g_ahead
    assign slot_ahead[ahead] = (EscIndexW + 1)'(prod_q) + (EscIndexW + 1)'(ahead + 1);
  end
  assign ring_next = slot_ahead[queued_q];
  assign cons_wrapped = (EscIndexW + 1)'(esc_cons_i) + (EscIndexW + 1)'(esc_size_i);
  assign full_slot = (ring_next >= (EscIndexW + 1)'(esc_size_i)) ? cons_wrapped
      : (EscIndexW + 1)'(esc_cons_i);
  assign ring_full = ring_next == full_slot;

  assign record_start = esc_i.valid && esc_i.first;
  assign record_take = record_start && esc_size_i != '0 && queued_q < 2'(EscQueueDepth)
      && !ring_full;
  assign record_drop = record_start && !record_take;

  assign launch_write = !sending_q && complete_q[send_q];
  assign write_beat = wvalid_q && m_axi_wready_i;
  assign write_last = word_q == WordIndexW'(EscRecordWords - 1);
  assign response = m_axi_bvalid_i && bready_q;
  assign response_okay = m_axi_bresp_i[1] == 1'b0;

  // Pick the next record word, header first, then two words per round
  assign word_next = launch_write ? '0 : word_q + 1'b1;
  always_comb begin
    logic [WinRoundW:0] data_word;
    data_word = word_next[WinRoundW:0] - 1'b1;
    if (word_next == '0) begin
      word_data = header_q[send_q];
    end else begin
      word_data = AxiDataW'(record_q[send_q][data_word[WinRoundW:1]][data_word[0]*Lanes+:Lanes]);
    end
  end

  // Fill the queue from the record beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_q <= '0;
      record_q <= '0;
      fill_q <= 1'b0;
      fill_active_q <= 1'b0;
      fill_round_q <= '0;
    end else if (run_i) begin
      fill_q <= 1'b0;
      fill_active_q <= 1'b0;
      fill_round_q <= '0;
    end else if (record_take) begin
      header_q[fill_q] <= AxiDataW'(esc_i.header);
      record_q[fill_q][0] <= esc_i.data;
      fill_active_q <= !esc_i.last;
      fill_round_q <= WinRoundW'(1);
      if (esc_i.last) begin
        fill_q <= !fill_q;
      end
    end else if (esc_i.valid && !esc_i.first && fill_active_q) begin
      record_q[fill_q][fill_round_q] <= esc_i.data;
      fill_round_q <= fill_round_q + 1'b1;
      if (esc_i.last) begin
        fill_active_q <= 1'b0;
        fill_q <= !fill_q;
      end
    end
  end

  // Track queued and completed records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_q <= '0;
      queued_q <= '0;
      send_q <= 1'b0;
      sending_q <= 1'b0;
      prod_q <= '0;
      escalation_q <= 1'b0;
      esc_drop_q <= 1'b0;
      dma_err_q <= 1'b0;
    end else begin
      escalation_q <= response && response_okay;
      dma_err_q <= response && !response_okay;
      esc_drop_q <= record_drop && !run_i;
      if (run_i) begin
        complete_q <= '0;
        queued_q <= '0;
        send_q <= 1'b0;
        sending_q <= 1'b0;
        prod_q <= '0;
      end else begin
        queued_q <= queued_q + 2'(record_take) - 2'(response);
        if (esc_i.valid && esc_i.last && (record_take || (fill_active_q && !esc_i.first))) begin
          complete_q[fill_q] <= 1'b1;
        end
        if (launch_write) begin
          sending_q <= 1'b1;
        end
        if (response) begin
          complete_q[send_q] <= 1'b0;
          send_q <= !send_q;
          sending_q <= 1'b0;
          if (response_okay) begin
            prod_q <= (prod_q + 1'b1 == esc_size_i) ? '0 : prod_q + 1'b1;
          end
        end
      end
    end
  end

  // Drive the write address and data channels
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_q <= 1'b0;
      awaddr_q <= '0;
      wvalid_q <= 1'b0;
      wdata_q <= '0;
      word_q <= '0;
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      if (m_axi_awready_i) begin
        awvalid_q <= 1'b0;
      end
      if (launch_write) begin
        awvalid_q <= 1'b1;
        awaddr_q <= esc_base_i + AxiAddrW'({prod_q, 8'h00});
        wvalid_q <= 1'b1;
        wdata_q <= word_data;
        word_q <= '0;
      end else if (write_beat) begin
        if (write_last) begin
          wvalid_q <= 1'b0;
        end else begin
          wdata_q <= word_data;
          word_q  <= word_next;
        end
      end
    end
  end

  // Drive the outputs
  assign img_valid_o = img_valid_q;
  assign img_data_o = img_data_q;
  assign img_err_o = img_err_q;
  assign img_last_o = img_last_q;
  assign fetch_busy_o = read_left_q != '0 || reads_q != '0 || img_valid_q;
  assign esc_prod_o = prod_q;
  assign escalation_o = escalation_q;
  assign esc_drop_o = esc_drop_q;
  assign dma_err_o = dma_err_q;
  assign idle_o = queued_q == '0 && !sending_q && !fetch_busy_o;

  assign m_axi_awid_o = WriteId;
  assign m_axi_awaddr_o = awaddr_q;
  assign m_axi_awlen_o = AxiLenW'(EscRecordWords - 1);
  assign m_axi_awsize_o = 3'(BeatBytesW);
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_awcache_o = CacheModifiable;
  assign m_axi_awprot_o = 3'b000;
  assign m_axi_awvalid_o = awvalid_q;
  assign m_axi_wdata_o = wdata_q;
  assign m_axi_wstrb_o = '1;
  assign m_axi_wlast_o = write_last;
  assign m_axi_wvalid_o = wvalid_q;
  assign m_axi_bready_o = bready_q;
  assign m_axi_arid_o = ReadId;
  assign m_axi_araddr_o = araddr_q;
  assign m_axi_arlen_o = arlen_q;
  assign m_axi_arsize_o = 3'(BeatBytesW);
  assign m_axi_arburst_o = BurstIncr;
  assign m_axi_arcache_o = CacheModifiable;
  assign m_axi_arprot_o = 3'b000;
  assign m_axi_arvalid_o = arvalid_q;
  assign m_axi_rready_o = rready_q;

  logic unused_inputs;
  assign unused_inputs = ^{m_axi_bid_i, m_axi_rid_i, m_axi_rresp_i[0], m_axi_bresp_i[0],
      fetch_len_i[BeatBytesW-1:0], esc_i.header.reserved};

`ifndef KAO_ASSERTIONS_OFF
  // Follow burst lengths to check RLAST
  logic [MaxReads-1:0][AxiLenW-1:0] expect_len_q;
  logic [1:0] expect_head_q;
  logic [1:0] expect_tail_q;
  logic [AxiLenW-1:0] expect_beat_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_len_q  <= '0;
      expect_head_q <= '0;
      expect_tail_q <= '0;
      expect_beat_q <= '0;
    end else begin
      if (arvalid_q && m_axi_arready_i) begin
        expect_len_q[expect_tail_q] <= arlen_q;
        expect_tail_q <= expect_tail_q + 1'b1;
      end
      if (read_beat) begin
        expect_beat_q <= m_axi_rlast_i ? '0 : expect_beat_q + 1'b1;
        if (m_axi_rlast_i) begin
          expect_head_q <= expect_head_q + 1'b1;
        end
      end
    end
  end
  `KAO_ASSERT(ReadLastMatchesLength,
              read_beat |-> m_axi_rlast_i == (expect_beat_q == expect_len_q[expect_head_q]))
`endif

  `KAO_ASSERT(ArHeld, arvalid_q && !m_axi_arready_i |=> arvalid_q && $stable(araddr_q) && $stable
                      (arlen_q))
  `KAO_ASSERT(AwHeld, awvalid_q && !m_axi_awready_i |=> awvalid_q && $stable(awaddr_q))
  `KAO_ASSERT(WHeld, wvalid_q && !m_axi_wready_i |=> wvalid_q && $stable(wdata_q) && $stable(word_q
                                                                                                ))
  `KAO_ASSERT(WriteLastOnFinalBeat,
              wvalid_q && m_axi_wlast_o |-> word_q == WordIndexW'(EscRecordWords - 1))
  `KAO_ASSERT(ReadWithinPage,
              arvalid_q |-> 13'(araddr_q[11:0]) + 13'({arlen_q, 3'b000}) + 13'd8 <= 13'd4096)
  `KAO_ASSERT(WriteWithinPage,
              awvalid_q |-> 13'(awaddr_q[11:0]) + 13'(8 * EscRecordWords) <= 13'd4096)
  `KAO_ASSERT(ReadsBounded, reads_q <= ReadCountW'(MaxReads))
  `KAO_ASSERT(ReadResponseExpected, read_beat |-> reads_q != '0 && m_axi_rid_i == ReadId)
  `KAO_ASSERT(WriteResponseExpected,
              response |-> sending_q && !awvalid_q && !wvalid_q && m_axi_bid_i == WriteId)
  `KAO_ASSERT(QueueBounded, queued_q <= 2'(EscQueueDepth))
  `KAO_ASSERT(RunWhileWriteIdle, run_i |-> !sending_q)
  `KAO_ASSERT(RecordBeatsInOrder,
              esc_i.valid && !esc_i.first && fill_active_q |-> fill_round_q != '0)
  `KAO_ASSERT_KNOWN(AxiValidKnown, {arvalid_q, awvalid_q, wvalid_q})
  `KAO_ASSERT(HeaderReservedZero, record_take |-> esc_i.header.reserved == '0)

  // Place STORE_ERR at header bit 55 and CORRELATED at bit 56
  localparam esc_header_t HeaderBit55 = esc_header_t'(64'h1 << 55);
  localparam esc_header_t HeaderBit56 = esc_header_t'(64'h1 << 56);
  `KAO_ASSERT_INIT(HeaderWidth, $bits(esc_header_t) == AxiDataW)
  `KAO_ASSERT_INIT(HeaderFlagBits, HeaderBit55.store_err && HeaderBit56.correlated)

endmodule
