// Arbiter fairness proof harness

module kao_arb_props #(
    parameter int unsigned Requesters = 2
) (
    input logic clk_i,

    input logic [Requesters-1:0] req_i,
    input logic                  advance_i
);

  localparam int unsigned WaitW = $clog2(Requesters + 1);
  localparam int unsigned DistanceW = $clog2(Requesters + 1) + 1;

  // Release reset after the first cycle
  logic rst_ni;
  logic reset_done_q = 1'b0;

  always_ff @(posedge clk_i) begin
    reset_done_q <= 1'b1;
  end

  assign rst_ni = reset_done_q;

  logic [Requesters-1:0] grant;
  logic grant_valid;

  kao_sched_arb #(
      .Requesters(Requesters)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (req_i),
      .advance_i    (advance_i),
      .grant_o      (grant),
      .grant_valid_o(grant_valid)
  );

  // Count the grants to others while each requester waits
  logic [Requesters-1:0][WaitW-1:0] waited_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      waited_q <= '0;
    end else begin
      for (int unsigned r = 0; r < Requesters; r++) begin
        if (!req_i[r] || (advance_i && grant[r])) begin
          waited_q[r] <= '0;
        end else if (advance_i && grant_valid) begin
          waited_q[r] <= waited_q[r] + 1'b1;
        end
      end
    end
  end

  // Count the steps from the last grant to each requester, Requesters when it is the last
  logic [Requesters-1:0] after;
  logic [Requesters-1:0][DistanceW-1:0] distance;

  assign after = u_arb.after_q;

  always_comb begin
    for (int unsigned r = 0; r < Requesters; r++) begin
      distance[r] = '0;
      for (int unsigned k = 0; k < Requesters; k++) begin
        if (after[r] ? (k <= r && after[k]) : (after[k] || k <= r)) begin
          distance[r] = distance[r] + 1'b1;
        end
      end
    end
  end

  // Check the grant (GrantOneHot and NoGrantIdle in kao_sched_arb)
  always_comb begin
    if (rst_ni) begin
      assert (grant_valid == |req_i);
      assert ((grant & ~req_i) == '0);
      assert (!grant_valid || (grant != '0 && (grant & (grant - 1'b1)) == '0));
      assert (grant_valid || grant == '0);
    end
  end

  // Check the wait bound (GrantedWithinOthers in kao_sched_arb)
  for (genvar r = 0; r < Requesters; r++) begin : g_fair
    GrantedWithinOthers :
    assert property (@(posedge clk_i) !rst_ni ||
                     !(req_i[r] && waited_q[r] == WaitW'(Requesters - 1)) || grant[r]);

    // Strengthen the induction
    WaitWithinDistance :
    assert property (@(posedge clk_i) !rst_ni ||
                     DistanceW'(waited_q[r]) + distance[r] <= DistanceW'(Requesters));
    if (r + 1 < Requesters) begin : g_thermometer
      MaskThermometer :
      assert property (@(posedge clk_i) !rst_ni || !after[r] || after[r+1]);
    end
  end

endmodule
