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
    input  logic                                  ring_clear_i,
    input  esc_beat_t   [   Blocks-1:0]           esc_i,
    output logic        [   Blocks-1:0]           esc_ready_o,
    input  logic        [ AxiAddrW-1:0]           esc_base_i,
    input  logic        [EscIndexW-1:0]           esc_size_i,
    input  logic        [EscIndexW-1:0]           esc_cons_i,
    output logic        [EscIndexW-1:0]           esc_prod_o,
    output logic        [   Blocks-1:0]           escalation_o,
    output logic        [   Blocks-1:0]           esc_drop_o,
    output logic                                  dma_err_o,
    output logic        [   Blocks-1:0]           idle_o,
    output ecc_report_t                           ecc_o,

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

  // Escalation queue and ring writer
  logic [Blocks-1:0] esc_busy;

  kao_dma_queue u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ring_clear_i(ring_clear_i),
      .esc_i       (esc_i),
      .esc_ready_o (esc_ready_o),
      .esc_base_i  (esc_base_i),
      .esc_size_i  (esc_size_i),
      .esc_cons_i  (esc_cons_i),
      .esc_prod_o  (esc_prod_o),
      .escalation_o(escalation_o),
      .esc_drop_o  (esc_drop_o),
      .dma_err_o   (dma_err_o),
      .busy_o      (esc_busy),
      .ecc_o       (ecc_o),
      .awaddr_o    (m_axi_awaddr_o),
      .awvalid_o   (m_axi_awvalid_o),
      .awready_i   (m_axi_awready_i),
      .wdata_o     (m_axi_wdata_o),
      .wlast_o     (m_axi_wlast_o),
      .wvalid_o    (m_axi_wvalid_o),
      .wready_i    (m_axi_wready_i),
      .bresp_i     (m_axi_bresp_i),
      .bvalid_i    (m_axi_bvalid_i),
      .bready_o    (m_axi_bready_o)
  );

  // Drive the outputs
  assign img_valid_o = img_valid_q;
  assign img_data_o = img_data_q;
  assign img_err_o = img_err_q;
  assign img_last_o = img_last_q;
  assign fetch_busy_o = read_left_q != '0 || reads_q != '0 || img_valid_q;
  assign idle_o = ~esc_busy & ~{Blocks{fetch_busy_o}};

  assign m_axi_awid_o = WriteId;
  assign m_axi_awlen_o = AxiLenW'(EscRecordWords - 1);
  assign m_axi_awsize_o = 3'(BeatBytesW);
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_awcache_o = CacheModifiable;
  assign m_axi_awprot_o = 3'b000;
  assign m_axi_wstrb_o = '1;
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
      fetch_len_i[BeatBytesW-1:0]};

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
  `KAO_ASSERT(ReadWithinPage,
              arvalid_q |-> 13'(araddr_q[11:0]) + 13'({arlen_q, 3'b000}) + 13'd8 <= 13'd4096)
  `KAO_ASSERT(WriteWithinPage, m_axi_awvalid_o |->
              13'(m_axi_awaddr_o[11:0]) + 13'(8 * EscRecordWords) <= 13'd4096)
  `KAO_ASSERT(ReadsBounded, reads_q <= ReadCountW'(MaxReads))
  `KAO_ASSERT(ReadResponseExpected, read_beat |-> reads_q != '0 && m_axi_rid_i == ReadId)
  `KAO_ASSERT(WriteResponseId, m_axi_bvalid_i && m_axi_bready_o |-> m_axi_bid_i == WriteId)
  `KAO_ASSERT_KNOWN(AxiValidKnown, {arvalid_q, m_axi_awvalid_o, m_axi_wvalid_o})

endmodule
