// Context state machine

`include "kao_assert.svh"

module kao_sched_ctx
  import kao_pkg::*;
  import kao_sched_pkg::*;
#(
    parameter ctx_t Ctx = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration of the context's basis
    input params_t                            params_i,
    input basis_e                             mem_basis_i,
    input logic    [Rows-1:0][BeatCountW-1:0] row_beats_i,
    input logic    [Rows-1:0]                 first_row_mask_i,
    input logic                               tables_settled_i,

    // Cuts and modes of the context's block
    input logic deadline_hit_i,
    input logic watermark_hit_i,
    input logic debug_i,

    // Window hand-over
    input  logic    win_valid_i,
    input  window_t win_i,
    output logic    win_ready_o,
    input  logic    skip_i,
    output logic    win_start_o,
    output logic    win_skip_o,

    // Candidate unit and grant
    output unit_t              cand_o,
    output logic               eligible_o,
    input  logic               granted_i,
    input  logic               conflict_i,
    output logic  [LayerW-1:0] walk_step_o,
    input  logic               pass_busy_i,

    // Verdicts and pass completion of this context
    input logic              verdict_i,
    input logic              verdict_converged_i,
    input logic [ScoreW-1:0] verdict_score_i,
    input logic              solve_done_i,
    input logic              solve_corr_i,

    // Correlated exchange
    input  logic partner_exists_i,
    input  logic partner_done_i,
    input  logic partner_copy_i,
    input  logic partner_token_i,
    input  logic xchg_done_i,
    output logic deliver_o,
    output logic token_o,

    // Store errors
    input logic store_err_i,
    input logic msg_store_err_i,
    input logic msg_store_err_tag_i,
    input logic drop_i,

    // Result
    input  logic     record_free_i,
    output logic     result_pending_o,
    input  logic     result_load_i,
    output context_t state_o,
    output logic     result_store_err_o,
    output logic     result_debug_o,

    // Engine clock enable
    output logic decoding_o
);

  localparam basis_e Basis = ctx_basis(Ctx);
  localparam int unsigned PassBeats = Cols;
  localparam int unsigned LegIndexW = $clog2(MaxLegs);

  function automatic logic [Layers-1:0] active_layers(
      logic [WinRoundW:0] rounds, logic first_window, logic [Rows-1:0][BeatCountW-1:0] row_beats,
      logic [Rows-1:0] first_row_mask, logic basis, basis_e mem_basis);
    logic [Layers-1:0] active;
    for (int unsigned step = 0; step < Layers; step++) begin
      logic [WinRoundW-1:0] round;
      logic [RowW-1:0] row;
      logic no_detectors;
      round = step_round(WinRoundW'(step));
      row = step_row(LayerW'(step));
      no_detectors = first_window && round == '0 && (basis != mem_basis || !first_row_mask[row]);
      active[step] = {1'b0, round} < rounds && row_beats[row] != '0 && !no_detectors;
    end
    return active;
  endfunction

  // Find the lowest set bit, with a found flag on top
  function automatic logic [LayerW:0] lowest_step(logic [Layers-1:0] bits);
    logic [LayerW:0] found;
    found = '0;
    for (int step = Layers - 1; step >= 0; step--) begin
      if (bits[step]) begin
        found = {1'b1, LayerW'(step)};
      end
    end
    return found;
  endfunction

  function automatic logic [Layers-1:0] steps_after(logic [Layers-1:0] active,
                                                    logic [LayerW-1:0] step);
    logic [Layers-1:0] later;
    for (int unsigned index = 0; index < Layers; index++) begin
      later[index] = active[index] && LayerW'(index) > step;
    end
    return later;
  endfunction

  context_t ctx_q, ctx_d;
  logic [CapW-1:0] cap_q, cap_d;
  logic win_start_q, win_start_d;
  logic win_skip_q, win_skip_d;

  // Offer the candidate unit
  unit_t cand;
  logic eligible;
  logic at_boundary;
  logic cap_reached;
  logic cut_deadline;
  logic cut_watermark;
  logic run_ahead_ok;
  logic [LayerW:0] next_step;
  logic [LayerW-1:0] walk_step;
  logic iter_first;
  logic iter_last;
  logic [LegW-1:0] leg_index;

  always_comb begin
    leg_index = ctx_q.legs - 1'b1;

    // Find the next layer of the walk
    next_step = lowest_step(steps_after(ctx_q.active, ctx_q.step));
    iter_first = ctx_q.step == ctx_q.first_step;
    iter_last = !next_step[LayerW];
    walk_step = iter_last ? ctx_q.first_step : next_step[LayerW-1:0];

    // Check the cap first, then the cuts, at an iteration boundary
    at_boundary = ctx_q.phase == PhaseLayers && iter_first && !ctx_q.converged && !ctx_q.halted;
    cap_reached = ctx_q.issued >= IterCountW'(cap_q);
    // A restart leg can be cut before its first iteration, leg 0 never
    cut_deadline = (ctx_q.issued != '0 || leg_index != '0) && deadline_hit_i;
    cut_watermark = leg_index != '0 && watermark_hit_i;

    // Count a verdict arriving in this cycle
    run_ahead_ok = ctx_q.issued - ctx_q.verdicts <= IterCountW'(verdict_i) + 1'b1;

    // Build the candidate unit
    cand = '0;
    cand.ctx = Ctx;
    cand.restart = leg_index != '0;
    cand.set = SetW'(leg_index - 1'b1);
    cand.last_beat = UnitBeatW'(PassBeats - 1);
    eligible = 1'b0;
    unique case (ctx_q.phase)
      PhaseInject: begin
        cand.kind = BeatInject;
        cand.fallback = ctx_q.fallback_next;
        eligible = 1'b1;
        if (ctx_q.corr) begin
          cand.restart = 1'b0;
          cand.set = '0;
          cand.corr = 1'b1;
        end
      end
      PhasePass: begin
        cand.kind = ctx_q.capture ? BeatCapture : BeatSolve;
        cand.restart = 1'b0;
        cand.set = '0;
        cand.corr = ctx_q.corr;
        eligible = 1'b1;
      end
      PhaseLayers: begin
        cand.kind = BeatLayer;
        cand.restart = 1'b0;
        cand.set = '0;
        cand.row = step_row(ctx_q.step);
        cand.round = step_round(ctx_q.step[WinRoundW-1:0]);
        cand.last_beat = UnitBeatW'(row_beats_i[cand.row] - 1'b1);
        cand.iter_first = iter_first;
        cand.iter_last = iter_last;
        cand.iter_tag = iter_first ? ctx_q.issued[0] : !ctx_q.issued[0];
        cand.zero_msg = iter_first ? ctx_q.issued == '0 : ctx_q.issued == IterCountW'(1);
        eligible = !ctx_q.converged && !ctx_q.halted && !conflict_i;
        if (iter_first) begin
          eligible = eligible && run_ahead_ok && !cap_reached && !cut_deadline && !cut_watermark;
        end
      end
      default: begin
      end
    endcase
  end

  assign cand_o = cand;
  assign eligible_o = eligible;
  assign walk_step_o = walk_step;

  // Sample DEBUG as the window ends
  // A result can wait here for its frame record, and the window must keep the
  // mode it ended in, not one written during that wait.
  logic ended_debug_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_debug_q <= 1'b0;
    end else if (ctx_q.phase != PhaseResult && ctx_d.phase == PhaseResult) begin
      ended_debug_q <= debug_i;
    end
  end

  // Collect the store errors of the window
  // A pulse in the start cycle comes from a read made before the start, so the
  // new window takes only its own load flag then.
  logic store_err_q, store_err_d;

  // Hold message-store errors by iteration tag until the verdict ahead of them
  // A read made by the iteration issued ahead of a converged verdict flags no window. Its
  // error can arrive before that verdict, and is then discarded with it, or after it, while
  // the drop flag is set.
  logic [1:0] msg_err_q, msg_err_d;
  logic [1:0] msg_err_held;
  logic msg_err_tag;
  logic msg_err_kept;

  always_comb begin
    msg_err_held = msg_err_q;
    if (msg_store_err_i && !drop_i) begin
      msg_err_held[msg_store_err_tag_i] = 1'b1;
    end

    // Keep the judged iteration's own errors, and those of the next one unless it is abandoned
    msg_err_tag = ctx_q.verdicts[0];
    msg_err_kept = verdict_i && (msg_err_held[msg_err_tag] ||
                                 (!verdict_converged_i && msg_err_held[!msg_err_tag]));
    msg_err_d = (verdict_i || win_start_d) ? '0 : msg_err_held;

    store_err_d = win_start_d ? win_i.store_err : store_err_q | store_err_i;
    store_err_d = store_err_d | msg_err_kept;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_err_q <= 1'b0;
      msg_err_q   <= '0;
    end else begin
      store_err_q <= store_err_d;
      msg_err_q   <= msg_err_d;
    end
  end

  assign result_pending_o = ctx_q.phase == PhaseResult && record_free_i;
  assign result_store_err_o = store_err_q | store_err_i;
  assign result_debug_o = ended_debug_q;

  // Count solution, capture and fallback passes whose selection is still to come
  logic [1:0] solves_pending_q, solves_pending_d;
  logic selecting_grant;

  always_comb begin
    selecting_grant = granted_i && (ctx_q.phase == PhasePass ||
                                    (ctx_q.phase == PhaseInject && ctx_q.fallback_next));
    solves_pending_d = solves_pending_q;
    if (selecting_grant) begin
      solves_pending_d = solves_pending_d + 1'b1;
    end
    if (solve_done_i) begin
      solves_pending_d = solves_pending_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solves_pending_q <= '0;
    end else begin
      solves_pending_q <= solves_pending_d;
    end
  end

  // Step the state machine
  logic corr_mode;
  assign corr_mode = params_i.corr_mode;

  always_comb begin
    context_t state;
    logic leg_end;
    logic leg_completed;
    logic leg_better;
    logic [Layers-1:0] active;
    logic skip;
    logic natural_end;
    logic leg_cut;
    logic deadline_stop;
    logic watermark_stop;
    logic wait_cut;
    logic phase1_cut;
    logic phase1_err;
    phase_e end_phase;

    win_start_d = 1'b0;
    win_skip_d = 1'b0;
    state = ctx_q;
    wait_cut = deadline_hit_i || watermark_hit_i;
    phase1_cut = ctx_q.flags.deadline_cut || ctx_q.flags.watermark_cut;
    end_phase = corr_mode ? PhaseDeliver : PhaseResult;
    leg_end = 1'b0;
    leg_completed = 1'b0;
    active = active_layers(
      win_i.rounds,
      win_i.first_window,
      row_beats_i,
      first_row_mask_i,
      Basis,
      mem_basis_i
    );
    skip = skip_i || active == '0;
    natural_end = 1'b0;
    leg_cut = 1'b0;
    deadline_stop = 1'b0;
    watermark_stop = 1'b0;

    unique case (state.phase)
      // Accept a window
      PhaseIdle: begin
        if (win_valid_i && win_ready_o) begin
          state = '0;
          state.window = win_i;
          state.active = active;
          state.first_step = LayerW'(lowest_step(active));
          state.step = state.first_step;
          state.flags.final_window = win_i.final_window;
          win_start_d = 1'b1;
          if (skip) begin
            win_skip_d = 1'b1;
            state.flags.skipped = 1'b1;
            // Hold a skipped window for a cycle in correlated mode, so that the exchange
            // sees its window index before the delivery starts
            state.phase = corr_mode ? PhaseWaitDone : PhaseResult;
          end else begin
            state.legs  = LegW'(1);
            state.phase = PhaseInject;
          end
        end
      end

      PhaseInject: begin
        if (granted_i) begin
          state.fallback_next = 1'b0;
          state.phase = PhaseLayers;
        end
      end

      PhaseLayers: begin
        // Advance the walk
        if (granted_i) begin
          state.step = walk_step;
          if (iter_first) begin
            state.issued = state.issued + 1'b1;
          end
        end

        // Stop at the boundary
        if (at_boundary) begin
          if (cap_reached) begin
            state.halted = 1'b1;
          end else if (cut_deadline || cut_watermark) begin
            state.halted = 1'b1;
            state.cut_deadline = cut_deadline;
            state.cut_watermark = cut_watermark;
          end
        end

        // Take verdicts
        if (verdict_i && !state.converged) begin
          state.verdicts   = state.verdicts + 1'b1;
          state.last_score = verdict_score_i;
          if (verdict_converged_i) begin
            state.converged = 1'b1;
            state.cut_deadline = 1'b0;
            state.cut_watermark = 1'b0;
            state.iterations = state.iterations + IterW'(ctx_q.verdicts) + 1'b1;
            state.solutions = state.solutions + 1'b1;
            state.capture = 1'b0;
            state.phase = PhasePass;
          end
        end else if (ctx_q.halted && !ctx_q.converged && ctx_q.verdicts == ctx_q.issued) begin
          state.iterations = state.iterations + IterW'(ctx_q.issued);
          leg_end = 1'b1;
          leg_completed = !ctx_q.cut_deadline && !ctx_q.cut_watermark;
        end
      end

      // End the leg as the solution pass issues, because its selection needs no wait
      PhasePass: begin
        if (granted_i) begin
          if (state.capture) begin
            state.phase = PhaseWaitDone;
          end else begin
            leg_end = 1'b1;
          end
        end
      end

      PhaseWaitDone: begin
        if (solves_pending_d == '0 && !pass_busy_i) begin
          state.phase = state.corr ? PhaseResult : end_phase;
        end
      end

      // Deliver the copy or token, unless the partner window is gone or never comes
      // A window whose phase 1 was cut still delivers but runs no phase 2, because the
      // counts of its status beat could then no longer fix the point of the cut.
      PhaseDeliver: begin
        if (xchg_done_i) begin
          state.delivered = 1'b1;
        end
        // A partner window that has already committed needs no delivery
        if (!xchg_done_i && !partner_exists_i) begin
          state.phase = PhaseResult;
        end else if (!xchg_done_i && partner_done_i) begin
          state.phase = state.token || phase1_cut ? PhaseResult : PhasePartner;
        end else if (wait_cut) begin
          state.wait_cut = 1'b1;
          state.flags.deadline_cut = state.flags.deadline_cut || deadline_hit_i;
          state.flags.watermark_cut = state.flags.watermark_cut || watermark_hit_i;
          state.phase = PhaseResult;
        end else if (xchg_done_i) begin
          state.phase = state.token || phase1_cut ? PhaseResult : PhasePartner;
        end
      end

      // Wait for the partner's copy or token, then run phase 2 on a copy
      PhasePartner: begin
        if (wait_cut) begin
          state.wait_cut = 1'b1;
          state.flags.deadline_cut = state.flags.deadline_cut || deadline_hit_i;
          state.flags.watermark_cut = state.flags.watermark_cut || watermark_hit_i;
          state.phase = PhaseResult;
        end else if (partner_copy_i) begin
          state.corr = 1'b1;
          state.legs = state.legs + 1'b1;
          state.issued = '0;
          state.verdicts = '0;
          state.converged = 1'b0;
          state.halted = 1'b0;
          state.cut_deadline = 1'b0;
          state.cut_watermark = 1'b0;
          state.capture = 1'b0;
          state.fallback_next = 1'b0;
          state.step = state.first_step;
          state.phase = PhaseInject;
        end else if (partner_token_i || partner_done_i || !partner_exists_i) begin
          state.phase = PhaseResult;
        end
      end

      PhaseResult: begin
        if (result_load_i) begin
          state.phase = PhaseIdle;
        end
      end

      default: begin
        state.phase = PhaseIdle;
      end
    endcase

    // Rank a completed leg against the held fallback, the earlier leg winning a tie
    leg_better = leg_completed && (!ctx_q.fallback || ctx_q.last_score < ctx_q.fallback_score);

    // End phase 2 with the cut that stopped it, keeping the flags of phase 1
    if (leg_end && state.corr) begin
      state.flags.deadline_cut = state.flags.deadline_cut || state.cut_deadline;
      state.flags.watermark_cut = state.flags.watermark_cut || state.cut_watermark;
      state.phase = solves_pending_d == '0 && !pass_busy_i ? PhaseResult : PhaseWaitDone;
    end else if (leg_end) begin
      natural_end = state.solutions >= params_i.sol_count || state.legs >= params_i.leg_limit;
      leg_cut = state.cut_deadline || state.cut_watermark;
      deadline_stop = leg_cut ? state.cut_deadline : !natural_end && deadline_hit_i;
      watermark_stop = leg_cut ? state.cut_watermark : !natural_end && watermark_hit_i;
      state.flags.deadline_cut = deadline_stop;
      state.flags.watermark_cut = watermark_stop;
      if (natural_end || leg_cut || deadline_stop || watermark_stop) begin
        if (state.solutions != '0) begin
          state.flags.converged = 1'b1;
          state.phase = solves_pending_d == '0 ? end_phase : PhaseWaitDone;
        end else if (leg_better || !state.fallback) begin
          state.flags.unconverged = 1'b1;
          state.capture = 1'b1;
          state.phase = PhasePass;
        end else begin
          // Commit the held fallback, whose selection may still be on its way
          state.flags.unconverged = 1'b1;
          state.phase = solves_pending_d == '0 ? end_phase : PhaseWaitDone;
        end
      end else begin
        // Keep the end of this leg as the fallback while its posterior is injected
        if (state.solutions == '0 && leg_better) begin
          state.fallback = 1'b1;
          state.fallback_score = ctx_q.last_score;
          state.fallback_next = 1'b1;
        end
        state.legs = state.legs + 1'b1;
        state.issued = '0;
        state.verdicts = '0;
        state.converged = 1'b0;
        state.halted = 1'b0;
        state.step = state.first_step;
        state.phase = PhaseInject;
      end
    end

    // Take the phase-2 choice with its selection
    if (solve_done_i && solve_corr_i) begin
      state.correlated = 1'b1;
    end

    // Send a token for a skipped window or a phase 1 with a store error
    phase1_err = win_start_d ? win_i.store_err : store_err_q | store_err_i;
    if (ctx_q.phase != PhaseDeliver && state.phase == PhaseDeliver) begin
      state.token = state.flags.skipped || phase1_err;
    end

    // Commit a chosen phase-2 decision as converged
    if (state.phase == PhaseResult && state.correlated) begin
      state.flags.converged   = 1'b1;
      state.flags.unconverged = 1'b0;
    end

    ctx_d = state;

    // Look up the cap of the leg one cycle ahead
    cap_d = state.corr ? params_i.corr_cap : params_i.leg_cap[LegIndexW'(state.legs-1'b1)];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
      cap_q <= '0;
      win_start_q <= 1'b0;
      win_skip_q <= 1'b0;
    end else begin
      ctx_q <= ctx_d;
      cap_q <= cap_d;
      win_start_q <= win_start_d;
      win_skip_q <= win_skip_d;
    end
  end

  // Take a window only once the column sets and the injection order have settled
  assign win_ready_o = ctx_q.phase == PhaseIdle && tables_settled_i;
  assign win_start_o = win_start_q;
  assign win_skip_o = win_skip_q;

  assign state_o = ctx_q;
  assign deliver_o = ctx_d.phase == PhaseDeliver;
  assign token_o = ctx_d.token;

  // Let the engine clock stop while the window waits for the other basis
  assign decoding_o = !(ctx_q.phase inside {PhaseIdle, PhaseResult, PhaseDeliver, PhasePartner});

  // Mark the parameters read elsewhere in the sequencer
  logic unused_params;
  assign unused_params = ^{params_i.mem_basis, params_i.scale_mode, params_i.scale_param,
                           params_i.max_beats};

  // Assertions

  `KAO_ASSERT(WindowHeld, win_valid_i && !win_ready_o |=> win_valid_i && $stable(win_i))
  `KAO_ASSERT(VerdictExpected, verdict_i |-> ctx_q.phase == PhaseLayers && !ctx_q.converged)
  `KAO_ASSERT(SolveDoneExpected, solve_done_i |-> solves_pending_q != '0)
  `KAO_ASSERT(SolvesPendingBounded, selecting_grant |-> solves_pending_q != '1)
  `KAO_ASSERT(GrantWhenEligible, granted_i |-> eligible)
  `KAO_ASSERT_NEVER(FallbackAfterSolution,
                    ctx_q.phase == PhaseInject && ctx_q.fallback_next && ctx_q.solutions != '0)
  `KAO_ASSERT_NEVER(WindowWhileUnsettled, win_start_d && !tables_settled_i)

  // Check one delivery per window, and none only after a cut or without a partner window
  `KAO_ASSERT_NEVER(WaitModeClear, ctx_q.phase inside {PhaseDeliver, PhasePartner} && !corr_mode)
  `KAO_ASSERT(DeliverOnce, xchg_done_i |-> ctx_q.phase == PhaseDeliver && !ctx_q.delivered)
  `KAO_ASSERT(DeliveredOrExcused,
              corr_mode && result_load_i && ctx_q.phase == PhaseResult |->
                  ctx_q.delivered || ctx_q.wait_cut || !partner_exists_i || partner_done_i)
  `KAO_ASSERT(Phase2OnCopy,
              ctx_q.phase == PhasePartner && ctx_d.phase == PhaseInject |->
                  partner_copy_i && !ctx_q.token)
  `KAO_ASSERT_NEVER(Phase2Fallback, ctx_q.corr && ctx_q.fallback_next)

`ifdef FORMAL
  // Single-expression forms for a later proof
  DeliverOnceFormal :
  assert property (@(posedge clk_i) !rst_ni || !xchg_done_i ||
                   (ctx_q.phase == PhaseDeliver && !ctx_q.delivered));
  DeliveredOrExcusedFormal :
  assert property (@(posedge clk_i) !rst_ni || !(corr_mode && result_load_i &&
                   ctx_q.phase == PhaseResult) || ctx_q.delivered || ctx_q.wait_cut ||
                   !partner_exists_i || partner_done_i);
`endif

`ifndef KAO_ASSERTIONS_OFF
  // Remember the tag of the iteration that each converged verdict abandons
  logic abandoned_tag_q;
  logic abandoned_tag;

  assign abandoned_tag = verdict_i && verdict_converged_i ? !msg_err_tag : abandoned_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abandoned_tag_q <= 1'b0;
    end else begin
      abandoned_tag_q <= abandoned_tag;
    end
  end

  // Check that only the abandoned iteration reads the message store under the drop flag,
  // and that no message-store error is still held when the window's result loads
  `KAO_ASSERT(MsgErrUnderDropIsAbandoned,
              msg_store_err_i && drop_i |-> msg_store_err_tag_i == abandoned_tag)
  `KAO_ASSERT(MsgErrNotHeldAtResult, result_load_i |-> msg_err_q == '0)
`endif

endmodule
