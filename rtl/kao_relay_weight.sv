// Pass beat weight

`include "kao_assert.svh"

module kao_relay_weight
  import kao_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Hard decisions and priors of a pass beat, stage 2
    input logic                             valid_i,
    input logic [     Slots-1:0][Lanes-1:0] bits_i,
    input logic [PriorWordW-1:0]            prior_i,

    // Beat weight, stage 5
    output logic [WeightW-1:0] weight_o
);

  localparam int unsigned LaneSumW = PriorW + SlotW;
  localparam int unsigned GroupLanes = 8;
  localparam int unsigned Groups = (Lanes + GroupLanes - 1) / GroupLanes;
  localparam int unsigned PaddedLanes = Groups * GroupLanes;
  localparam int unsigned GroupSumW = LaneSumW + 3;
  localparam int unsigned BeatWeightW = GroupSumW + 3;

  logic valid_s3_q, valid_s4_q;
  logic [Lanes-1:0][LaneSumW-1:0] lane_sum_d, lane_sum_q;
  logic [Groups-1:0][GroupSumW-1:0] group_sum_d, group_sum_q;
  logic [BeatWeightW-1:0] beat_weight_d, beat_weight_q;

  // Sum each lane over the eight slots in stage 2
  logic [Lanes-1:0][Slots-1:0][PriorW-1:0] lane_terms;

  always_comb begin
    for (int unsigned c = 0; c < Lanes; c++) begin
      for (int unsigned s = 0; s < Slots; s++) begin
        lane_terms[c][s] = bits_i[s][c] ? prior_i[c*PriorW+:PriorW] : '0;
      end
    end
  end

  for (genvar c = 0; c < Lanes; c++) begin : g_lane_sum
    kao_adder_tree #(
        .Width(PriorW)
    ) u_lane_sum (
        .terms_i(lane_terms[c]),
        .sum_o  (lane_sum_d[c])
    );
  end

  // Pad the lane sums to whole groups
  logic [PaddedLanes-1:0][LaneSumW-1:0] lane_sum_padded;

  always_comb begin
    lane_sum_padded = '0;
    for (int unsigned c = 0; c < Lanes; c++) begin
      lane_sum_padded[c] = lane_sum_q[c];
    end
  end

  // Sum eight lanes per group in stage 3
  for (genvar g = 0; g < Groups; g++) begin : g_group_sum
    kao_adder_tree #(
        .Width(LaneSumW)
    ) u_group_sum (
        .terms_i(lane_sum_padded[g*GroupLanes+:GroupLanes]),
        .sum_o  (group_sum_d[g])
    );
  end

  // Sum the groups in stage 4
  logic [Slots-1:0][GroupSumW-1:0] group_terms;

  always_comb begin
    group_terms = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      group_terms[g] = group_sum_q[g];
    end
  end

  kao_adder_tree #(
      .Width(GroupSumW)
  ) u_beat_sum (
      .terms_i(group_terms),
      .sum_o  (beat_weight_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s3_q <= 1'b0;
      valid_s4_q <= 1'b0;
      lane_sum_q <= '0;
      group_sum_q <= '0;
      beat_weight_q <= '0;
    end else begin
      valid_s3_q <= valid_i;
      valid_s4_q <= valid_s3_q;
      if (valid_i) begin
        lane_sum_q <= lane_sum_d;
      end
      if (valid_s3_q) begin
        group_sum_q <= group_sum_d;
      end
      if (valid_s4_q) begin
        beat_weight_q <= beat_weight_d;
      end
    end
  end

  assign weight_o = WeightW'(beat_weight_q);

  // Assertions

  `KAO_ASSERT_INIT(TreeFitsSlots, Groups <= Slots && GroupLanes == Slots && PaddedLanes >= Lanes)
  `KAO_ASSERT_INIT(BeatWeightFits, BeatWeightW <= WeightW)

  `KAO_ASSERT_KNOWN(ValidKnown, valid_i)

  // Check that a beat without decisions weighs nothing
  `KAO_ASSERT(EmptyBeatWeightless, valid_i && bits_i == '0 |-> ##3 weight_o == '0)

endmodule
