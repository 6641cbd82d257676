// Residual forward cover points

`include "kao_assert.svh"

module kao_cov_window
  import kao_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    run_i,
    input basis_e                  mem_basis_i,
    input logic                    release_valid_i,
    input logic                    release_ctx_i,
    input esc_header_t             release_header_i,
    input logic        [Bases-1:0] win_valid_i,
    input logic        [Bases-1:0] win_ready_i,
    input window_t     [Bases-1:0] win_i,
    input logic        [ BlockW:0] running_blocks_i,
    input logic        [Bases-1:0] deadline_hit_i,
    input logic                    esc_active_i,
    input logic                    esc_valid_i
);

  // Find releases that forward a residual
  logic forward;
  assign forward = release_valid_i && release_header_i.flags.unconverged &&
      !release_header_i.flags.final_window;

  // Remember which window each basis forwarded into
  logic [Bases-1:0] forwarded_q;
  logic [Bases-1:0][WindowW-1:0] target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forwarded_q <= '0;
      target_q <= '0;
    end else if (run_i) begin
      forwarded_q <= '0;
    end else begin
      for (int unsigned basis = 0; basis < Bases; basis++) begin
        if (release_valid_i && release_ctx_i == 1'(basis)) begin
          forwarded_q[basis] <= forward;
          target_q[basis] <= release_header_i.window + WindowW'(1);
        end
      end
    end
  end

  // Find a forwarded window handed over as the final window of its basis
  logic into_final;

  always_comb begin
    into_final = 1'b0;
    for (int unsigned basis = 0; basis < Bases; basis++) begin
      if (win_valid_i[basis] && win_ready_i[basis] && win_i[basis].final_window &&
          forwarded_q[basis] && win_i[basis].index == target_q[basis]) begin
        into_final = 1'b1;
      end
    end
  end

  // Cover forwarding windows of each basis
  `KAO_COVER(ForwardX, forward && !release_ctx_i)
  `KAO_COVER(ForwardZ, forward && release_ctx_i)

  // Cover the forward out of a first window whose round 0 has no detectors
  `KAO_COVER(ForwardWithoutRound0,
             forward && release_header_i.window == '0 && basis_e'(release_ctx_i) != mem_basis_i)

  // Cover a forward walk into the final window
  `KAO_COVER(ForwardIntoFinal, into_final)

  // Cover a deadline cut under a budget shared with other blocks
  `KAO_COVER(DeadlineShared, deadline_hit_i != '0 && running_blocks_i > (BlockW + 1)'(1))

  // Cover a record held back until its grant
  `KAO_COVER(RecordAwaitsGrant, esc_active_i && !esc_valid_i)

endmodule

bind kao_window kao_cov_window u_cov (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .run_i           (run_i),
    .mem_basis_i     (mem_basis_i),
    .release_valid_i (release_valid_i),
    .release_ctx_i   (release_ctx_i),
    .release_header_i(release_header_i),
    .win_valid_i     (win_valid_o),
    .win_ready_i     (win_ready_i),
    .win_i           (win_o),
    .running_blocks_i(running_blocks_i),
    .deadline_hit_i  (deadline_hit_o),
    .esc_active_i    (esc_active_q),
    .esc_valid_i     (esc_o.valid)
);
