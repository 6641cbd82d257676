// Stream ports of one code block

`timescale 1ps / 1ps

interface kao_tb_block_if
  import kao_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  // Syndrome stream
  logic                syn_tvalid = 1'b0;
  logic                syn_tready;
  logic [SynDataW-1:0] syn_tdata = '0;
  logic [SynUserW-1:0] syn_tuser = '0;
  logic                syn_tlast = 1'b0;

  // Frame stream
  logic                frm_tvalid;
  logic                frm_tready = 1'b0;
  logic [FrmDataW-1:0] frm_tdata;
  logic [FrmUserW-1:0] frm_tuser;
  logic                frm_tlast;

  // Sample in the preponed region. The drivers change their outputs on the falling edge,
  // so that no stimulus lands in the active region of the edge that the block, or its
  // gated clock, samples. Clocking-block outputs are not used because Verilator 5.052
  // loses a drive of a clockvar that another statement drove in the cycle before.
  clocking cb @(posedge clk_i);
    default input #1step;
    input syn_tready, frm_tvalid, frm_tdata, frm_tuser, frm_tlast;
  endclocking

endinterface
