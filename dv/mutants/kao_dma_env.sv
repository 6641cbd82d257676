// kao_dma equivalence harness

module kao_dma_env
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
    input  logic                        ring_clear_i,
    input  esc_beat_t   [   Blocks-1:0] esc_i,
    output logic        [   Blocks-1:0] esc_ready_o,
    input  logic        [ AxiAddrW-1:0] esc_base_i,
    input  logic        [EscIndexW-1:0] esc_size_i,
    input  logic        [EscIndexW-1:0] esc_cons_i,
    output logic        [EscIndexW-1:0] esc_prod_o,
    output logic        [   Blocks-1:0] escalation_o,
    output logic        [   Blocks-1:0] esc_drop_o,
    output logic                        dma_err_o,
    output logic        [   Blocks-1:0] idle_o,
    output ecc_report_t                 ecc_o,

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
    output logic                m_axi_arvalid_late_o,
    input  logic                m_axi_arready_i,

    // AXI4 read data
    input  logic [  AxiIdW-1:0] m_axi_rid_i,
    input  logic [AxiDataW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o
);

  logic issued_q;
  logic m_axi_arvalid_o;

  // Delay the read address valid by a cycle. eqy cuts every matched net, and a
  // port cut here would hide the launch from issued_q. A difference still shows
  // one cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_axi_arvalid_late_o <= 1'b0;
    end else begin
      m_axi_arvalid_late_o <= m_axi_arvalid_o;
    end
  end

  // Hold back read beats until the first read burst is issued
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= 1'b0;
    end else if (m_axi_arvalid_o && m_axi_arready_i) begin
      issued_q <= 1'b1;
    end
  end

  kao_dma u_dma (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .fetch_start_i(fetch_start_i),
      .fetch_base_i(fetch_base_i),
      .fetch_len_i(fetch_len_i),
      .fetch_abort_i(fetch_abort_i),
      .img_valid_o(img_valid_o),
      .img_data_o(img_data_o),
      .img_err_o(img_err_o),
      .img_last_o(img_last_o),
      .fetch_busy_o(fetch_busy_o),
      .ring_clear_i(ring_clear_i),
      .esc_i(esc_i),
      .esc_ready_o(esc_ready_o),
      .esc_base_i(esc_base_i),
      .esc_size_i(esc_size_i),
      .esc_cons_i(esc_cons_i),
      .esc_prod_o(esc_prod_o),
      .escalation_o(escalation_o),
      .esc_drop_o(esc_drop_o),
      .dma_err_o(dma_err_o),
      .idle_o(idle_o),
      .ecc_o(ecc_o),
      .m_axi_awid_o(m_axi_awid_o),
      .m_axi_awaddr_o(m_axi_awaddr_o),
      .m_axi_awlen_o(m_axi_awlen_o),
      .m_axi_awsize_o(m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o(m_axi_awprot_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o(m_axi_wdata_o),
      .m_axi_wstrb_o(m_axi_wstrb_o),
      .m_axi_wlast_o(m_axi_wlast_o),
      .m_axi_wvalid_o(m_axi_wvalid_o),
      .m_axi_wready_i(m_axi_wready_i),
      .m_axi_bid_i(m_axi_bid_i),
      .m_axi_bresp_i(m_axi_bresp_i),
      .m_axi_bvalid_i(m_axi_bvalid_i),
      .m_axi_bready_o(m_axi_bready_o),
      .m_axi_arid_o(m_axi_arid_o),
      .m_axi_araddr_o(m_axi_araddr_o),
      .m_axi_arlen_o(m_axi_arlen_o),
      .m_axi_arsize_o(m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o(m_axi_arprot_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i(m_axi_rid_i),
      .m_axi_rdata_i(m_axi_rdata_i),
      .m_axi_rresp_i(m_axi_rresp_i),
      .m_axi_rlast_i(m_axi_rlast_i),
      .m_axi_rvalid_i(m_axi_rvalid_i && issued_q),
      .m_axi_rready_o(m_axi_rready_o)
  );

endmodule
