// Round-robin arbiter

`include "kao_assert.svh"

module kao_sched_arb #(
    parameter int unsigned Requesters = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [Requesters-1:0] req_i,
    input  logic                  advance_i,
    output logic [Requesters-1:0] grant_o,
    output logic                  grant_valid_o
);

  // Requesters after the last granted one, in a register
  // The mask is loaded with the grant, so the grant itself is one find-first over the
  // masked requests. Reset makes requester 0 the first to win.
  logic [Requesters-1:0] after_q, after_d;

  // Find the first requester after the last grant, wrapping to the lowest one
  logic [Requesters-1:0] req_after;
  logic [Requesters-1:0] first_after;
  logic [Requesters-1:0] first_any;

  assign req_after = req_i & after_q;

  always_comb begin
    first_after = '0;
    first_any   = '0;
    for (int r = Requesters - 1; r >= 0; r--) begin
      if (req_after[r]) begin
        first_after = '0;
        first_after[r] = 1'b1;
      end
      if (req_i[r]) begin
        first_any = '0;
        first_any[r] = 1'b1;
      end
    end
  end

  assign grant_o = |req_after ? first_after : first_any;
  assign grant_valid_o = |req_i;

  // Move the mask past the grant
  always_comb begin
    after_d = '0;
    for (int unsigned r = 1; r < Requesters; r++) begin
      after_d[r] = after_d[r-1] | grant_o[r-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_q <= '1;
    end else if (advance_i && grant_valid_o) begin
      after_q <= after_d;
    end
  end

  // Assertions

  `KAO_ASSERT_INIT(ArbSize, Requesters >= 2)
  `KAO_ASSERT_KNOWN(GrantKnown, {grant_valid_o, grant_o})
  `KAO_ASSERT(GrantOneHot, grant_valid_o |-> $onehot(grant_o) && (grant_o & ~req_i) == '0)
  `KAO_ASSERT(NoGrantIdle, !grant_valid_o |-> grant_o == '0)

`ifndef KAO_ASSERTIONS_OFF
  // Count the grants to others while each requester waits
  localparam int unsigned WaitW = $clog2(Requesters + 1);

  logic [Requesters-1:0][WaitW-1:0] waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
    end else begin
      for (int unsigned r = 0; r < Requesters; r++) begin
        if (!req_i[r] || (advance_i && grant_o[r])) begin
          waited_q[r] <= '0;
        end else if (advance_i && grant_valid_o) begin
          waited_q[r] <= waited_q[r] + 1'b1;
        end
      end
    end
  end

  for (genvar r = 0; r < Requesters; r++) begin : g_fair
    `KAO_ASSERT(GrantedWithinOthers,
                req_i[r] && waited_q[r] == WaitW'(Requesters - 1) |-> grant_o[r])
  end
`endif

endmodule
