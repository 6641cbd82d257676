// Gate-level reset check

`timescale 1ps / 1ps

module kao_gate_reset_tb;

  localparam integer HalfPeriod = 938;
  localparam integer ResetCycles = 8;
  localparam integer SettleCycles = 16;

  reg clk_i = 1'b0;
  reg rst_ni = 1'b1;

  // Control outputs
  wire pready_o;
  wire pslverr_o;
  wire syn_tready_o;
  wire frm_tvalid_o;
  wire m_axi_awvalid_o;
  wire m_axi_wvalid_o;
  wire m_axi_bready_o;
  wire m_axi_arvalid_o;
  wire m_axi_rready_o;
  wire irq_o;

  // Data outputs
  wire [31:0] prdata_o;
  wire [31:0] frm_tdata_o;
  wire [2:0] frm_tuser_o;
  wire frm_tlast_o;
  wire [1:0] m_axi_awid_o;
  wire [31:0] m_axi_awaddr_o;
  wire [7:0] m_axi_awlen_o;
  wire [2:0] m_axi_awsize_o;
  wire [1:0] m_axi_awburst_o;
  wire [3:0] m_axi_awcache_o;
  wire [2:0] m_axi_awprot_o;
  wire [63:0] m_axi_wdata_o;
  wire [7:0] m_axi_wstrb_o;
  wire m_axi_wlast_o;
  wire [1:0] m_axi_arid_o;
  wire [31:0] m_axi_araddr_o;
  wire [7:0] m_axi_arlen_o;
  wire [2:0] m_axi_arsize_o;
  wire [1:0] m_axi_arburst_o;
  wire [3:0] m_axi_arcache_o;
  wire [2:0] m_axi_arprot_o;

  wire [9:0] control = {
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

  always #HalfPeriod clk_i = ~clk_i;

  // Every input but the reset is held idle and known
  kao_top u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .test_en_i      (1'b0),
      .psel_i         (1'b0),
      .penable_i      (1'b0),
      .pwrite_i       (1'b0),
      .paddr_i        (12'h000),
      .pwdata_i       (32'h0),
      .pstrb_i        (4'h0),
      .pprot_i        (3'h0),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .syn_tvalid_i   (1'b0),
      .syn_tready_o   (syn_tready_o),
      .syn_tdata_i    (128'h0),
      .syn_tuser_i    (19'h0),
      .syn_tlast_i    (1'b0),
      .frm_tvalid_o   (frm_tvalid_o),
      .frm_tready_i   (1'b1),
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
      .m_axi_awready_i(1'b0),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (1'b0),
      .m_axi_bid_i    (2'h0),
      .m_axi_bresp_i  (2'h0),
      .m_axi_bvalid_i (1'b0),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(1'b0),
      .m_axi_rid_i    (2'h0),
      .m_axi_rdata_i  (64'h0),
      .m_axi_rresp_i  (2'h0),
      .m_axi_rlast_i  (1'b0),
      .m_axi_rvalid_i (1'b0),
      .m_axi_rready_o (m_axi_rready_o),
      .irq_o          (irq_o)
  );

  integer cycle;
  integer errors = 0;

  initial begin
    // Start from X with the clock running, then pulse the reset
    $display("reset: control outputs at time 0: %b", control);
    repeat (2) @(posedge clk_i);
    #(HalfPeriod / 2) rst_ni = 1'b0;
    repeat (ResetCycles) @(posedge clk_i);
    $display("reset: control outputs in reset: %b", control);
    #(HalfPeriod / 2) rst_ni = 1'b1;

    // Check every cycle after the release
    for (cycle = 0; cycle < SettleCycles; cycle = cycle + 1) begin
      @(negedge clk_i);
      if (^control === 1'bx) begin
        $display("reset: cycle %0d after release, control outputs %b", cycle, control);
        errors = errors + 1;
      end
    end

    // Nothing is requested, so every valid and the interrupt stay low
    if ({frm_tvalid_o, m_axi_awvalid_o, m_axi_wvalid_o, m_axi_arvalid_o, irq_o} !== 5'b0) begin
      $display("reset: a valid or the interrupt is set while idle");
      errors = errors + 1;
    end
    $display("reset: control outputs after release: %b", control);
    if (errors == 0) begin
      $display("PASS kao_gate_reset_tb");
    end else begin
      $display("FAIL kao_gate_reset_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
