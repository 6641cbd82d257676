// Sequencer cover points

`include "kao_assert.svh"

module kao_cov_sched
  import kao_pkg::*;
  import kao_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input beat_t                      beat_i,
    input logic                       grant_i,
    input ctx_t                       grant_ctx_i,
    input logic        [Contexts-1:0] eligible_i,
    input context_t    [Contexts-1:0] state_i,
    input logic        [Contexts-1:0] conflict_i,
    input logic        [  Blocks-1:0] watermark_hit_i,
    input logic        [Contexts-1:0] win_valid_i,
    input logic        [Contexts-1:0] win_ready_i,
    input window_t     [Contexts-1:0] win_i,
    input logic                       result_fire_i,
    input win_result_t                result_i,
    input params_t                    params_i
);

  // Remember the context of the last grant
  ctx_t last_grant_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_grant_ctx_q <= '0;
    end else if (grant_i) begin
      last_grant_ctx_q <= grant_ctx_i;
    end
  end

  // Derive the layer state of each context
  logic [Contexts-1:0] layer_ready;
  logic [Contexts-1:0] layer_blocked;
  logic [Contexts-1:0] restart_leg;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      layer_ready[c] = state_i[c].phase == PhaseLayers;
      layer_blocked[c] = layer_ready[c] && !state_i[c].converged && !state_i[c].halted &&
          conflict_i[c];
      restart_leg[c] = state_i[c].legs > LegW'(1) && state_i[c].phase != PhaseIdle &&
          state_i[c].phase != PhaseResult;
    end
  end

  // Detect the watermark crossing of a block with a context in a restart leg
  logic [Blocks-1:0] watermark_q;
  logic [Blocks-1:0] watermark_rise;
  logic [Blocks-1:0] block_restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watermark_q <= '0;
    end else begin
      watermark_q <= watermark_hit_i;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < Blocks; b++) begin
      watermark_rise[b] = watermark_hit_i[b] && !watermark_q[b];
      block_restart[b] = |restart_leg[b*Bases+:Bases];
    end
  end

  // Cover layer lengths and pass kinds per basis
  // Write every point out, because the coverage database keeps one counter for all copies
  // of a point in a generate loop.
  logic [Bases-1:0] layer_end;
  logic [Bases-1:0] pass_start;

  for (genvar basis = 0; basis < Bases; basis++) begin : g_basis
    assign layer_end[basis] = beat_i.valid && ctx_basis(beat_i.ctx) == basis_e'(basis) &&
        beat_i.kind == BeatLayer && beat_i.last;
    assign pass_start[basis] = beat_i.valid && ctx_basis(beat_i.ctx) == basis_e'(basis) &&
        beat_i.first;
  end

  `KAO_COVER(LayerX1Beat, layer_end[0] && beat_i.beat == BeatW'(0))
  `KAO_COVER(LayerX2Beats, layer_end[0] && beat_i.beat == BeatW'(1))
  `KAO_COVER(LayerX3Beats, layer_end[0] && beat_i.beat == BeatW'(2))
  `KAO_COVER(LayerX4Beats, layer_end[0] && beat_i.beat == BeatW'(3))
  `KAO_COVER(LayerZ1Beat, layer_end[1] && beat_i.beat == BeatW'(0))
  `KAO_COVER(LayerZ2Beats, layer_end[1] && beat_i.beat == BeatW'(1))
  `KAO_COVER(LayerZ3Beats, layer_end[1] && beat_i.beat == BeatW'(2))
  `KAO_COVER(LayerZ4Beats, layer_end[1] && beat_i.beat == BeatW'(3))

  `KAO_COVER(InjectPassX, pass_start[0] && beat_i.kind == BeatInject)
  `KAO_COVER(SolvePassX, pass_start[0] && beat_i.kind == BeatSolve)
  `KAO_COVER(CapturePassX, pass_start[0] && beat_i.kind == BeatCapture)
  `KAO_COVER(InjectPassZ, pass_start[1] && beat_i.kind == BeatInject)
  `KAO_COVER(SolvePassZ, pass_start[1] && beat_i.kind == BeatSolve)
  `KAO_COVER(CapturePassZ, pass_start[1] && beat_i.kind == BeatCapture)

  // Cover layer alternation with both contexts of the granted block eligible
  logic both_layers;
  logic same_block;
  ctx_t block_base;
  logic [Bases-1:0] pair;

  assign block_base = grant_ctx_i & ~ctx_t'(1);
  assign pair = eligible_i[block_base+:Bases] & layer_ready[block_base+:Bases];
  assign both_layers = grant_i && &pair;
  assign same_block = ctx_block(grant_ctx_i) == ctx_block(last_grant_ctx_q);

  `KAO_COVER(AlternateXToZ,
             both_layers && same_block && ctx_basis(grant_ctx_i) == BasisZ &&
                 ctx_basis(last_grant_ctx_q) == BasisX)
  `KAO_COVER(AlternateZToX,
             both_layers && same_block && ctx_basis(grant_ctx_i) == BasisX &&
                 ctx_basis(last_grant_ctx_q) == BasisZ)

  // Cover a layer held back by the column scoreboard
  `KAO_COVER(ScoreboardStall, |layer_blocked)

  // Cover grants among several blocks
  // A grant that passes over eligible contexts of other blocks, and one that wraps to a
  // lower context
  if (Blocks > 1) begin : g_blocks
    logic [Contexts-1:0] other_blocks;

    always_comb begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        other_blocks[c] = eligible_i[c] && block_t'(c / Bases) != ctx_block(grant_ctx_i);
      end
    end

    `KAO_COVER(GrantOverOtherBlock, grant_i && |other_blocks)
    `KAO_COVER(GrantWraps,
               grant_i && grant_ctx_i < last_grant_ctx_q && $countones(eligible_i) > 2)
  end

  // Cover window outcomes
  `KAO_COVER(WindowConverged, result_fire_i && result_i.flags.converged)
  `KAO_COVER(WindowUnconverged, result_fire_i && result_i.flags.unconverged)
  `KAO_COVER(WindowSkipped, result_fire_i && result_i.flags.skipped)
  `KAO_COVER(WindowWatermarkCut, result_fire_i && result_i.flags.watermark_cut)
  `KAO_COVER(WindowDeadlineCut, result_fire_i && result_i.flags.deadline_cut)

  // Cover restart legs
  `KAO_COVER(RestartLeg,
             beat_i.valid && beat_i.first && beat_i.kind == BeatInject && beat_i.restart)
  `KAO_COVER(WatermarkInRestartLeg, |(watermark_rise & block_restart))

  // Cover windows ending at the last round, of every length
  // The final window holds 1 to 4 rounds. The window before it ends at the last round too and
  // holds 5 to 8, so its length is taken from the previous hand-over of the context.
  logic [Contexts-1:0][WinRoundW:0] previous_rounds_q;
  logic [WinRounds:1] end_length;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_rounds_q <= '0;
    end else begin
      for (int unsigned ctx = 0; ctx < Contexts; ctx++) begin
        if (win_valid_i[ctx] && win_ready_i[ctx]) begin
          previous_rounds_q[ctx] <= win_i[ctx].rounds;
        end
      end
    end
  end

  always_comb begin
    end_length = '0;
    for (int unsigned ctx = 0; ctx < Contexts; ctx++) begin
      for (int unsigned rounds = 1; rounds <= WinRounds; rounds++) begin
        if (win_valid_i[ctx] && win_ready_i[ctx] && win_i[ctx].final_window) begin
          if (win_i[ctx].rounds == (WinRoundW + 1)'(rounds)) begin
            end_length[rounds] = 1'b1;
          end
          if (win_i[ctx].index != '0 && previous_rounds_q[ctx] == (WinRoundW + 1)'(rounds)) begin
            end_length[rounds] = 1'b1;
          end
        end
      end
    end
  end

  `KAO_COVER(EndWindow1Round, end_length[1])
  `KAO_COVER(EndWindow2Rounds, end_length[2])
  `KAO_COVER(EndWindow3Rounds, end_length[3])
  `KAO_COVER(EndWindow4Rounds, end_length[4])
  `KAO_COVER(EndWindow5Rounds, end_length[5])
  `KAO_COVER(EndWindow6Rounds, end_length[6])
  `KAO_COVER(EndWindow7Rounds, end_length[7])
  `KAO_COVER(EndWindow8Rounds, end_length[8])

  // Follow the fallback and capture passes of each window
  logic [Contexts-1:0] fallback_held_q;
  logic [Contexts-1:0] capture_seen_q;
  logic [Contexts-1:0][WindowW-1:0] window_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fallback_held_q <= '0;
      capture_seen_q  <= '0;
      window_index_q  <= '0;
    end else begin
      for (int unsigned ctx = 0; ctx < Contexts; ctx++) begin
        if (win_valid_i[ctx] && win_ready_i[ctx]) begin
          fallback_held_q[ctx] <= 1'b0;
          capture_seen_q[ctx]  <= 1'b0;
          window_index_q[ctx]  <= win_i[ctx].index;
        end else if (beat_i.valid && beat_i.first && beat_i.ctx == ctx_t'(ctx)) begin
          if (beat_i.kind == BeatInject && beat_i.fallback) begin
            fallback_held_q[ctx] <= 1'b1;
          end
          if (beat_i.kind == BeatCapture) begin
            capture_seen_q[ctx] <= 1'b1;
          end
        end
      end
    end
  end

  // Tell from the counts whether the last leg of a window without a solution completed
  // Every leg before the last one ran to its cap, so the last leg completed exactly when the
  // iteration count equals the sum of the caps of the legs started.
  logic [IterW-1:0] cap_sum;

  always_comb begin
    cap_sum = '0;
    for (int unsigned leg = 0; leg < MaxLegs; leg++) begin
      if (LegW'(leg) < result_i.legs) begin
        cap_sum = cap_sum + IterW'(params_i.leg_cap[leg]);
      end
    end
  end

  logic unsolved;
  logic held;
  logic captured;
  logic last_completed;

  assign unsolved = result_fire_i && result_i.flags.unconverged &&
      result_i.window.index == window_index_q[result_i.ctx];
  assign held = fallback_held_q[result_i.ctx];
  assign captured = capture_seen_q[result_i.ctx];
  assign last_completed = result_i.iterations == cap_sum;

  // Cover the commit choices of a window without a solution
  `KAO_COVER(FallbackOverCompletedLeg, unsolved && held && !captured && last_completed)
  `KAO_COVER(FallbackOverCutLeg, unsolved && held && !captured && !last_completed)
  `KAO_COVER(CaptureBeatsFallback, unsolved && held && captured && last_completed)
  `KAO_COVER(CaptureAfterLeg0Cut,
             unsolved && !held && captured && result_i.legs == LegW'(1) && !last_completed)

endmodule

bind kao_sched kao_cov_sched u_cov (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .beat_i(beat_o),
    .grant_i(grant),
    .grant_ctx_i(grant_ctx),
    .eligible_i(cand_eligible),
    .state_i(ctx_state),
    .conflict_i(conflict),
    .watermark_hit_i(watermark_hit_i),
    .win_valid_i(win_valid_i),
    .win_ready_i(win_ready_o),
    .win_i(win_i),
    .result_fire_i(result_valid_o && result_ready_i),
    .result_i(result_o),
    .params_i(params_i)
);
