// Gate-level reset check

`timescale 1ps / 1ps

`ifndef KAO_BLOCKS
`define KAO_BLOCKS 1
`endif

module kao_gate_reset_tb;

  localparam integer Blocks = `KAO_BLOCKS;
  localparam integer HalfPeriod = 938;
  localparam integer ResetCycles = 8;
  localparam integer SettleCycles = 16;

  reg clk_i = 1'b0;
  reg rst_ni = 1'b1;

  // Hold every other input idle and known
  wire test_en_i = 1'b0;
  wire psel_i = 1'b0;
  wire penable_i = 1'b0;
  wire pwrite_i = 1'b0;
  wire [11:0] paddr_i = 12'h000;
  wire [31:0] pwdata_i = 32'h0;
  wire [3:0] pstrb_i = 4'h0;
  wire [2:0] pprot_i = 3'h0;
  wire [Blocks-1:0] syn_tvalid_i = {Blocks{1'b0}};
  wire [128*Blocks-1:0] syn_tdata_i = {128 * Blocks{1'b0}};
  wire [19*Blocks-1:0] syn_tuser_i = {19 * Blocks{1'b0}};
  wire [Blocks-1:0] syn_tlast_i = {Blocks{1'b0}};
  wire [Blocks-1:0] frm_tready_i = {Blocks{1'b1}};
  wire m_axi_awready_i = 1'b0;
  wire m_axi_wready_i = 1'b0;
  wire [1:0] m_axi_bid_i = 2'h0;
  wire [1:0] m_axi_bresp_i = 2'h0;
  wire m_axi_bvalid_i = 1'b0;
  wire m_axi_arready_i = 1'b0;
  wire [1:0] m_axi_rid_i = 2'h0;
  wire [63:0] m_axi_rdata_i = 64'h0;
  wire [1:0] m_axi_rresp_i = 2'h0;
  wire m_axi_rlast_i = 1'b0;
  wire m_axi_rvalid_i = 1'b0;

  `include "kao_gate_dut.svh"

  always #HalfPeriod clk_i = ~clk_i;

  integer cycle;
  integer errors = 0;

  initial begin
    // Start from X with the clock running, then pulse the reset
    $display("reset: %0d blocks, control outputs at time 0: %b", Blocks, control);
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
    if ({frm_tvalid_o, m_axi_awvalid_o, m_axi_wvalid_o, m_axi_arvalid_o, irq_o} !== 0) begin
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
