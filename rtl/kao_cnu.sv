// Check-node unit

`include "kao_assert.svh"

module kao_cnu
  import kao_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input scale_mode_e              scale_mode_i,
    input logic        [ScaleW-1:0] scale_param_i,

    input  cnu_in_t  beat_i,
    output cnu_out_t layer_o
);

  localparam int unsigned ProductW = MagW + ScaleW;
  localparam int unsigned NormShift = 4;

  // Rank a missing edge above every magnitude, so that the lowest valid edge
  // takes the index even when every magnitude is 31.
  localparam int unsigned RankW = MagW + 1;
  localparam logic [RankW-1:0] NoEdge = RankW'(MagMax + 1);

  // Minimum pair with the edge of min1
  typedef struct packed {
    logic [RankW-1:0] min1;
    logic [RankW-1:0] min2;
    logic [SlotW-1:0] index;
  } pair_t;

  // Beat result of one lane
  typedef struct packed {
    pair_t            pair;
    logic             parity;
    logic [Slots-1:0] sign;
  } beat_min_t;

  // Running layer state of one lane
  typedef struct packed {
    logic [RankW-1:0]      min1;
    logic [RankW-1:0]      min2;
    logic [EdgeW-1:0]      index;
    logic                  parity;
    logic [LayerEdges-1:0] sign;
  } layer_acc_t;

  // Clip the magnitude of a Q value
  function automatic logic [MagW-1:0] clip_magnitude(logic [PostW-1:0] value);
    logic [PostW-1:0] magnitude;
    magnitude = value[PostW-1] ? ~value + 1'b1 : value;
    return (magnitude > PostW'(MagMax)) ? MagW'(MagMax) : magnitude[MagW-1:0];
  endfunction

  // Bring a rank back to the message range
  function automatic logic [MagW-1:0] clip_rank(logic [RankW-1:0] rank);
    return rank[MagW] ? MagW'(MagMax) : rank[MagW-1:0];
  endfunction

  // Merge two minimum pairs, keeping the lower edge on a tie
  function automatic pair_t merge_pair(pair_t low, pair_t high);
    pair_t merged;
    if (high.min1 < low.min1) begin
      merged.min1  = high.min1;
      merged.index = high.index;
      merged.min2  = (low.min1 < high.min2) ? low.min1 : high.min2;
    end else begin
      merged.min1  = low.min1;
      merged.index = low.index;
      merged.min2  = (high.min1 < low.min2) ? high.min1 : low.min2;
    end
    return merged;
  endfunction

  // Scale a minimum by offset or factor
  function automatic logic [MagW-1:0] scale(logic [MagW-1:0] magnitude, scale_mode_e mode,
                                            logic [ScaleW-1:0] param);
    logic [ScaleW-1:0][ProductW-1:0] partial;
    logic [ProductW-1:0] product;
    logic [ProductW-1:0] quotient;
    logic [ProductW-1:0] difference;
    if (mode == ScaleOffset) begin
      difference = ProductW'(magnitude) - ProductW'(param);
      return difference[ProductW-1] ? '0 : difference[MagW-1:0];
    end
    // Add the partial products as a tree
    for (int unsigned position = 0; position < ScaleW; position++) begin
      partial[position] = param[position] ? ProductW'(magnitude) << position : '0;
    end
    product  = (partial[0] + partial[1]) + (partial[2] + partial[3]) + partial[4];
    quotient = product >> NormShift;
    return (quotient > ProductW'(MagMax)) ? MagW'(MagMax) : quotient[MagW-1:0];
  endfunction

  // Stage 7 control
  logic                  acc_valid_q;
  logic                  acc_first_q;
  logic                  acc_last_q;
  ctx_t                  acc_ctx_q;
  logic [    LayerW-1:0] acc_layer_q;
  logic [     BeatW-1:0] acc_beat_q;
  logic [     Lanes-1:0] acc_mask_q;
  logic [     Slots-1:0] acc_slot_valid_q;

  // Stage 8 control
  logic                  final_valid_q;
  ctx_t                  final_ctx_q;
  logic [    LayerW-1:0] final_layer_q;
  logic [     Lanes-1:0] final_mask_q;
  logic [LayerEdges-1:0] edge_valid_q;
  logic [LayerEdges-1:0] edge_valid_d;

  // Output control
  logic                  out_valid_q;
  ctx_t                  out_ctx_q;
  logic [    LayerW-1:0] out_layer_q;
  logic [     Lanes-1:0] out_mask_q;

  // Advance the valid flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q   <= 1'b0;
      acc_first_q   <= 1'b0;
      acc_last_q    <= 1'b0;
      final_valid_q <= 1'b0;
      out_valid_q   <= 1'b0;
    end else begin
      acc_valid_q   <= beat_i.valid;
      acc_first_q   <= beat_i.valid & beat_i.first;
      acc_last_q    <= beat_i.valid & beat_i.last;
      final_valid_q <= acc_valid_q & acc_last_q;
      out_valid_q   <= final_valid_q;
    end
  end

  // Carry the layer tags and masks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_ctx_q        <= '0;
      acc_layer_q      <= '0;
      acc_beat_q       <= '0;
      acc_mask_q       <= '0;
      acc_slot_valid_q <= '0;
      final_ctx_q      <= '0;
      final_layer_q    <= '0;
      final_mask_q     <= '0;
      edge_valid_q     <= '0;
      out_ctx_q        <= '0;
      out_layer_q      <= '0;
      out_mask_q       <= '0;
    end else begin
      if (beat_i.valid) begin
        acc_ctx_q        <= beat_i.ctx;
        acc_layer_q      <= beat_i.layer;
        acc_beat_q       <= beat_i.beat;
        acc_mask_q       <= beat_i.lane_mask;
        acc_slot_valid_q <= beat_i.slot_valid;
      end
      if (acc_valid_q) begin
        final_ctx_q   <= acc_ctx_q;
        final_layer_q <= acc_layer_q;
        final_mask_q  <= acc_mask_q;
        edge_valid_q  <= edge_valid_d;
      end
      if (final_valid_q) begin
        out_ctx_q   <= final_ctx_q;
        out_layer_q <= final_layer_q;
        out_mask_q  <= final_mask_q;
      end
    end
  end

  // Place the slot flags among the layer's edges
  always_comb begin
    edge_valid_d = acc_first_q ? '0 : edge_valid_q;
    for (int unsigned beat = 0; beat < MaxBeats; beat++) begin
      if (acc_beat_q == BeatW'(beat)) begin
        edge_valid_d[beat*Slots+:Slots] = acc_slot_valid_q;
      end
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    pair_t      [  Slots-1:0] leaf;
    pair_t      [Slots/2-1:0] level1;
    pair_t      [Slots/4-1:0] level2;
    beat_min_t                beat_min;
    beat_min_t                beat_q;
    layer_acc_t               acc_start;
    layer_acc_t               acc_d;
    layer_acc_t               acc_q;
    cmsg_t                    msg_d;
    cmsg_t                    msg_q;

    // Clip every slot and rank the invalid ones last
    // The syndrome bit enters the parity with the first beat, so each sign
    // later comes out as the syndrome XOR the signs of the other edges.
    always_comb begin
      beat_min.parity = beat_i.first & beat_i.syndrome[lane];
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        leaf[slot].min1 = beat_i.slot_valid[slot] ? {1'b0, clip_magnitude(beat_i.q[slot][lane])} :
            NoEdge;
        leaf[slot].min2 = NoEdge;
        leaf[slot].index = SlotW'(slot);
        beat_min.sign[slot] = beat_i.slot_valid[slot] & beat_i.q[slot][lane][PostW-1];
        beat_min.parity = beat_min.parity ^ beat_min.sign[slot];
      end
    end

    // Find the beat minimum
    always_comb begin
      for (int unsigned pair = 0; pair < Slots / 2; pair++) begin
        level1[pair] = merge_pair(leaf[2*pair], leaf[2*pair+1]);
      end
      for (int unsigned pair = 0; pair < Slots / 4; pair++) begin
        level2[pair] = merge_pair(level1[2*pair], level1[2*pair+1]);
      end
      beat_min.pair = merge_pair(level2[0], level2[1]);
    end

    // Hold the lane while it lies outside the code
    always_ff @(posedge clk_i) begin
      if (beat_i.valid && beat_i.lane_mask[lane]) begin
        beat_q <= beat_min;
      end
    end

    // Merge the beat into the layer
    always_comb begin
      if (acc_first_q) begin
        acc_start.min1   = NoEdge;
        acc_start.min2   = NoEdge;
        acc_start.index  = '0;
        acc_start.parity = 1'b0;
        acc_start.sign   = '0;
      end else begin
        acc_start = acc_q;
      end

      acc_d = acc_start;
      if (beat_q.pair.min1 < acc_start.min1) begin
        acc_d.min1  = beat_q.pair.min1;
        acc_d.index = {acc_beat_q, beat_q.pair.index};
        acc_d.min2  = (acc_start.min1 < beat_q.pair.min2) ? acc_start.min1 : beat_q.pair.min2;
      end else if (beat_q.pair.min1 < acc_start.min2) begin
        acc_d.min2 = beat_q.pair.min1;
      end
      acc_d.parity = acc_start.parity ^ beat_q.parity;
      for (int unsigned beat = 0; beat < MaxBeats; beat++) begin
        if (acc_beat_q == BeatW'(beat)) begin
          acc_d.sign[beat*Slots+:Slots] = beat_q.sign;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (acc_valid_q && acc_mask_q[lane]) begin
        acc_q <= acc_d;
      end
    end

    // Scale the minima and form the signs
    always_comb begin
      msg_d.min1  = scale(clip_rank(acc_q.min1), scale_mode_i, scale_param_i);
      msg_d.min2  = scale(clip_rank(acc_q.min2), scale_mode_i, scale_param_i);
      msg_d.index = acc_q.index;
      msg_d.sign  = edge_valid_q & (acc_q.sign ^ {LayerEdges{acc_q.parity}});
    end

    always_ff @(posedge clk_i) begin
      if (final_valid_q && final_mask_q[lane]) begin
        msg_q <= msg_d;
      end
    end

    // Zero the lanes outside the code
    assign layer_o.msg[lane] = out_mask_q[lane] ? msg_q : '0;
  end

  assign layer_o.valid = out_valid_q;
  assign layer_o.ctx   = out_ctx_q;
  assign layer_o.layer = out_layer_q;

  // Track the layer framing for the checks
  logic              scale_in_range;
  logic              open_q;
  ctx_t              open_ctx_q;
  logic [LayerW-1:0] open_layer_q;
  logic [ BeatW-1:0] open_beat_q;
  logic [ Lanes-1:0] open_mask_q;

  assign scale_in_range = (scale_mode_i == ScaleOffset) ? int'(scale_param_i) <= 7
                                                       : int'(scale_param_i) inside {[8 : 16]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      open_ctx_q   <= '0;
      open_layer_q <= '0;
      open_beat_q  <= '0;
      open_mask_q  <= '0;
    end else if (beat_i.valid) begin
      open_q       <= ~beat_i.last;
      open_ctx_q   <= beat_i.ctx;
      open_layer_q <= beat_i.layer;
      open_beat_q  <= beat_i.beat;
      open_mask_q  <= beat_i.lane_mask;
    end
  end

  `KAO_ASSERT_INIT(ScaleTreeWidth, ScaleW == 5)

  `KAO_ASSERT_KNOWN(BeatValidKnown, beat_i.valid)
  `KAO_ASSERT(BeatControlKnown, beat_i.valid |-> !$isunknown
                                ({beat_i.first, beat_i.last, beat_i.ctx, beat_i.layer, beat_i.beat,
                                  beat_i.slot_valid, beat_i.lane_mask}))
  `KAO_ASSERT(BeatHasFirst, beat_i.valid && !beat_i.first |-> open_q)
  `KAO_ASSERT(FirstAfterLast, beat_i.valid && beat_i.first |-> !open_q)
  `KAO_ASSERT(BeatsBackToBack, open_q |-> beat_i.valid)
  `KAO_ASSERT(BeatOrder, beat_i.valid && !beat_i.first |-> beat_i.beat > open_beat_q)
  `KAO_ASSERT(
      LayerTagStable,
      beat_i.valid && !beat_i.first |-> beat_i.ctx == open_ctx_q && beat_i.layer == open_layer_q)
  `KAO_ASSERT(LaneMaskStable, beat_i.valid && !beat_i.first |-> beat_i.lane_mask == open_mask_q)
  `KAO_ASSERT(ScaleParamRange, beat_i.valid |-> scale_in_range)
  `KAO_ASSERT_KNOWN(OutValidKnown, layer_o.valid)

`ifndef SYNTHESIS
  // Shadow the expected output with flops on this clock. The $past form fired under the
  // gated engine clock in Verilator although the outputs were correct.
  logic [CnuLatency-1:0] expect_valid_q;
  logic [CnuLatency-1:0][CtxW+LayerW-1:0] expect_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_valid_q <= '0;
      expect_tag_q   <= '0;
    end else begin
      expect_valid_q <= {expect_valid_q[CnuLatency-2:0], beat_i.valid & beat_i.last};
      expect_tag_q   <= {expect_tag_q[CnuLatency-2:0], {beat_i.ctx, beat_i.layer}};
    end
  end

  `KAO_ASSERT(OutOncePerLayer, layer_o.valid == expect_valid_q[CnuLatency-1])
  `KAO_ASSERT(OutTagMatches,
              layer_o.valid |-> {layer_o.ctx, layer_o.layer} == expect_tag_q[CnuLatency-1])
`endif
  `KAO_ASSERT(OutKnown, layer_o.valid |-> !$isunknown(layer_o))

endmodule
