// Reset synchronizer

`include "kao_assert.svh"

module kao_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic test_en_i,
    output logic rst_no,
    output logic port_en_o
);

  logic [2:0] sync_q;
  logic port_en_q;

  // Assert at once, release after three edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[1:0], 1'b1};
    end
  end

  // Open the port enable with the last stage
  // Build it as a flop that only sets, because a plain copy of sync_q[2] has
  // the same input and Yosys merges the two onto the reset net. It samples the
  // second stage, so the first stage, the only one that can go metastable,
  // drives a single flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_en_q <= 1'b0;
    end else if (sync_q[1]) begin
      port_en_q <= 1'b1;
    end
  end

  // Pass the raw reset through in scan mode
  assign rst_no = test_en_i ? rst_ni : sync_q[2];
  assign port_en_o = test_en_i ? rst_ni : port_en_q;

  `KAO_ASSERT_KNOWN_CLK(TestEnKnown, test_en_i, clk_i, 1'b1)
  `KAO_ASSERT_CLK(HeldWhileReset, !rst_ni && !test_en_i |-> !rst_no, clk_i, 1'b1)
  `KAO_ASSERT_CLK(ReleaseAfterThree, $rose(rst_no) && !test_en_i |-> $past(rst_ni, 1) && $past
                                     (rst_ni, 2) && $past(rst_ni, 3), clk_i, 1'b1)
  `KAO_ASSERT_CLK(PortsClosedInReset, !rst_ni |-> !port_en_o, clk_i, 1'b1)
  `KAO_ASSERT_CLK(PortsFollowReset, port_en_o == rst_no, clk_i, 1'b1)

endmodule
