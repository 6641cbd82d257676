// Layer sequencer

`include "kao_assert.svh"

module kao_sched
  import kao_pkg::*;
  import kao_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Control and configuration
    input logic        [  Blocks-1:0] run_i,
    input params_t                    params_i,
    input basis_e                     mem_basis_i,
    input geom_t       [   Bases-1:0] geom_i,
    input base_table_t [   Bases-1:0] table_i,
    input logic        [  Blocks-1:0] watermark_hit_i,
    input logic        [Contexts-1:0] deadline_hit_i,
    input logic                       table_update_i,
    output logic                      tables_settled_o,

    // Window hand-over
    input  logic    [Contexts-1:0] win_valid_i,
    input  window_t [Contexts-1:0] win_i,
    output logic    [Contexts-1:0] win_ready_o,
    input  logic    [Contexts-1:0] skip_i,

    // Issue, stage 0, one copy per consumer
    output beat_t                beat_o,
    output beat_t                beat_post_o,
    output beat_t                beat_msg_o,
    output logic  [Contexts-1:0] win_start_o,
    output logic  [Contexts-1:0] win_skip_o,
    output logic  [  Blocks-1:0] issue_block_o,

    // Verdicts and pass completion
    input logic              verdict_valid_i,
    input ctx_t              verdict_ctx_i,
    input logic              verdict_converged_i,
    input logic [ScoreW-1:0] verdict_score_i,
    input logic              solve_done_i,
    input ctx_t              solve_done_ctx_i,
    input logic              solve_corr_i,

    // End of stream of every context
    input logic [Contexts-1:0]             last_valid_i,
    input logic [Contexts-1:0]             last_empty_i,
    input logic [Contexts-1:0][RoundW-1:0] last_round_i,

    // Correlated exchange
    output logic [Contexts-1:0]                xchg_req_o,
    output logic [Contexts-1:0]                xchg_token_o,
    output logic [Contexts-1:0][WinRounds-1:0] xchg_shared_o,
    input  logic [Contexts-1:0]                xchg_done_i,
    input  logic [Contexts-1:0]                xchg_copy_i,
    output logic [Contexts-1:0]                cond_held_o,
    output logic [  Blocks-1:0]                corr_leg_o,
    output logic [  Blocks-1:0]                corr_win_o,

    // Store errors
    input logic [Contexts-1:0] store_err_i,
    input logic [Contexts-1:0] msg_store_err_i,
    input logic                msg_store_err_tag_i,
    input logic [Contexts-1:0] drop_i,

    // Window results
    input  logic [  Blocks-1:0] debug_i,
    input  logic [Contexts-1:0] record_free_i,
    output logic                result_valid_o,
    output win_result_t         result_o,
    input  logic                result_ready_i,

    // Engine clock enable
    output logic engine_busy_o
);

  localparam int unsigned PassBeats = Cols;
  localparam int unsigned BusyMargin = 4;
  localparam int unsigned BusyW = WriteLatencyW + 1;

  // Beat register copies
  localparam int unsigned CopyBoard = 0;
  localparam int unsigned CopyRelay = 1;
  localparam int unsigned CopyPost = 2;
  localparam int unsigned CopyMsg = 3;
  localparam int unsigned BeatCopies = 4;

  function automatic ctx_t onehot_ctx(logic [Contexts-1:0] onehot);
    ctx_t index;
    index = '0;
    for (int unsigned c = 0; c < Contexts; c++) begin
      if (onehot[c]) begin
        index = index | ctx_t'(c);
      end
    end
    return index;
  endfunction

  unit_t unit_q, unit_d;
  beat_t beat_q, beat_d;
  beat_t [BeatCopies-1:0] beat_copy_q;
  logic result_valid_q, result_valid_d;
  win_result_t result_q, result_d;
  logic [BusyW-1:0] busy_count_q, busy_count_d;

  logic [WriteLatencyW-1:0] write_latency_cycles;
  assign write_latency_cycles = write_latency(params_i.max_beats);

  // Context state machines
  unit_t [Contexts-1:0] cand;
  logic [Contexts-1:0] cand_eligible;
  logic [Contexts-1:0] granted;
  logic [Contexts-1:0] conflict;
  logic [Contexts-1:0] corr_pass_busy;
  logic [Contexts-1:0][LayerW-1:0] walk_step;
  logic [Contexts-1:0] verdict_now;
  logic [Contexts-1:0] solve_done_now;
  logic [Contexts-1:0] partner_exists;
  logic [Contexts-1:0] partner_done;
  logic [Contexts-1:0] partner_copy;
  logic [Contexts-1:0] partner_token;
  logic [Contexts-1:0] corr_deliver;
  logic [Contexts-1:0] corr_token;
  logic [Contexts-1:0] result_pending;
  logic [Contexts-1:0] result_granted;
  logic [Contexts-1:0] corr_commit;
  context_t [Contexts-1:0] ctx_state;
  logic [Contexts-1:0] ctx_store_err;
  logic [Contexts-1:0] ctx_debug;
  logic [Contexts-1:0] ctx_decoding;
  logic tables_settled;
  logic result_load;

  for (genvar c = 0; c < Contexts; c++) begin : g_ctx
    localparam ctx_t Ctx = ctx_t'(c);
    localparam int unsigned Block = c / Bases;

    assign verdict_now[c] = verdict_valid_i && verdict_ctx_i == Ctx;
    assign solve_done_now[c] = solve_done_i && solve_done_ctx_i == Ctx;

    kao_sched_ctx #(
        .Ctx(Ctx)
    ) u_ctx (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .params_i           (params_i),
        .mem_basis_i        (mem_basis_i),
        .row_beats_i        (geom_i[ctx_basis(Ctx)].row_beats),
        .first_row_mask_i   (geom_i[ctx_basis(Ctx)].first_row_mask),
        .tables_settled_i   (tables_settled),
        .deadline_hit_i     (deadline_hit_i[c]),
        .watermark_hit_i    (watermark_hit_i[Block]),
        .debug_i            (debug_i[Block]),
        .win_valid_i        (win_valid_i[c]),
        .win_i              (win_i[c]),
        .win_ready_o        (win_ready_o[c]),
        .skip_i             (skip_i[c]),
        .win_start_o        (win_start_o[c]),
        .win_skip_o         (win_skip_o[c]),
        .cand_o             (cand[c]),
        .eligible_o         (cand_eligible[c]),
        .granted_i          (granted[c]),
        .conflict_i         (conflict[c]),
        .walk_step_o        (walk_step[c]),
        .pass_busy_i        (corr_pass_busy[c]),
        .verdict_i          (verdict_now[c]),
        .verdict_converged_i(verdict_converged_i),
        .verdict_score_i    (verdict_score_i),
        .solve_done_i       (solve_done_now[c]),
        .solve_corr_i       (solve_corr_i),
        .partner_exists_i   (partner_exists[c]),
        .partner_done_i     (partner_done[c]),
        .partner_copy_i     (partner_copy[c]),
        .partner_token_i    (partner_token[c]),
        .xchg_done_i        (xchg_done_i[c]),
        .deliver_o          (corr_deliver[c]),
        .token_o            (corr_token[c]),
        .store_err_i        (store_err_i[c]),
        .msg_store_err_i    (msg_store_err_i[c]),
        .msg_store_err_tag_i(msg_store_err_tag_i),
        .drop_i             (drop_i[c]),
        .record_free_i      (record_free_i[c]),
        .result_pending_o   (result_pending[c]),
        .result_load_i      (corr_commit[c]),
        .state_o            (ctx_state[c]),
        .result_store_err_o (ctx_store_err[c]),
        .result_debug_o     (ctx_debug[c]),
        .decoding_o         (ctx_decoding[c])
    );
  end

  // Grant one unit at a time, round robin
  logic grant;
  ctx_t grant_ctx;

  kao_sched_arb #(
      .Requesters(Contexts)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (unit_q.active ? '0 : cand_eligible),
      .advance_i    (1'b1),
      .grant_o      (granted),
      .grant_valid_o(grant)
  );

  assign grant_ctx = onehot_ctx(granted);

  // Hold the result of a phase 2 while one of its passes still issues
  // A cut can end phase 2 at its first boundary while the pass is still on its way to
  // kao_relay, and the result frees the conditioning store, which the next copy may then
  // overwrite under the last reads of the pass.
  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      corr_pass_busy[c] = (unit_q.active && unit_q.ctx == ctx_t'(c) &&
                           unit_q.kind != BeatLayer && unit_q.corr) ||
          (beat_q.valid && beat_q.ctx == ctx_t'(c) && beat_q.kind != BeatLayer && beat_q.corr);
    end
  end

  // Select the unit in progress or the granted candidate
  // The grant follows the eligibility of its own cycle, because a verdict, deadline or
  // watermark arriving in that cycle must move it as in the 1-block build. Only the
  // selected unit is steered, so the path from the grant through the steering to the beat
  // register is the longest of the unit.
  logic issue;
  unit_t source;

  assign issue  = unit_q.active | grant;
  assign source = unit_q.active ? unit_q : cand[grant_ctx];

  // Steer the selected unit
  window_t [Contexts-1:0] steer_window;
  logic [Contexts-1:0][1:0][LayerW-1:0] steer_step;
  logic [Contexts-1:0][1:0][WinCols-1:0] steer_layer_cols;
  logic [Bases-1:0][Cols-1:0][ColW-1:0] inject_col;
  logic source_inject;
  logic [ColW-1:0] source_beat;
  slot_t [Slots-1:0] source_slots;
  logic [WinCols-1:0] source_cols;
  logic [WinCols-1:0] issue_cols;

  always_comb begin
    source_inject = source.kind == BeatInject;
    source_beat = source.beat;
    if (source_inject && source.beat < UnitBeatW'(PassBeats)) begin
      source_beat = inject_col[ctx_basis(source.ctx)][source.beat];
    end
    for (int unsigned c = 0; c < Contexts; c++) begin
      steer_window[c]  = ctx_state[c].window;
      steer_step[c][0] = ctx_state[c].step;
      steer_step[c][1] = walk_step[c];
    end
  end

  kao_sched_steer #(
      .Units(1)
  ) u_steer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .geom_i       (geom_i),
      .table_i      (table_i),
      .window_i     (steer_window),
      .unit_ctx_i   (source.ctx),
      .unit_layer_i (source.kind == BeatLayer),
      .unit_inject_i(source_inject),
      .unit_row_i   (source.row),
      .unit_round_i (source.round),
      .unit_beat_i  (source_beat),
      .unit_slots_o (source_slots),
      .unit_cols_o  (source_cols),
      .step_i       (steer_step),
      .layer_cols_o (steer_layer_cols),
      .inject_col_o (inject_col),
      .update_i     (table_update_i),
      .settled_o    (tables_settled)
  );

  assign tables_settled_o = tables_settled;
  assign issue_cols = issue ? source_cols : '0;

  always_comb begin
    beat_d = '0;
    if (issue) begin
      beat_d.valid = 1'b1;
      beat_d.ctx   = source.ctx;
      beat_d.kind  = source.kind;
      beat_d.first = source.beat == '0;
      beat_d.last  = source.beat == source.last_beat;
      beat_d.slot  = source_slots;
      if (source.kind == BeatLayer) begin
        beat_d.layer = {source.row, source.round};
        beat_d.beat = BeatW'(source.beat);
        beat_d.iter_first = source.iter_first && beat_d.first;
        beat_d.iter_last = source.iter_last && beat_d.last;
        beat_d.iter_tag = source.iter_tag;
        beat_d.zero_msg = source.zero_msg;
      end else begin
        beat_d.col = source_beat;
        beat_d.restart = source.restart;
        beat_d.set = source.set;
        beat_d.fallback = source.fallback;
        beat_d.corr = source.corr;
      end
    end
  end

  always_comb begin
    unit_d = '0;
    if (issue) begin
      unit_d = source;
      unit_d.active = source.beat != source.last_beat;
      unit_d.beat = source.beat + 1'b1;
    end
  end

  // Keep the unit register apart from the beat copies. Its ctx and kind flops share their
  // input with the copies, and a merged flop would carry the steering loads to a consumer.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_q <= '0;
    end else begin
      unit_q <= unit_d;
    end
  end

  // Register the beat once per consumer
  for (genvar copy = 0; copy < BeatCopies; copy++) begin : g_beat_copy
    // Keep every copy, because synthesis merges flops with one input otherwise
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        beat_copy_q[copy] <= '0;
      end else begin
        beat_copy_q[copy] <= beat_d;
      end
    end
  end

  assign beat_q      = beat_copy_q[CopyBoard];
  assign beat_o      = beat_copy_q[CopyRelay];
  assign beat_post_o = beat_copy_q[CopyPost];
  assign beat_msg_o  = beat_copy_q[CopyMsg];

  // Flag the block of the issued beat
  always_comb begin
    for (int unsigned b = 0; b < Blocks; b++) begin
      issue_block_o[b] = beat_q.valid && ctx_block(beat_q.ctx) == block_t'(b);
    end
  end

  // Check layer columns against the beats in flight
  logic [Contexts-1:0][WinCols-1:0] cand_cols;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      cand_cols[c] = steer_layer_cols[c][granted[c]&&ctx_state[c].phase==PhaseLayers];
    end
  end

  kao_sched_board u_board (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .write_latency_i    (write_latency_cycles),
      .issue_i            (issue),
      .issue_ctx_i        (source.ctx),
      .issue_cols_i       (issue_cols),
      .cand_cols_i        (cand_cols),
      .conflict_o         (conflict),
      .verdict_valid_i    (verdict_valid_i),
      .verdict_ctx_i      (verdict_ctx_i),
      .verdict_converged_i(verdict_converged_i),
      .beat_i             (beat_q)
  );

  // Load the result register
  // A context whose frame record has not drained keeps its result back, so the
  // other contexts' results are not held behind it in the single result register.
  logic result_grant;
  ctx_t result_ctx;

  kao_sched_arb #(
      .Requesters(Contexts)
  ) u_result_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (result_pending),
      .advance_i    (result_load),
      .grant_o      (result_granted),
      .grant_valid_o(result_grant)
  );

  always_comb begin
    result_load = result_grant && (!result_valid_q || result_ready_i);
    result_ctx = onehot_ctx(result_granted);
    corr_commit = result_load ? result_granted : '0;

    result_valid_d = result_valid_q && !result_ready_i;
    result_d = result_q;
    if (result_load) begin
      result_valid_d = 1'b1;
      result_d.ctx = result_ctx;
      result_d.window = ctx_state[result_ctx].window;
      result_d.iterations = ctx_state[result_ctx].iterations;
      result_d.legs = ctx_state[result_ctx].legs;
      result_d.flags = ctx_state[result_ctx].flags;
      result_d.store_err = ctx_store_err[result_ctx];
      result_d.correlated = ctx_state[result_ctx].correlated;
      result_d.debug = ctx_debug[result_ctx];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_q <= '0;
    end else begin
      result_valid_q <= result_valid_d;
      result_q <= result_d;
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_o = result_q;

  // Exchange the phase-1 decisions of the two contexts of each block
  logic corr_mode;
  window_t [Contexts-1:0] corr_window;

  assign corr_mode = params_i.corr_mode;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      corr_window[c] = ctx_state[c].window;
    end
  end

  kao_sched_corr u_corr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .run_i           (run_i),
      .window_i        (corr_window),
      .deliver_i       (corr_deliver),
      .token_i         (corr_token),
      .commit_i        (corr_commit),
      .last_valid_i    (last_valid_i),
      .last_empty_i    (last_empty_i),
      .last_round_i    (last_round_i),
      .partner_exists_o(partner_exists),
      .partner_done_o  (partner_done),
      .partner_copy_o  (partner_copy),
      .partner_token_o (partner_token),
      .cond_held_o     (cond_held_o),
      .xchg_req_o      (xchg_req_o),
      .xchg_token_o    (xchg_token_o),
      .xchg_shared_o   (xchg_shared_o),
      .xchg_done_i     (xchg_done_i),
      .xchg_copy_i     (xchg_copy_i)
  );

  // Hold the engine clock on until the last verdict and hard decisions are through
  always_comb begin
    if (issue) begin
      busy_count_d = BusyW'(write_latency_cycles) + BusyW'(BusyMargin);
    end else if (busy_count_q != '0) begin
      busy_count_d = busy_count_q - 1'b1;
    end else begin
      busy_count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_count_q <= '0;
    end else begin
      busy_count_q <= busy_count_d;
    end
  end

  assign engine_busy_o = |ctx_decoding | beat_q.valid | (busy_count_q != '0);

  // Pulse once per phase-2 leg and once per window that commits a phase-2 decision
  always_comb begin
    for (int unsigned b = 0; b < Blocks; b++) begin
      corr_leg_o[b] = beat_q.valid && beat_q.first && beat_q.kind == BeatInject && beat_q.corr &&
          ctx_block(beat_q.ctx) == block_t'(b);
      corr_win_o[b] = result_valid_q && result_ready_i && result_q.correlated &&
          ctx_block(result_q.ctx) == block_t'(b);
    end
  end

  // Mark the duplicated parameter and geometry fields as unused
  logic unused_inputs;

  always_comb begin
    unused_inputs = ^{params_i.mem_basis, params_i.scale_mode, params_i.scale_param};
    for (int unsigned basis = 0; basis < Bases; basis++) begin
      unused_inputs ^= ^{geom_i[basis].z, geom_i[basis].l, geom_i[basis].m,
                         geom_i[basis].lane_col, geom_i[basis].lane_mask};
    end
  end

  // Assertions

  `KAO_ASSERT_KNOWN(BeatValidKnown, beat_o.valid)
  `KAO_ASSERT(BeatCopiesEqual, beat_o == beat_q && beat_post_o == beat_q && beat_msg_o == beat_q)
  `KAO_ASSERT_KNOWN(ResultValidKnown, result_valid_o)
  `KAO_ASSERT_KNOWN(StoreErrKnown, {store_err_i, msg_store_err_i, drop_i})
  `KAO_ASSERT(MsgStoreErrTagKnown, msg_store_err_i != '0 |-> !$isunknown(msg_store_err_tag_i))
  `KAO_ASSERT_KNOWN(BusyKnown, engine_busy_o)
  `KAO_ASSERT(CtxInRange, verdict_valid_i |-> 32'(verdict_ctx_i) < Contexts)

`ifndef KAO_ASSERTIONS_OFF
  // Check that the beats of a layer or pass follow in consecutive cycles
  typedef struct packed {
    logic valid;
    logic last;
    ctx_t ctx;
    beat_kind_e kind;
    logic [LayerW-1:0] layer;
    logic [BeatW-1:0] beat;
    logic [ColW-1:0] col;
  } beat_order_t;

  beat_order_t beat_past_q;
  logic beat_continues;
  logic beat_follows;
  logic [BeatCountW-1:0] beat_row_beats;
  logic beat_last_column;
  logic layer_beat_last;
  logic [ColW-1:0] pass_index_q;
  logic [ColW-1:0] pass_index;
  logic [Cols-1:0] pass_cols_q;
  logic [Cols-1:0] pass_cols;

  // Count the beats of a pass and collect its columns
  assign pass_index = beat_o.first ? '0 : pass_index_q + 1'b1;
  assign pass_cols  = (beat_o.first ? '0 : pass_cols_q) | (Cols'(1) << beat_o.col);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_index_q <= '0;
      pass_cols_q  <= '0;
    end else if (beat_o.valid && beat_o.kind != BeatLayer) begin
      pass_index_q <= pass_index;
      pass_cols_q  <= pass_cols;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_past_q <= '0;
    end else begin
      beat_past_q.valid <= beat_o.valid;
      beat_past_q.last  <= beat_o.last;
      beat_past_q.ctx   <= beat_o.ctx;
      beat_past_q.kind  <= beat_o.kind;
      beat_past_q.layer <= beat_o.layer;
      beat_past_q.beat  <= beat_o.beat;
      beat_past_q.col   <= beat_o.col;
    end
  end

  assign beat_continues = beat_past_q.valid && !beat_past_q.last;
  assign beat_follows = beat_o.valid && !beat_o.first && beat_o.ctx == beat_past_q.ctx &&
      beat_o.kind == beat_past_q.kind && (beat_o.kind == BeatLayer ?
      beat_o.layer == beat_past_q.layer && beat_o.beat == beat_past_q.beat + 1'b1 :
      beat_o.kind == BeatInject || beat_o.col == beat_past_q.col + 1'b1);
  assign beat_row_beats = geom_i[ctx_basis(beat_o.ctx)].row_beats[beat_o.layer[LayerW-1]];
  assign beat_last_column = pass_index == ColW'(PassBeats - 1);
  assign layer_beat_last = BeatCountW'(beat_o.beat) + 1'b1 == beat_row_beats;

  `KAO_ASSERT(BeatsConsecutive, beat_continues |-> beat_follows)
  `KAO_ASSERT(LayerLastBeat,
              beat_o.valid && beat_o.kind == BeatLayer |-> beat_o.last == layer_beat_last)
  `KAO_ASSERT(PassLength,
              beat_o.valid && beat_o.kind != BeatLayer |-> beat_o.last == beat_last_column)
  `KAO_ASSERT(
      PassStartsAtColumn0,
      beat_o.valid && beat_o.kind inside {BeatSolve, BeatCapture} && beat_o.first |-> beat_o.col == '0)
  `KAO_ASSERT(PassCoversColumns,
              beat_o.valid && beat_o.kind != BeatLayer && beat_o.last |-> &pass_cols)
  `KAO_ASSERT(IterFirstOnFirstBeat,
              beat_o.valid && beat_o.kind == BeatLayer && beat_o.iter_first |-> beat_o.first)
`endif

  // Check the fallback flag and the result hand-over
  `KAO_ASSERT(FallbackOnRestart,
              beat_o.valid && beat_o.fallback |-> beat_o.kind == BeatInject && beat_o.restart)
  `KAO_ASSERT(ResultHeld, result_valid_o && !result_ready_i |=> result_valid_o && $stable(result_o))

  // Check that correlated mode stays out of the way with the mode clear
  `KAO_ASSERT_NEVER(CorrBeatModeClear, beat_o.valid && beat_o.corr && !corr_mode)
  `KAO_ASSERT_NEVER(CorrLegModeClear, |corr_leg_o && !corr_mode)
  `KAO_ASSERT_NEVER(CorrResultModeClear, result_valid_o && result_o.correlated && !corr_mode)

`ifdef FORMAL
  // Single-expression form for a later proof
  CorrBeatModeClearFormal :
  assert property (@(posedge clk_i) !rst_ni || !(beat_o.valid && beat_o.corr && !corr_mode));
`endif

  // Check that no beat starts on unsettled column sets
  `KAO_ASSERT_NEVER(BeatWhileUnsettled, issue && !tables_settled)

`ifndef KAO_ASSERTIONS_OFF
  // Count started iterations against verdicts in each leg
  logic [Contexts-1:0][IterCountW-1:0] started_q;
  logic [Contexts-1:0][IterCountW-1:0] judged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= '0;
      judged_q  <= '0;
    end else begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        if (beat_o.valid && beat_o.ctx == ctx_t'(c) && beat_o.kind == BeatInject) begin
          started_q[c] <= '0;
          judged_q[c]  <= '0;
        end else begin
          if (beat_o.valid && beat_o.ctx == ctx_t'(c) && beat_o.iter_first) begin
            started_q[c] <= started_q[c] + 1'b1;
          end
          if (verdict_now[c]) begin
            judged_q[c] <= judged_q[c] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar c = 0; c < Contexts; c++) begin : g_run_ahead
    `KAO_ASSERT(RunAheadLimit,
                beat_o.valid && beat_o.ctx == ctx_t'(c) && beat_o.iter_first |->
                    started_q[c] - judged_q[c] <= IterCountW'(1))
  end
`endif

endmodule
