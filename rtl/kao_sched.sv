// Layer sequencer

`include "kao_assert.svh"

module kao_sched
  import kao_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Control and configuration
    input logic                       run_i,
    input params_t                    params_i,
    input basis_e                     mem_basis_i,
    input geom_t       [   Bases-1:0] geom_i,
    input base_table_t [   Bases-1:0] table_i,
    input logic                       watermark_hit_i,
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

    // Verdicts and pass completion
    input logic verdict_valid_i,
    input logic verdict_ctx_i,
    input logic verdict_converged_i,
    input logic [ScoreW-1:0] verdict_score_i,
    input logic solve_done_i,
    input logic solve_done_ctx_i,

    // Store errors
    input logic [Contexts-1:0] store_err_i,
    input logic [Contexts-1:0] msg_store_err_i,
    input logic                msg_store_err_tag_i,
    input logic [Contexts-1:0] drop_i,

    // Window results
    input  logic                debug_i,
    input  logic [Contexts-1:0] record_free_i,
    output logic                result_valid_o,
    output win_result_t         result_o,
    input  logic                result_ready_i,

    // Engine clock enable
    output logic engine_busy_o
);

  localparam int unsigned PassBeats = Cols;
  localparam int unsigned UnitBeatW = ColW;
  localparam int unsigned IterCountW = CapW + 1;
  localparam int unsigned Units = Contexts + 1;
  localparam int unsigned UnitIndexW = $clog2(Units);
  localparam int unsigned LegIndexW = $clog2(MaxLegs);
  localparam int unsigned BusyMargin = 4;
  localparam int unsigned BusyW = WriteLatencyW + 1;

  // Beat register copies
  localparam int unsigned CopyBoard = 0;
  localparam int unsigned CopyRelay = 1;
  localparam int unsigned CopyPost = 2;
  localparam int unsigned CopyMsg = 3;
  localparam int unsigned BeatCopies = 4;

  typedef enum logic [2:0] {
    PhaseIdle,
    PhaseInject,
    PhaseLayers,
    PhasePass,
    PhaseWaitDone,
    PhaseResult
  } phase_e;

  // Track the decode state of one context
  typedef struct packed {
    phase_e phase;
    window_t window;
    logic [Layers-1:0] active;
    logic [LayerW-1:0] first_step;
    logic [LayerW-1:0] step;
    logic [LegW-1:0] legs;
    logic [SolW-1:0] solutions;
    logic [IterW-1:0] iterations;
    logic [IterCountW-1:0] issued;
    logic [IterCountW-1:0] verdicts;
    logic converged;
    logic halted;
    logic cut_deadline;
    logic cut_watermark;
    logic capture;
    logic [ScoreW-1:0] last_score;
    logic fallback;
    logic [ScoreW-1:0] fallback_score;
    logic fallback_next;
    win_flags_t flags;
  } context_t;

  // Describe the layer or pass being issued
  typedef struct packed {
    logic active;
    logic ctx;
    beat_kind_e kind;
    logic [RowW-1:0] row;
    logic [WinRoundW-1:0] round;
    logic [UnitBeatW-1:0] beat;
    logic [UnitBeatW-1:0] last_beat;
    logic iter_first;
    logic iter_last;
    logic iter_tag;
    logic zero_msg;
    logic restart;
    logic [SetW-1:0] set;
    logic fallback;
  } unit_t;

  // Map walk steps 0 to 7 to rounds 0, 2, 4, 6, 1, 3, 5, 7
  function automatic logic [WinRoundW-1:0] step_round(logic [WinRoundW-1:0] round_step);
    return {round_step[1:0], round_step[2]};
  endfunction

  function automatic logic [RowW-1:0] step_row(logic [LayerW-1:0] step);
    return step[LayerW-1];
  endfunction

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

  // Registers
  context_t [Contexts-1:0] ctx_q, ctx_d;
  logic [Contexts-1:0][CapW-1:0] cap_q, cap_d;
  unit_t unit_q, unit_d;
  beat_t beat_q, beat_d;
  beat_t [BeatCopies-1:0] beat_copy_q;
  logic arbiter_q;
  logic [Contexts-1:0] win_start_q, win_start_d;
  logic [Contexts-1:0] win_skip_q, win_skip_d;
  logic result_valid_q, result_valid_d;
  win_result_t result_q, result_d;
  logic result_last_q;
  logic [BusyW-1:0] busy_count_q, busy_count_d;

  logic [WriteLatencyW-1:0] write_latency_cycles;
  assign write_latency_cycles = write_latency(params_i.max_beats);

  // Offer one candidate unit per context
  unit_t [Contexts-1:0] cand;
  logic [Contexts-1:0] cand_eligible;
  logic [Contexts-1:0] at_boundary;
  logic [Contexts-1:0] cap_reached;
  logic [Contexts-1:0] cut_deadline;
  logic [Contexts-1:0] cut_watermark;
  logic [Contexts-1:0] verdict_now;
  logic [Contexts-1:0] run_ahead_ok;
  logic [Contexts-1:0] conflict;
  logic [Contexts-1:0][LayerW:0] next_step;
  logic [Contexts-1:0][LayerW-1:0] walk_step;
  logic [Contexts-1:0] iter_first;
  logic [Contexts-1:0] iter_last;
  logic [Contexts-1:0][LegW-1:0] leg_index;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      leg_index[c] = ctx_q[c].legs - 1'b1;

      // Find the next layer of the walk
      next_step[c] = lowest_step(steps_after(ctx_q[c].active, ctx_q[c].step));
      iter_first[c] = ctx_q[c].step == ctx_q[c].first_step;
      iter_last[c] = !next_step[c][LayerW];
      walk_step[c] = iter_last[c] ? ctx_q[c].first_step : next_step[c][LayerW-1:0];

      // Check the cap first, then the cuts, at an iteration boundary
      at_boundary[c] = ctx_q[c].phase == PhaseLayers && iter_first[c] && !ctx_q[c].converged &&
          !ctx_q[c].halted;
      cap_reached[c] = ctx_q[c].issued >= IterCountW'(cap_q[c]);
      // A restart leg can be cut before its first iteration, leg 0 never
      cut_deadline[c] = (ctx_q[c].issued != '0 || leg_index[c] != '0) && deadline_hit_i[c];
      cut_watermark[c] = leg_index[c] != '0 && watermark_hit_i;

      // Count a verdict arriving in this cycle
      verdict_now[c] = verdict_valid_i && verdict_ctx_i == c[0];
      run_ahead_ok[c] = ctx_q[c].issued - ctx_q[c].verdicts <= IterCountW'(verdict_now[c]) + 1'b1;

      // Build the candidate unit
      cand[c] = '0;
      cand[c].ctx = c[0];
      cand[c].restart = leg_index[c] != '0;
      cand[c].set = SetW'(leg_index[c] - 1'b1);
      cand[c].last_beat = UnitBeatW'(PassBeats - 1);
      cand_eligible[c] = 1'b0;
      unique case (ctx_q[c].phase)
        PhaseInject: begin
          cand[c].kind = BeatInject;
          cand[c].fallback = ctx_q[c].fallback_next;
          cand_eligible[c] = 1'b1;
        end
        PhasePass: begin
          cand[c].kind = ctx_q[c].capture ? BeatCapture : BeatSolve;
          cand[c].restart = 1'b0;
          cand[c].set = '0;
          cand_eligible[c] = 1'b1;
        end
        PhaseLayers: begin
          cand[c].kind = BeatLayer;
          cand[c].restart = 1'b0;
          cand[c].set = '0;
          cand[c].row = step_row(ctx_q[c].step);
          cand[c].round = step_round(ctx_q[c].step[WinRoundW-1:0]);
          cand[c].last_beat = UnitBeatW'(geom_i[c].row_beats[cand[c].row] - 1'b1);
          cand[c].iter_first = iter_first[c];
          cand[c].iter_last = iter_last[c];
          cand[c].iter_tag = iter_first[c] ? ctx_q[c].issued[0] : !ctx_q[c].issued[0];
          cand[c].zero_msg = iter_first[c] ? ctx_q[c].issued == '0 :
              ctx_q[c].issued == IterCountW'(1);
          cand_eligible[c] = !ctx_q[c].converged && !ctx_q[c].halted && !conflict[c];
          if (iter_first[c]) begin
            cand_eligible[c] = cand_eligible[c] && run_ahead_ok[c] && !cap_reached[c] &&
                !cut_deadline[c] && !cut_watermark[c];
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Grant when no unit is in progress, alternating on contention
  logic grant;
  logic grant_ctx;
  logic [Contexts-1:0] granted;
  assign grant = !unit_q.active && |cand_eligible;
  assign grant_ctx = &cand_eligible ? arbiter_q : cand_eligible[1];

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      granted[c] = grant && grant_ctx == c[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arbiter_q <= 1'b0;
    end else if (grant) begin
      arbiter_q <= !grant_ctx;
    end
  end

  // Steer both candidates and the unit in progress ahead of the grant
  unit_t [Units-1:0] steer_unit;
  logic [Units-1:0] steer_ctx;
  logic [Units-1:0] steer_layer;
  logic [Units-1:0] steer_inject;
  logic [Units-1:0][RowW-1:0] steer_row;
  logic [Units-1:0][WinRoundW-1:0] steer_round;
  logic [Units-1:0][ColW-1:0] steer_beat;
  slot_t [Units-1:0][Slots-1:0] steer_slots;
  logic [Units-1:0][WinCols-1:0] steer_cols;
  window_t [Contexts-1:0] steer_window;
  logic [Contexts-1:0][1:0][LayerW-1:0] steer_step;
  logic [Contexts-1:0][1:0][WinCols-1:0] steer_layer_cols;
  logic [Bases-1:0][Cols-1:0][ColW-1:0] inject_col;
  logic tables_settled;

  always_comb begin
    steer_unit = {unit_q, cand};
    for (int unsigned u = 0; u < Units; u++) begin
      steer_ctx[u] = steer_unit[u].ctx;
      steer_layer[u] = steer_unit[u].kind == BeatLayer;
      steer_inject[u] = steer_unit[u].kind == BeatInject;
      steer_row[u] = steer_unit[u].row;
      steer_round[u] = steer_unit[u].round;
      steer_beat[u] = steer_unit[u].beat;
      if (steer_inject[u] && steer_unit[u].beat < UnitBeatW'(PassBeats)) begin
        steer_beat[u] = inject_col[steer_ctx[u]][steer_unit[u].beat];
      end
    end
    for (int unsigned c = 0; c < Contexts; c++) begin
      steer_window[c]  = ctx_q[c].window;
      steer_step[c][0] = ctx_q[c].step;
      steer_step[c][1] = walk_step[c];
    end
  end

  kao_sched_steer #(
      .Units(Units)
  ) u_steer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .geom_i       (geom_i),
      .table_i      (table_i),
      .window_i     (steer_window),
      .unit_ctx_i   (steer_ctx),
      .unit_layer_i (steer_layer),
      .unit_inject_i(steer_inject),
      .unit_row_i   (steer_row),
      .unit_round_i (steer_round),
      .unit_beat_i  (steer_beat),
      .unit_slots_o (steer_slots),
      .unit_cols_o  (steer_cols),
      .step_i       (steer_step),
      .layer_cols_o (steer_layer_cols),
      .inject_col_o (inject_col),
      .update_i     (table_update_i),
      .settled_o    (tables_settled)
  );

  assign tables_settled_o = tables_settled;

  // Select the unit in progress or the granted candidate
  logic issue;
  logic [UnitIndexW-1:0] source_index;
  unit_t source;
  logic [WinCols-1:0] issue_cols;

  assign issue = unit_q.active | grant;
  assign source_index = unit_q.active ? UnitIndexW'(Contexts) : UnitIndexW'(grant_ctx);
  assign source = steer_unit[source_index];
  assign issue_cols = issue ? steer_cols[source_index] : '0;

  always_comb begin
    beat_d = '0;
    if (issue) begin
      beat_d.valid = 1'b1;
      beat_d.ctx   = source.ctx;
      beat_d.kind  = source.kind;
      beat_d.first = source.beat == '0;
      beat_d.last  = source.beat == source.last_beat;
      beat_d.slot  = steer_slots[source_index];
      if (source.kind == BeatLayer) begin
        beat_d.layer = {source.row, source.round};
        beat_d.beat = BeatW'(source.beat);
        beat_d.iter_first = source.iter_first && beat_d.first;
        beat_d.iter_last = source.iter_last && beat_d.last;
        beat_d.iter_tag = source.iter_tag;
        beat_d.zero_msg = source.zero_msg;
      end else begin
        beat_d.col = steer_beat[source_index];
        beat_d.restart = source.restart;
        beat_d.set = source.set;
        beat_d.fallback = source.fallback;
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

  // Check layer columns against the beats in flight
  logic [Contexts-1:0][WinCols-1:0] cand_cols;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      cand_cols[c] = steer_layer_cols[c][granted[c]&&ctx_q[c].phase==PhaseLayers];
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


  // Sample DEBUG as each window ends
  // A result can wait here for its frame record, and the window must keep the
  // mode it ended in, not one written during that wait.
  logic [Contexts-1:0] ended_debug_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_debug_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        if (ctx_q[c].phase != PhaseResult && ctx_d[c].phase == PhaseResult) begin
          ended_debug_q[c] <= debug_i;
        end
      end
    end
  end

  // Collect the store errors of each context's window
  // A pulse in the start cycle comes from a read made before the start, so the
  // new window takes only its own load flag then.
  logic [Contexts-1:0] store_err_q, store_err_d;

  // Hold message-store errors by iteration tag until the verdict ahead of them
  // A read made by the iteration issued ahead of a converged verdict flags no window. Its
  // error can arrive before that verdict, and is then discarded with it, or after it, while
  // the drop flag is set.
  logic [Contexts-1:0][1:0] msg_err_q, msg_err_d;
  logic [Contexts-1:0][1:0] msg_err_held;
  logic [Contexts-1:0] msg_err_tag;
  logic [Contexts-1:0] msg_err_kept;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      msg_err_held[c] = msg_err_q[c];
      if (msg_store_err_i[c] && !drop_i[c]) begin
        msg_err_held[c][msg_store_err_tag_i] = 1'b1;
      end

      // Keep the judged iteration's own errors, and those of the next one unless it is abandoned
      msg_err_tag[c] = ctx_q[c].verdicts[0];
      msg_err_kept[c] = verdict_now[c] && (msg_err_held[c][msg_err_tag[c]] ||
                                           (!verdict_converged_i && msg_err_held[c][!msg_err_tag[c]]));
      msg_err_d[c] = (verdict_now[c] || win_start_d[c]) ? '0 : msg_err_held[c];

      store_err_d[c] = win_start_d[c] ? win_i[c].store_err : store_err_q[c] | store_err_i[c];
      store_err_d[c] = store_err_d[c] | msg_err_kept[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_err_q <= '0;
      msg_err_q   <= '0;
    end else begin
      store_err_q <= store_err_d;
      msg_err_q   <= msg_err_d;
    end
  end

  // Load the result register
  // A context whose frame record has not drained keeps its result back, so the
  // other context's result is not held behind it in the single result register.
  logic [Contexts-1:0] result_pending;
  logic result_load;
  logic result_ctx;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      result_pending[c] = ctx_q[c].phase == PhaseResult && record_free_i[c];
    end
    result_load = |result_pending && (!result_valid_q || result_ready_i);
    result_ctx = &result_pending ? !result_last_q : result_pending[1];

    result_valid_d = result_valid_q && !result_ready_i;
    result_d = result_q;
    if (result_load) begin
      result_valid_d = 1'b1;
      result_d.ctx = result_ctx;
      result_d.window = ctx_q[result_ctx].window;
      result_d.iterations = ctx_q[result_ctx].iterations;
      result_d.legs = ctx_q[result_ctx].legs;
      result_d.flags = ctx_q[result_ctx].flags;
      result_d.store_err = store_err_q[result_ctx] | store_err_i[result_ctx];
      result_d.debug = ended_debug_q[result_ctx];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_q <= '0;
      result_last_q <= 1'b1;
    end else begin
      result_valid_q <= result_valid_d;
      result_q <= result_d;
      if (result_load) begin
        result_last_q <= result_ctx;
      end
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_o = result_q;

  // Count solution, capture and fallback passes whose selection is still to come
  logic [Contexts-1:0][1:0] solves_pending_q, solves_pending_d;
  logic [Contexts-1:0] selecting_grant;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      selecting_grant[c] = granted[c] && (ctx_q[c].phase == PhasePass ||
                                          (ctx_q[c].phase == PhaseInject && ctx_q[c].fallback_next));
      solves_pending_d[c] = solves_pending_q[c];
      if (selecting_grant[c]) begin
        solves_pending_d[c] = solves_pending_d[c] + 1'b1;
      end
      if (solve_done_i && solve_done_ctx_i == c[0]) begin
        solves_pending_d[c] = solves_pending_d[c] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solves_pending_q <= '0;
    end else begin
      solves_pending_q <= solves_pending_d;
    end
  end

  // Step the context state machines
  always_comb begin
    ctx_d = ctx_q;
    cap_d = '0;
    win_start_d = '0;
    win_skip_d = '0;

    for (int unsigned c = 0; c < Contexts; c++) begin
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
      state = ctx_q[c];
      leg_end = 1'b0;
      leg_completed = 1'b0;
      active = active_layers(
        win_i[c].rounds,
        win_i[c].first_window,
        geom_i[c].row_beats,
        geom_i[c].first_row_mask,
        c[0],
        mem_basis_i
      );
      skip = skip_i[c] || active == '0;
      natural_end = 1'b0;
      leg_cut = 1'b0;
      deadline_stop = 1'b0;
      watermark_stop = 1'b0;

      unique case (state.phase)
        // Accept a window
        PhaseIdle: begin
          if (win_valid_i[c] && win_ready_o[c]) begin
            state = '0;
            state.window = win_i[c];
            state.active = active;
            state.first_step = LayerW'(lowest_step(active));
            state.step = state.first_step;
            state.flags.final_window = win_i[c].final_window;
            win_start_d[c] = 1'b1;
            if (skip) begin
              win_skip_d[c] = 1'b1;
              state.flags.skipped = 1'b1;
              state.phase = PhaseResult;
            end else begin
              state.legs  = LegW'(1);
              state.phase = PhaseInject;
            end
          end
        end

        PhaseInject: begin
          if (granted[c]) begin
            state.fallback_next = 1'b0;
            state.phase = PhaseLayers;
          end
        end

        PhaseLayers: begin
          // Advance the walk
          if (granted[c]) begin
            state.step = walk_step[c];
            if (iter_first[c]) begin
              state.issued = state.issued + 1'b1;
            end
          end

          // Stop at the boundary
          if (at_boundary[c]) begin
            if (cap_reached[c]) begin
              state.halted = 1'b1;
            end else if (cut_deadline[c] || cut_watermark[c]) begin
              state.halted = 1'b1;
              state.cut_deadline = cut_deadline[c];
              state.cut_watermark = cut_watermark[c];
            end
          end

          // Take verdicts
          if (verdict_valid_i && verdict_ctx_i == c[0] && !state.converged) begin
            state.verdicts   = state.verdicts + 1'b1;
            state.last_score = verdict_score_i;
            if (verdict_converged_i) begin
              state.converged = 1'b1;
              state.cut_deadline = 1'b0;
              state.cut_watermark = 1'b0;
              state.iterations = state.iterations + IterW'(ctx_q[c].verdicts) + 1'b1;
              state.solutions = state.solutions + 1'b1;
              state.capture = 1'b0;
              state.phase = PhasePass;
            end
          end else if (ctx_q[c].halted && !ctx_q[c].converged &&
                       ctx_q[c].verdicts == ctx_q[c].issued) begin
            state.iterations = state.iterations + IterW'(ctx_q[c].issued);
            leg_end = 1'b1;
            leg_completed = !ctx_q[c].cut_deadline && !ctx_q[c].cut_watermark;
          end
        end

        // End the leg as the solution pass issues, because its selection needs no wait
        PhasePass: begin
          if (granted[c]) begin
            if (state.capture) begin
              state.phase = PhaseWaitDone;
            end else begin
              leg_end = 1'b1;
            end
          end
        end

        PhaseWaitDone: begin
          if (solves_pending_d[c] == '0) begin
            state.phase = PhaseResult;
          end
        end

        PhaseResult: begin
          if (result_load && result_ctx == c[0]) begin
            state.phase = PhaseIdle;
          end
        end

        default: begin
          state.phase = PhaseIdle;
        end
      endcase

      // Rank a completed leg against the held fallback, the earlier leg winning a tie
      leg_better = leg_completed &&
          (!ctx_q[c].fallback || ctx_q[c].last_score < ctx_q[c].fallback_score);

      // Start the next leg or end the window
      if (leg_end) begin
        natural_end = state.solutions >= params_i.sol_count || state.legs >= params_i.leg_limit;
        leg_cut = state.cut_deadline || state.cut_watermark;
        deadline_stop = leg_cut ? state.cut_deadline : !natural_end && deadline_hit_i[c];
        watermark_stop = leg_cut ? state.cut_watermark : !natural_end && watermark_hit_i;
        state.flags.deadline_cut = deadline_stop;
        state.flags.watermark_cut = watermark_stop;
        if (natural_end || leg_cut || deadline_stop || watermark_stop) begin
          if (state.solutions != '0) begin
            state.flags.converged = 1'b1;
            state.phase = solves_pending_d[c] == '0 ? PhaseResult : PhaseWaitDone;
          end else if (leg_better || !state.fallback) begin
            state.flags.unconverged = 1'b1;
            state.capture = 1'b1;
            state.phase = PhasePass;
          end else begin
            // Commit the held fallback, whose selection may still be on its way
            state.flags.unconverged = 1'b1;
            state.phase = solves_pending_d[c] == '0 ? PhaseResult : PhaseWaitDone;
          end
        end else begin
          // Keep the end of this leg as the fallback while its posterior is injected
          if (state.solutions == '0 && leg_better) begin
            state.fallback = 1'b1;
            state.fallback_score = ctx_q[c].last_score;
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

      ctx_d[c] = state;

      // Look up the cap of the leg one cycle ahead
      cap_d[c] = params_i.leg_cap[LegIndexW'(state.legs-1'b1)];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
      cap_q <= '0;
      win_start_q <= '0;
      win_skip_q <= '0;
    end else begin
      ctx_q <= ctx_d;
      cap_q <= cap_d;
      win_start_q <= win_start_d;
      win_skip_q <= win_skip_d;
    end
  end

  // Take a window only once the column sets and the injection order have settled
  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      win_ready_o[c] = ctx_q[c].phase == PhaseIdle && tables_settled;
    end
  end

  assign win_start_o = win_start_q;
  assign win_skip_o  = win_skip_q;

  // Hold the engine clock on until the last verdict and hard decisions are through
  logic decoding;

  always_comb begin
    decoding = 1'b0;
    for (int unsigned c = 0; c < Contexts; c++) begin
      if (ctx_q[c].phase != PhaseIdle && ctx_q[c].phase != PhaseResult) begin
        decoding = 1'b1;
      end
    end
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

  assign engine_busy_o = decoding | beat_q.valid | (busy_count_q != '0);

  // Mark the run input and the duplicated parameter and geometry fields as unused
  logic unused_inputs;
  assign unused_inputs = ^{
    run_i,
    params_i.mem_basis,
    params_i.scale_mode,
    params_i.scale_param,
    geom_i[0].z,
    geom_i[0].l,
    geom_i[0].m,
    geom_i[0].lane_col,
    geom_i[0].lane_mask,
    geom_i[1].z,
    geom_i[1].l,
    geom_i[1].m,
    geom_i[1].lane_col,
    geom_i[1].lane_mask
  };

  // Assertions

  `KAO_ASSERT_KNOWN(BeatValidKnown, beat_o.valid)
  `KAO_ASSERT(BeatCopiesEqual, beat_o == beat_q && beat_post_o == beat_q && beat_msg_o == beat_q)
  `KAO_ASSERT_KNOWN(ResultValidKnown, result_valid_o)
  `KAO_ASSERT_KNOWN(StoreErrKnown, {store_err_i, msg_store_err_i, drop_i})
  `KAO_ASSERT(MsgStoreErrTagKnown, msg_store_err_i != '0 |-> !$isunknown(msg_store_err_tag_i))
  `KAO_ASSERT_KNOWN(BusyKnown, engine_busy_o)

`ifndef KAO_ASSERTIONS_OFF
  // Check that the beats of a layer or pass follow in consecutive cycles
  typedef struct packed {
    logic valid;
    logic last;
    logic ctx;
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
  assign beat_row_beats = geom_i[beat_o.ctx].row_beats[beat_o.layer[LayerW-1]];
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

  // Check handshakes, verdicts and pass completion
  for (genvar c = 0; c < Contexts; c++) begin : g_handshake
    `KAO_ASSERT(WindowHeld,
                win_valid_i[c] && !win_ready_o[c] |=> win_valid_i[c] && $stable(win_i[c]))
    `KAO_ASSERT(VerdictExpected,
                verdict_valid_i && verdict_ctx_i == 1'(c) |->
                    ctx_q[c].phase == PhaseLayers && !ctx_q[c].converged)
    `KAO_ASSERT(SolveDoneExpected,
                solve_done_i && solve_done_ctx_i == 1'(c) |-> solves_pending_q[c] != '0)
    `KAO_ASSERT(SolvesPendingBounded, selecting_grant[c] |-> solves_pending_q[c] != '1)
    `KAO_ASSERT_NEVER(
        FallbackAfterSolution,
        ctx_q[c].phase == PhaseInject && ctx_q[c].fallback_next && ctx_q[c].solutions != '0)
    `KAO_ASSERT(FallbackOnRestart,
                beat_o.valid && beat_o.ctx == 1'(c) && beat_o.fallback |->
                    beat_o.kind == BeatInject && beat_o.restart)
  end
  `KAO_ASSERT(ResultHeld, result_valid_o && !result_ready_i |=> result_valid_o && $stable(result_o))

  // Check that no window or beat starts on unsettled column sets
  `KAO_ASSERT_NEVER(WindowWhileUnsettled, |win_start_d && !tables_settled)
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
        if (beat_o.valid && beat_o.ctx == c[0] && beat_o.kind == BeatInject) begin
          started_q[c] <= '0;
          judged_q[c]  <= '0;
        end else begin
          if (beat_o.valid && beat_o.ctx == c[0] && beat_o.iter_first) begin
            started_q[c] <= started_q[c] + 1'b1;
          end
          if (verdict_valid_i && verdict_ctx_i == c[0]) begin
            judged_q[c] <= judged_q[c] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar c = 0; c < Contexts; c++) begin : g_run_ahead
    `KAO_ASSERT(RunAheadLimit,
                beat_o.valid && beat_o.ctx == 1'(c) && beat_o.iter_first |->
                    started_q[c] - judged_q[c] <= IterCountW'(1))
  end

  // Remember the tag of the iteration that each converged verdict abandons
  logic [Contexts-1:0] abandoned_tag_q;
  logic [Contexts-1:0] abandoned_tag;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      abandoned_tag[c] = verdict_now[c] && verdict_converged_i ? !msg_err_tag[c] :
          abandoned_tag_q[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abandoned_tag_q <= '0;
    end else begin
      abandoned_tag_q <= abandoned_tag;
    end
  end

  // Check that only the abandoned iteration reads the message store under the drop flag,
  // and that no message-store error is still held when its window's result loads
  for (genvar c = 0; c < Contexts; c++) begin : g_msg_err
    `KAO_ASSERT(MsgErrUnderDropIsAbandoned,
                msg_store_err_i[c] && drop_i[c] |-> msg_store_err_tag_i == abandoned_tag[c])
    `KAO_ASSERT(MsgErrNotHeldAtResult, result_load && result_ctx == 1'(c) |-> msg_err_q[c] == '0)
  end
`endif

endmodule
