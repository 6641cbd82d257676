// Convergence and skip detection

`include "kao_assert.svh"

module kao_conv
  import kao_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Engine events
    input parity_ev_t parity_i,
    input write_ev_t  write_i,

    // Verdicts and write drop
    output logic                verdict_valid_o,
    output ctx_t                verdict_ctx_o,
    output logic                verdict_converged_o,
    output logic [  ScoreW-1:0] verdict_score_o,
    output logic [Contexts-1:0] drop_o,

    // All-zero window skip
    input  window_t [Contexts-1:0]                win_i,
    input  logic    [Contexts-1:0][WinRounds-1:0] round_nonzero_i,
    output logic    [Contexts-1:0]                skip_o
);

  localparam int unsigned Sets = Contexts * 2;
  localparam int unsigned SetIndexW = $clog2(Sets);
  localparam int unsigned GroupLanes = 8;
  localparam int unsigned Groups = (Lanes + GroupLanes - 1) / GroupLanes;
  localparam int unsigned GroupCountW = $clog2(GroupLanes + 1);
  localparam int unsigned LayerCountW = $clog2(Lanes + 1);

  // Flag sets, indexed by context and iteration tag
  logic [     Sets-1:0] fail_q;
  logic [     Sets-1:0] fail_d;
  logic [     Sets-1:0] flip_q;
  logic [     Sets-1:0] flip_d;
  logic [     Sets-1:0] armed_q;
  logic [     Sets-1:0] armed_d;

  logic [    Lanes-1:0] layer_parity_q;
  logic [    Lanes-1:0] layer_parity_d;
  logic                 layer_open_q;

  logic [SetIndexW-1:0] parity_set;
  logic [SetIndexW-1:0] write_set;
  logic                 start_set;
  logic                 layer_fail;
  logic                 layer_write;
  logic                 verdict;
  logic                 report;
  logic                 converged;
  logic                 inject;

  logic                 verdict_valid_q;
  ctx_t                 verdict_ctx_q;
  logic                 verdict_converged_q;
  logic [   ScoreW-1:0] verdict_score_q;
  logic [ Contexts-1:0] drop_q;
  logic [ Contexts-1:0] drop_d;

  // Accumulate the read-time parity
  assign parity_set = {parity_i.ctx, parity_i.iter_tag};
  assign start_set = parity_i.valid & armed_q[parity_set];
  assign layer_parity_d = (parity_i.first ? '0 : layer_parity_q) ^ parity_i.parity;
  assign layer_fail = parity_i.valid & parity_i.last & (|layer_parity_d);

  // Decode the write event
  assign write_set = {write_i.ctx, write_i.iter_tag};
  assign layer_write = write_i.valid & (write_i.kind == BeatLayer);
  assign verdict = layer_write & write_i.iter_last;
  assign converged = ~fail_q[write_set] & ~flip_q[write_set] & ~write_i.flip;
  assign report = verdict & ~drop_q[write_i.ctx];
  assign inject = write_i.valid & (write_i.kind == BeatInject);

  // Update the flag sets
  // A set clears at the first parity event after its verdict, which is the
  // first beat of the next iteration with the same tag.
  always_comb begin
    fail_d  = fail_q;
    flip_d  = flip_q;
    armed_d = armed_q;
    if (start_set) begin
      fail_d[parity_set]  = 1'b0;
      flip_d[parity_set]  = 1'b0;
      armed_d[parity_set] = 1'b0;
    end
    if (layer_fail) begin
      fail_d[parity_set] = 1'b1;
    end
    if (layer_write && write_i.flip) begin
      flip_d[write_set] = 1'b1;
    end
    if (verdict) begin
      armed_d[write_set] = 1'b1;
    end
    // Arm both sets at the first injection write after a converged verdict. The iteration issued
    // ahead of that verdict is abandoned, so its set would otherwise keep its flags unarmed.
    if (inject && drop_q[write_i.ctx]) begin
      armed_d[{write_i.ctx, 1'b0}] = 1'b1;
      armed_d[{write_i.ctx, 1'b1}] = 1'b1;
    end
  end

  // Count the failing lanes of each layer
  // The count trails the parity event by three cycles. The set it lands in
  // cannot restart before its verdict, which is at least seven cycles later.
  typedef struct packed {
    logic valid;
    logic [SetIndexW-1:0] set;
  } score_tag_t;

  score_tag_t score_tag_q;
  score_tag_t sum_tag_q;
  logic [Groups-1:0][GroupCountW-1:0] group_count_d;
  logic [Groups-1:0][GroupCountW-1:0] group_count_q;
  logic [LayerCountW-1:0] layer_count_d;
  logic [LayerCountW-1:0] layer_count_q;
  logic [Sets-1:0][ScoreW-1:0] score_q;
  logic [Sets-1:0][ScoreW-1:0] score_d;

  always_comb begin
    logic [Groups*GroupLanes-1:0] lanes;
    lanes = (Groups * GroupLanes)'(layer_parity_d);
    for (int unsigned g = 0; g < Groups; g++) begin
      group_count_d[g] = '0;
      for (int unsigned b = 0; b < GroupLanes; b++) begin
        group_count_d[g] = group_count_d[g] + GroupCountW'(lanes[g*GroupLanes+b]);
      end
    end
  end

  always_comb begin
    layer_count_d = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      layer_count_d = layer_count_d + LayerCountW'(group_count_q[g]);
    end
  end

  // Clear the score with its flag set, then add each layer count
  always_comb begin
    score_d = score_q;
    if (start_set) begin
      score_d[parity_set] = '0;
    end
    if (sum_tag_q.valid) begin
      score_d[sum_tag_q.set] = score_d[sum_tag_q.set] + ScoreW'(layer_count_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      score_tag_q   <= '0;
      sum_tag_q     <= '0;
      group_count_q <= '0;
      layer_count_q <= '0;
      score_q       <= '0;
    end else begin
      score_tag_q.valid <= parity_i.valid & parity_i.last;
      score_tag_q.set   <= parity_set;
      sum_tag_q         <= score_tag_q;
      score_q           <= score_d;
      if (parity_i.valid && parity_i.last) begin
        group_count_q <= group_count_d;
      end
      if (score_tag_q.valid) begin
        layer_count_q <= layer_count_d;
      end
    end
  end

  // Set and clear the drop flags
  always_comb begin
    drop_d = drop_q;
    if (report && converged) begin
      drop_d[write_i.ctx] = 1'b1;
    end
    if (inject) begin
      drop_d[write_i.ctx] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q              <= '0;
      flip_q              <= '0;
      armed_q             <= '1;
      layer_parity_q      <= '0;
      layer_open_q        <= 1'b0;
      verdict_valid_q     <= 1'b0;
      verdict_ctx_q       <= '0;
      verdict_converged_q <= 1'b0;
      verdict_score_q     <= '0;
      drop_q              <= '0;
    end else begin
      fail_q          <= fail_d;
      flip_q          <= flip_d;
      armed_q         <= armed_d;
      verdict_valid_q <= report;
      drop_q          <= drop_d;
      if (parity_i.valid) begin
        layer_parity_q <= layer_parity_d;
        layer_open_q   <= ~parity_i.last;
      end
      if (report) begin
        verdict_ctx_q       <= write_i.ctx;
        verdict_converged_q <= converged;
        verdict_score_q     <= score_q[write_set];
      end
    end
  end

  assign verdict_valid_o     = verdict_valid_q;
  assign verdict_ctx_o       = verdict_ctx_q;
  assign verdict_converged_o = verdict_converged_q;
  assign verdict_score_o     = verdict_score_q;
  assign drop_o              = drop_q;

  // Skip a window with no detector set in any round it holds
  for (genvar ctx = 0; ctx < Contexts; ctx++) begin : g_skip
    logic [WinRounds-1:0] held;

    always_comb begin
      for (int unsigned round = 0; round < WinRounds; round++) begin
        held[round] = (WinRoundW + 1)'(round) < win_i[ctx].rounds;
      end
    end

    assign skip_o[ctx] = ~|(round_nonzero_i[ctx] & held);
  end

  `KAO_ASSERT_KNOWN(ParityValidKnown, parity_i.valid)
  `KAO_ASSERT_KNOWN(WriteValidKnown, write_i.valid)
  `KAO_ASSERT(ParityKnown, parity_i.valid |-> !$isunknown(parity_i))
  `KAO_ASSERT(WriteKnown, write_i.valid |-> !$isunknown(write_i))
  `KAO_ASSERT(ParityHasFirst, parity_i.valid && !parity_i.first |-> layer_open_q)
  `KAO_ASSERT(ParityFirstAfterLast, parity_i.valid && parity_i.first |-> !layer_open_q)
  `KAO_ASSERT(SetStartsAtFirstBeat, start_set |-> parity_i.first)
  `KAO_ASSERT(VerdictAfterParity, verdict |-> !armed_q[write_set])
  `KAO_ASSERT(IterLastOnLayerBeat, write_i.valid && write_i.iter_last |-> write_i.kind == BeatLayer)
  `KAO_ASSERT(VerdictAtIterLast, verdict_valid_o |-> $past
                                 (write_i.valid && write_i.kind == BeatLayer && write_i.iter_last))
  `KAO_ASSERT_NEVER(
      ScoreLateAtVerdict,
      verdict && ((score_tag_q.valid && score_tag_q.set == write_set) || (sum_tag_q.valid && sum_tag_q.set == write_set)))
  `KAO_ASSERT(ScoreZeroWhenConverged,
              verdict_valid_o && verdict_converged_o |-> verdict_score_o == '0)
  `KAO_ASSERT(DropOnConvergedVerdict,
              verdict_valid_o && verdict_converged_o |-> drop_o[verdict_ctx_o])

  for (genvar ctx = 0; ctx < Contexts; ctx++) begin : g_drop_check
    logic verdict_here;
    logic inject_here;
    assign verdict_here = verdict_valid_o & (verdict_ctx_o == CtxW'(ctx));
    assign inject_here  = inject & (write_i.ctx == CtxW'(ctx));
`ifndef SYNTHESIS
    // Hold the previous drop flag in flops with the block's reset. A reset taken
    // while the engine clock is gated off has no edge for $past or |=> to see.
    logic dropped_q;
    logic keep_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dropped_q <= 1'b0;
        keep_q <= 1'b0;
      end else begin
        dropped_q <= drop_o[ctx];
        keep_q <= drop_o[ctx] & ~inject_here;
      end
    end

    `KAO_ASSERT(NoVerdictWhileDropped, verdict_here |-> !dropped_q)
    `KAO_ASSERT(DropHoldsUntilInjection, keep_q |-> drop_o[ctx])
`endif
  end

  `KAO_ASSERT_KNOWN(VerdictKnown, {verdict_valid_o, drop_o})
  `KAO_ASSERT(VerdictFieldsKnown, verdict_valid_o |-> !$isunknown({verdict_ctx_o,
                                                                   verdict_converged_o}))

endmodule
