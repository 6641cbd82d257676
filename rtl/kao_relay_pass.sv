// Solution pass weights

`include "kao_assert.svh"

module kao_relay_pass
  import kao_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Issue, stage 0
    input beat_t beat_i,

    // Table words and phase-2 operands, stage 1
    input logic [PriorPairWordW-1:0]            prior_word_i,
    input logic [     Slots-1:0][Lanes-1:0]     cond_i,
    input logic [     Slots-1:0][Lanes-1:0]     d1_i,

    // Hard decisions of pass beats, stage 2
    input hard_beat_t hard_i,

    // Pass sum at its last beat, stage 5
    output logic               select_valid_o,
    output ctx_t               select_ctx_o,
    output logic               select_capture_o,
    output logic               select_fallback_o,
    output logic               select_corr_o,
    output logic [WeightW-1:0] select_weight_o,

    // Weight of D1 under Lambda' per context
    output logic [Contexts-1:0][WeightW-1:0] w1_weight_o
);

  // Carry the pass tag along the weight pipeline
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    logic capture;
    logic fallback;
    logic corr;
    logic w1;
    logic last;
  } weight_tag_t;

  weight_tag_t tag_s3_q, tag_s4_q, tag_s5_q;

  // Keep the priors of solution and capture beats for stage 2
  logic pass_beat;
  logic hard_pass_s1_q;
  logic [PriorWordW-1:0] prior_s2_q;

  assign pass_beat = beat_i.valid && beat_i.kind != BeatLayer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hard_pass_s1_q <= 1'b0;
      prior_s2_q <= '0;
    end else begin
      hard_pass_s1_q <= pass_beat && beat_i.kind != BeatInject;
      if (hard_pass_s1_q) begin
        prior_s2_q <= prior_word_i[PriorWordW-1:0];
      end
    end
  end

  // Mark the hard decisions of phase-2 passes, which arrive in stage 2
  logic corr_s1_q, corr_s2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_s1_q <= 1'b0;
      corr_s2_q <= 1'b0;
    end else begin
      corr_s1_q <= pass_beat && beat_i.corr;
      corr_s2_q <= corr_s1_q;
    end
  end

  // Weigh D1 under Lambda' in the phase-2 injection pass
  // Its beats send no hard decisions, so D1 from the best store takes their place in
  // stage 2, and the pass sum is kept as W1' instead of reaching a selection.
  logic w1_s1_q, w1_s2_q;
  logic w1_last_s1_q, w1_last_s2_q;
  ctx_t w1_ctx_s1_q, w1_ctx_s2_q;
  logic [PriorWordW-1:0] prior_corr_s2_q;
  logic [PriorWordW-1:0] prior1_s2_q;
  logic [Slots-1:0][Lanes-1:0] cond_s2_q;
  logic [Slots-1:0][Lanes-1:0] d1_s2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w1_s1_q <= 1'b0;
      w1_s2_q <= 1'b0;
      w1_last_s1_q <= 1'b0;
      w1_last_s2_q <= 1'b0;
      w1_ctx_s1_q <= '0;
      w1_ctx_s2_q <= '0;
      prior_corr_s2_q <= '0;
      prior1_s2_q <= '0;
      cond_s2_q <= '0;
      d1_s2_q <= '0;
    end else begin
      w1_s1_q <= pass_beat && beat_i.corr && beat_i.kind == BeatInject;
      w1_s2_q <= w1_s1_q;
      w1_last_s1_q <= beat_i.last;
      w1_last_s2_q <= w1_last_s1_q;
      w1_ctx_s1_q <= beat_i.ctx;
      w1_ctx_s2_q <= w1_ctx_s1_q;
      cond_s2_q <= corr_s1_q ? cond_i : '0;
      d1_s2_q <= w1_s1_q ? d1_i : '0;
      if (corr_s1_q) begin
        prior_corr_s2_q <= prior_word_i[PriorWordW-1:0];
        prior1_s2_q <= prior_word_i[PriorPairWordW-1:PriorWordW];
      end
    end
  end

  // Split the bits of a beat by their conditioning bit, Lambda1 where it is set
  logic weight_valid;
  logic [Slots-1:0][Lanes-1:0] weight_bits;
  logic [Slots-1:0][Lanes-1:0] weight_bits_lambda;
  logic [Slots-1:0][Lanes-1:0] weight_bits_lambda1;
  logic [PriorWordW-1:0] weight_prior;

  assign weight_valid = hard_i.valid || w1_s2_q;
  assign weight_bits = w1_s2_q ? d1_s2_q : hard_i.bits;
  assign weight_bits_lambda = weight_bits & ~cond_s2_q;
  assign weight_bits_lambda1 = weight_bits & cond_s2_q;
  assign weight_prior = w1_s2_q ? prior_corr_s2_q : prior_s2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_s3_q <= '0;
      tag_s4_q <= '0;
      tag_s5_q <= '0;
    end else begin
      tag_s3_q.valid <= weight_valid;
      tag_s3_q.ctx <= w1_s2_q ? w1_ctx_s2_q : hard_i.ctx;
      tag_s3_q.capture <= hard_i.valid && hard_i.kind == BeatCapture;
      tag_s3_q.fallback <= hard_i.valid && hard_i.kind == BeatInject;
      tag_s3_q.corr <= corr_s2_q;
      tag_s3_q.w1 <= w1_s2_q;
      tag_s3_q.last <= w1_s2_q ? w1_last_s2_q : hard_i.last;
      tag_s4_q <= tag_s3_q;
      tag_s5_q <= tag_s4_q;
    end
  end

  // Weigh each beat in stages 2 to 4
  logic [WeightW-1:0] beat_weight;
  logic [WeightW-1:0] beat_weight1;

  kao_relay_weight u_weight (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (weight_valid),
      .bits_i  (weight_bits_lambda),
      .prior_i (weight_prior),
      .weight_o(beat_weight)
  );

  kao_relay_weight u_weight1 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (weight_valid),
      .bits_i  (weight_bits_lambda1),
      .prior_i (prior1_s2_q),
      .weight_o(beat_weight1)
  );

  // Accumulate over the pass in stage 5
  // The scheduler grants one pass at a time and its beats arrive back to back,
  // so one accumulator serves every context.
  logic [WeightW-1:0] weight_acc_q;
  logic [WeightW-1:0] pass_weight;
  weight_tag_t select_q;
  logic [WeightW-1:0] select_weight_q;
  logic [Contexts-1:0][WeightW-1:0] w1_weight_q;

  assign pass_weight = weight_acc_q + beat_weight + beat_weight1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_acc_q <= '0;
      select_q <= '0;
      select_weight_q <= '0;
      w1_weight_q <= '0;
    end else begin
      select_q <= '0;
      if (tag_s5_q.valid) begin
        weight_acc_q <= tag_s5_q.last ? '0 : pass_weight;
        if (tag_s5_q.last && !tag_s5_q.w1) begin
          select_q <= tag_s5_q;
          select_weight_q <= pass_weight;
        end
        if (tag_s5_q.last && tag_s5_q.w1) begin
          w1_weight_q[tag_s5_q.ctx] <= pass_weight;
        end
      end
    end
  end

  assign select_valid_o = select_q.valid;
  assign select_ctx_o = select_q.ctx;
  assign select_capture_o = select_q.capture;
  assign select_fallback_o = select_q.fallback;
  assign select_corr_o = select_q.corr;
  assign select_weight_o = select_weight_q;
  assign w1_weight_o = w1_weight_q;

  // Mark the beat fields used elsewhere
  logic unused_inputs;
  assign unused_inputs = ^{beat_i.layer, beat_i.beat, beat_i.first, beat_i.iter_first,
                           beat_i.iter_last, beat_i.iter_tag, beat_i.zero_msg, beat_i.restart,
                           beat_i.set, beat_i.fallback, beat_i.col, beat_i.slot, hard_i.col,
                           select_q.last, select_q.w1};

  // Assertions

  // Check that stage 1 of a weighed pass follows its beat
  `KAO_ASSERT(PassStageAfterBeat, hard_pass_s1_q |-> $past(pass_beat && beat_i.kind != BeatInject))

  // Check that a pass sum never mixes two contexts
  `KAO_ASSERT(PassOneContext,
              tag_s5_q.valid && !tag_s5_q.last |=> tag_s5_q.valid && tag_s5_q.ctx == $past
              (tag_s5_q.ctx))

endmodule
