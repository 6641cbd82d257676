// Netlist instance of the gate-level testbenches

// APB outputs
wire [31:0] prdata_o;
wire pready_o;
wire pslverr_o;

// Stream outputs, one slice per block
wire [Blocks-1:0] syn_tready_o;
wire [Blocks-1:0] frm_tvalid_o;
wire [32*Blocks-1:0] frm_tdata_o;
wire [3*Blocks-1:0] frm_tuser_o;
wire [Blocks-1:0] frm_tlast_o;

// AXI4 manager outputs
wire [1:0] m_axi_awid_o;
wire [31:0] m_axi_awaddr_o;
wire [7:0] m_axi_awlen_o;
wire [2:0] m_axi_awsize_o;
wire [1:0] m_axi_awburst_o;
wire [3:0] m_axi_awcache_o;
wire [2:0] m_axi_awprot_o;
wire m_axi_awvalid_o;
wire [63:0] m_axi_wdata_o;
wire [7:0] m_axi_wstrb_o;
wire m_axi_wlast_o;
wire m_axi_wvalid_o;
wire m_axi_bready_o;
wire [1:0] m_axi_arid_o;
wire [31:0] m_axi_araddr_o;
wire [7:0] m_axi_arlen_o;
wire [2:0] m_axi_arsize_o;
wire [1:0] m_axi_arburst_o;
wire [3:0] m_axi_arcache_o;
wire [2:0] m_axi_arprot_o;
wire m_axi_arvalid_o;
wire m_axi_rready_o;
wire irq_o;

// Handshake outputs and the interrupt
wire [7+2*Blocks:0] control = {
  pready_o,
  pslverr_o,
  syn_tready_o,
  frm_tvalid_o,
  m_axi_awvalid_o,
  m_axi_wvalid_o,
  m_axi_bready_o,
  m_axi_arvalid_o,
  m_axi_rready_o,
  irq_o
};

// Every input is a signal of the same name in the including testbench
kao_top u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .test_en_i      (test_en_i),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .paddr_i        (paddr_i),
    .pwdata_i       (pwdata_i),
    .pstrb_i        (pstrb_i),
    .pprot_i        (pprot_i),
    .prdata_o       (prdata_o),
    .pready_o       (pready_o),
    .pslverr_o      (pslverr_o),
    .syn_tvalid_i   (syn_tvalid_i),
    .syn_tready_o   (syn_tready_o),
    .syn_tdata_i    (syn_tdata_i),
    .syn_tuser_i    (syn_tuser_i),
    .syn_tlast_i    (syn_tlast_i),
    .frm_tvalid_o   (frm_tvalid_o),
    .frm_tready_i   (frm_tready_i),
    .frm_tdata_o    (frm_tdata_o),
    .frm_tuser_o    (frm_tuser_o),
    .frm_tlast_o    (frm_tlast_o),
    .m_axi_awid_o   (m_axi_awid_o),
    .m_axi_awaddr_o (m_axi_awaddr_o),
    .m_axi_awlen_o  (m_axi_awlen_o),
    .m_axi_awsize_o (m_axi_awsize_o),
    .m_axi_awburst_o(m_axi_awburst_o),
    .m_axi_awcache_o(m_axi_awcache_o),
    .m_axi_awprot_o (m_axi_awprot_o),
    .m_axi_awvalid_o(m_axi_awvalid_o),
    .m_axi_awready_i(m_axi_awready_i),
    .m_axi_wdata_o  (m_axi_wdata_o),
    .m_axi_wstrb_o  (m_axi_wstrb_o),
    .m_axi_wlast_o  (m_axi_wlast_o),
    .m_axi_wvalid_o (m_axi_wvalid_o),
    .m_axi_wready_i (m_axi_wready_i),
    .m_axi_bid_i    (m_axi_bid_i),
    .m_axi_bresp_i  (m_axi_bresp_i),
    .m_axi_bvalid_i (m_axi_bvalid_i),
    .m_axi_bready_o (m_axi_bready_o),
    .m_axi_arid_o   (m_axi_arid_o),
    .m_axi_araddr_o (m_axi_araddr_o),
    .m_axi_arlen_o  (m_axi_arlen_o),
    .m_axi_arsize_o (m_axi_arsize_o),
    .m_axi_arburst_o(m_axi_arburst_o),
    .m_axi_arcache_o(m_axi_arcache_o),
    .m_axi_arprot_o (m_axi_arprot_o),
    .m_axi_arvalid_o(m_axi_arvalid_o),
    .m_axi_arready_i(m_axi_arready_i),
    .m_axi_rid_i    (m_axi_rid_i),
    .m_axi_rdata_i  (m_axi_rdata_i),
    .m_axi_rresp_i  (m_axi_rresp_i),
    .m_axi_rlast_i  (m_axi_rlast_i),
    .m_axi_rvalid_i (m_axi_rvalid_i),
    .m_axi_rready_o (m_axi_rready_o),
    .irq_o          (irq_o)
);
