// Edge datapath cover points

`include "kao_assert.svh"

module kao_cov_post
  import kao_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Issue, stage 0
    input beat_t beat_i,

    // Q formation, stage 5
    input beat_t                                                q_beat_i,
    input logic  [Lanes-1:0]                                    q_lane_mask_i,
    input logic  [Slots-1:0][             Lanes-1:0][PostW-1:0] q_post_i,
    input logic  [Lanes-1:0][2*MagW+EdgeW+Slots-1:0]            q_edge_i
);

  localparam int unsigned WideW = PostW + 2;

  // Old message of one beat and lane, laid out as in the datapath
  typedef struct packed {
    logic [MagW-1:0]  min1;
    logic [MagW-1:0]  min2;
    logic [EdgeW-1:0] index;
    logic [Slots-1:0] sign;
  } edge_row_t;

  // Find a repeated column within a layer
  logic [Slots-1:0] merge_slot;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      merge_slot[slot] = beat_i.slot[slot].valid && beat_i.slot[slot].merge_next;
    end
  end

  // Find P_old - R_old outside the posterior range
  logic saturated;

  always_comb begin
    saturated = 1'b0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      edge_row_t row;
      row = q_edge_i[lane];
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        logic signed [WideW-1:0] posterior;
        logic signed [WideW-1:0] message;
        logic signed [WideW-1:0] difference;
        posterior = WideW'($signed(q_post_i[slot][lane]));
        message   = WideW'(row.index == {q_beat_i.beat, SlotW'(slot)} ? row.min2 : row.min1);
        if (row.sign[slot]) begin
          message = -message;
        end
        difference = posterior - message;
        if (q_beat_i.valid && q_beat_i.kind == BeatLayer && q_beat_i.slot[slot].valid &&
            q_lane_mask_i[lane] && (difference > WideW'(PostMax) || difference < -WideW'(PostMax)))
        begin
          saturated = 1'b1;
        end
      end
    end
  end

  // Cover the merge and the saturation
  `KAO_COVER(ColumnMerge, beat_i.valid && beat_i.kind == BeatLayer && |merge_slot)
  `KAO_COVER(QSaturated, saturated)

  // Cover beats of two blocks issued back to back
  if (Blocks > 1) begin : g_blocks
    logic previous_valid_q;
    block_t previous_block_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        previous_valid_q <= 1'b0;
        previous_block_q <= '0;
      end else begin
        previous_valid_q <= beat_i.valid;
        previous_block_q <= ctx_block(beat_i.ctx);
      end
    end

    `KAO_COVER(BlocksInterleaved,
               beat_i.valid && previous_valid_q && ctx_block(beat_i.ctx) != previous_block_q)
  end

endmodule

bind kao_post_fwd kao_cov_post u_cov (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .beat_i       (beat_i),
    .q_beat_i     (beat_q[StageQ]),
    .q_lane_mask_i(lane_mask_5),
    .q_post_i     (post_q[StageQ]),
    .q_edge_i     (edge_q[StageQ])
);
