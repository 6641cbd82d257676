// Layer sequencer unit test

module kao_sched_tb;
  import kao_pkg::*;

  localparam int unsigned MaxBeatsUsed = 2;
  localparam int unsigned SolveDelay = 8;
  localparam int unsigned TimeoutCycles = 20000;
  // A whole walk of the 16 table beats, the least hold after a table change
  localparam int unsigned WalkCycles = 16;
  localparam int RoundOrder[WinRounds] = '{0, 2, 4, 6, 1, 3, 5, 7};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Blocks-1:0] run = '0;

  params_t params;
  geom_t [Bases-1:0] geom;
  base_table_t [Bases-1:0] base_table;
  logic [Blocks-1:0] watermark_hit;
  logic [Contexts-1:0] deadline_hit;
  logic [Contexts-1:0] win_valid;
  window_t [Contexts-1:0] win;
  logic [Contexts-1:0] win_ready;
  logic [Contexts-1:0] skip;
  beat_t beat;
  beat_t beat_post;
  beat_t beat_msg;
  logic [Contexts-1:0] win_start;
  logic [Contexts-1:0] win_skip;
  logic verdict_valid;
  ctx_t verdict_ctx;
  logic verdict_converged;
  logic [ScoreW-1:0] verdict_score;
  logic solve_done;
  ctx_t solve_done_ctx;
  logic [Contexts-1:0] store_err;
  logic [Contexts-1:0] msg_store_err;
  logic msg_store_err_tag;
  logic [Contexts-1:0] drop_flag;
  logic result_valid;
  win_result_t result;
  logic result_ready;
  logic [Blocks-1:0] debug;
  logic [Contexts-1:0] record_free;
  logic engine_busy;
  logic table_update;
  logic tables_settled;
  logic solve_corr;
  logic [Contexts-1:0] last_valid;
  logic [Contexts-1:0] last_empty;
  logic [Contexts-1:0][RoundW-1:0] last_round;
  logic [Contexts-1:0] xchg_req;
  logic [Contexts-1:0] xchg_token;
  logic [Contexts-1:0][WinRounds-1:0] xchg_shared;
  logic [Contexts-1:0] xchg_done;
  logic [Contexts-1:0] xchg_copy;
  logic [Contexts-1:0] cond_held;
  logic [Blocks-1:0] corr_leg;
  logic [Blocks-1:0] corr_win;
  logic [Blocks-1:0] issue_block;

  kao_sched u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .run_i              (run),
      .params_i           (params),
      .mem_basis_i        (params.mem_basis),
      .geom_i             (geom),
      .table_i            (base_table),
      .watermark_hit_i    (watermark_hit),
      .deadline_hit_i     (deadline_hit),
      .table_update_i     (table_update),
      .tables_settled_o   (tables_settled),
      .win_valid_i        (win_valid),
      .win_i              (win),
      .win_ready_o        (win_ready),
      .skip_i             (skip),
      .beat_o             (beat),
      .beat_post_o        (beat_post),
      .beat_msg_o         (beat_msg),
      .win_start_o        (win_start),
      .win_skip_o         (win_skip),
      .issue_block_o      (issue_block),
      .verdict_valid_i    (verdict_valid),
      .verdict_ctx_i      (verdict_ctx),
      .verdict_converged_i(verdict_converged),
      .verdict_score_i    (verdict_score),
      .solve_done_i       (solve_done),
      .solve_done_ctx_i   (solve_done_ctx),
      .solve_corr_i       (solve_corr),
      .last_valid_i       (last_valid),
      .last_empty_i       (last_empty),
      .last_round_i       (last_round),
      .xchg_req_o         (xchg_req),
      .xchg_token_o       (xchg_token),
      .xchg_shared_o      (xchg_shared),
      .xchg_done_i        (xchg_done),
      .xchg_copy_i        (xchg_copy),
      .cond_held_o        (cond_held),
      .corr_leg_o         (corr_leg),
      .corr_win_o         (corr_win),
      .store_err_i        (store_err),
      .msg_store_err_i    (msg_store_err),
      .msg_store_err_tag_i(msg_store_err_tag),
      .drop_i             (drop_flag),
      .debug_i            (debug),
      .record_free_i      (record_free),
      .result_valid_o     (result_valid),
      .result_o           (result),
      .result_ready_i     (result_ready),
      .engine_busy_o      (engine_busy)
  );

  always #5 clk = ~clk;

  int unsigned cycle;
  int unsigned errors;
  int Latency;
  int unsigned checks;

  task automatic fail(string message);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, message);
  endtask

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endtask

  // Hand-written base table
  // Basis X: bank_j = 3j mod 8, row 0 has two beats, row 1 one beat.
  // Basis Z: bank_j = (j + 2) mod 8, row 0 one beat reading column 0 in two rounds, row 1 empty.
  function automatic entry_t make_entry(int offset, int col, int shift_x, int shift_y,
                                        bit merge_next);
    entry_t entry;
    entry.valid = 1'b1;
    entry.offset = offset[0];
    entry.col = ColW'(col);
    entry.shift_x = LaneW'(shift_x);
    entry.shift_y = LaneW'(shift_y);
    entry.merge_next = merge_next;
    return entry;
  endfunction

  function automatic int bank_of(int basis, int col);
    return basis == 0 ? (3 * col) % 8 : (col + 2) % 8;
  endfunction

  task automatic place(int basis, int row, int beat_index, entry_t entry);
    int base_slot;
    base_slot = (bank_of(basis, int'(entry.col)) - int'(entry.offset) + 8) % 8;
    if (base_table[basis][row][beat_index][base_slot].valid) begin
      $fatal(1, "test table: slot clash");
    end
    base_table[basis][row][beat_index][base_slot] = entry;
  endtask

  // Announce a table or geometry change made at this falling edge, as the loader does
  longint update_cycle;

  task automatic announce_tables();
    table_update = 1'b1;
    update_cycle = longint'(cycle);
    @(negedge clk);
    table_update = 1'b0;
  endtask

  task automatic build_config();
    base_table = '0;
    geom = '0;
    for (int basis = 0; basis < Bases; basis++) begin
      geom[basis].z = 7'd12;
      geom[basis].l = 7'd3;
      geom[basis].m = 7'd4;
      geom[basis].final_col_mask = '1;
      for (int j = 0; j < Cols; j++) begin
        geom[basis].col_bank[j] = SlotW'(bank_of(basis, j));
      end
    end
    geom[0].row_beats[0] = 3'd2;
    geom[0].row_beats[1] = 3'd1;
    geom[0].first_row_mask = 2'b01;
    geom[1].row_beats[0] = 3'd1;
    geom[1].row_beats[1] = 3'd0;
    geom[1].first_row_mask = 2'b11;
    geom[1].final_col_mask[11] = 1'b0;

    place(0, 0, 0, make_entry(0, 0, 3, 1, 1'b0));
    place(0, 0, 0, make_entry(0, 1, 6, 2, 1'b0));
    place(0, 0, 0, make_entry(1, 2, 9, 3, 1'b0));
    place(0, 0, 1, make_entry(0, 3, 0, 0, 1'b1));
    place(0, 0, 1, make_entry(1, 4, 4, 1, 1'b0));
    place(0, 1, 0, make_entry(0, 5, 8, 2, 1'b0));
    place(0, 1, 0, make_entry(1, 1, 1, 3, 1'b0));
    place(0, 1, 0, make_entry(0, 7, 2, 0, 1'b0));
    place(1, 0, 0, make_entry(0, 0, 5, 1, 1'b0));
    place(1, 0, 0, make_entry(1, 0, 7, 2, 1'b0));
    place(1, 0, 0, make_entry(0, 11, 11, 3, 1'b0));

    params = '0;
    params.mem_basis = BasisX;
    params.max_beats = BeatCountW'(MaxBeatsUsed);
    params.leg_limit = LegW'(3);
    params.sol_count = SolW'(1);
    params.leg_cap[0] = CapW'(3);
    params.leg_cap[1] = CapW'(2);
    params.leg_cap[2] = CapW'(2);
    Latency = MaxBeatsUsed + 12;
  endtask

  // Reference walk from the decoding chapter
  int expected_layers[Contexts][$];

  task automatic plan_walk(int ctx, window_t window);
    expected_layers[ctx].delete();
    for (int row = 0; row < Rows; row++) begin
      for (int k = 0; k < WinRounds; k++) begin
        int round;
        bit no_detectors;
        round = RoundOrder[k];
        no_detectors = window.first_window && round == 0 &&
            (ctx % Bases != int'(params.mem_basis) || !geom[ctx%Bases].first_row_mask[row]);
        if (round < int'(window.rounds) && geom[ctx%Bases].row_beats[row] != 0 &&
            !no_detectors) begin
          expected_layers[ctx].push_back(row * 8 + round);
        end
      end
    end
  endtask

  // Reference steering: base slot p moves to slot (p + r) mod 8
  function automatic slot_t [Slots-1:0] layer_slots(int ctx, window_t window, int row, int round,
                                                    int beat_index);
    slot_t [Slots-1:0] slots;
    slots = '0;
    for (int p = 0; p < Slots; p++) begin
      entry_t entry;
      int q;
      int s;
      entry = base_table[ctx%Bases][row][beat_index][p];
      q = round - int'(entry.offset);
      s = (p + round) % Slots;
      if (entry.valid && q >= 0 && !(window.has_last_round && q == int'(window.last_round) &&
                                      !geom[ctx%Bases].final_col_mask[entry.col])) begin
        slots[s].valid = 1'b1;
        slots[s].round = WinRoundW'(q);
        slots[s].col = entry.col;
        slots[s].shift_x = entry.shift_x;
        slots[s].shift_y = entry.shift_y;
        slots[s].merge_next = entry.merge_next;
      end
    end
    return slots;
  endfunction

  function automatic slot_t [Slots-1:0] pass_slots(int ctx, window_t window, int col);
    slot_t [Slots-1:0] slots;
    slots = '0;
    for (int s = 0; s < Slots; s++) begin
      int q;
      q = (s - bank_of(ctx % Bases, col) + Slots) % Slots;
      if (q < int'(window.rounds) && !(window.has_last_round && q == int'(window.last_round) &&
                                       !geom[ctx%Bases].final_col_mask[col])) begin
        slots[s].valid = 1'b1;
        slots[s].round = WinRoundW'(q);
        slots[s].col   = ColW'(col);
      end
    end
    return slots;
  endfunction

  function automatic bit slots_match(slot_t [Slots-1:0] actual, slot_t [Slots-1:0] expected);
    for (int s = 0; s < Slots; s++) begin
      if (actual[s].valid != expected[s].valid) begin
        return 1'b0;
      end
      if (expected[s].valid && actual[s] != expected[s]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Scenario and observation state per context
  window_t active_window[Contexts];
  int converge_at[Contexts][MaxLegs];
  int leg_seen[Contexts];
  int iteration_seen[Contexts];
  int walk_index[Contexts];
  int leg_iterations[Contexts][MaxLegs];
  int leg_converged[Contexts][MaxLegs];
  int verdicts_sent[Contexts];
  int solve_passes[Contexts];
  int capture_passes[Contexts];
  int fallback_passes[Contexts];
  int leg_score[Contexts][MaxLegs];
  int score_plan[Contexts][MaxLegs];
  bit model_fallback[Contexts];
  int model_fallback_score[Contexts];
  bit expect_fallback[Contexts];
  int zero_iteration_cuts;
  bit drop[Contexts];
  int drop_clear_at[Contexts];
  bit dropping[Contexts];
  int early_passes;
  longint last_write[Contexts][WinRounds][Cols];
  longint last_issue[Contexts];
  longint last_layer_issue[Contexts][Layers];
  int empty_layer_waits;
  longint deadline_from[Contexts];
  longint watermark_from[Blocks];
  int beats_seen;
  int stalls_seen;
  int verdict_leg;
  bit measuring;
  longint last_any_issue = -1;
  int idle_cycles;
  longint iteration_start[$];
  int run_ahead_waits;
  longint last_verdict_cycle[Contexts];
  int verdict_iteration;

  // Unit starts and iteration starts of every context, for the shared-engine cases
  int unit_ctx_log[$];
  int last_unit_ctx;
  bit unit_logging;
  longint iteration_starts[Contexts][$];

  // Grant share of a block above the watermark
  int share_block;
  longint share_from;
  int share_cap;
  int share_units;
  int share_own;

  // Failing message reads, planned by context, leg and iteration
  // kao_msg reports a read 3 cycles after its beat. The drop flag of kao_conv rises with a
  // converged verdict and falls after the write-back of the first injection beat.
  localparam int MsgReportDelay = 3;
  typedef struct {
    longint due;
    int ctx;
    bit tag;
    int iteration;
    bit abandoned;
  } msg_report_t;
  msg_report_t msg_queue[$];
  msg_report_t msg_shown;
  bit msg_shown_valid;
  int msg_fail_ctx;
  int msg_fail_leg;
  int msg_fail_iteration;
  bit msg_expect_flag[Contexts];
  longint drop_flag_clear_at[Contexts];
  int msg_reports_kept;
  int msg_reports_ahead;
  int msg_abandoned_before;
  int msg_abandoned_after;

  // Unit in progress
  bit unit_open;
  beat_t unit_beat;
  int unit_round;
  int unit_row;

  typedef struct {
    longint due;
    int ctx;
    int leg;
    int iteration;
  } verdict_t;
  verdict_t verdict_queue[$];
  longint solve_queue[$];
  int solve_ctx_queue[$];
  bit solve_corr_queue[$];
  win_result_t results[Contexts][$];

  // Correlated mode: the relay side of the exchange and what the test expects of it
  bit corr_expected[Contexts];
  bit corr_choice[Contexts];
  int corr_legs_seen[Contexts];
  int corr_leg_at[Contexts];
  int corr_solve_passes[Contexts];
  int corr_leg_pulses;
  int corr_win_pulses;
  bit paired_set[Contexts];
  int xchg_delay[Contexts];
  int xchg_age[Contexts];
  bit xchg_ready[Contexts];
  int xchg_copies[Contexts];
  int xchg_tokens[Contexts];
  int xchg_requests[Contexts];
  bit expect_token[Contexts];
  logic [WinRounds-1:0] expect_shared[Contexts];
  longint xchg_forbidden_from[Contexts];
  longint xchg_forbidden_to[Contexts];
  longint corr_pass_end[Contexts];
  longint corr_result_at[Contexts];
  bit result_held;

  // The state leaves PhaseWaitDone in the first cycle after the last beat of a phase-2 pass
  // has left the beat register, and the result register loads in the result phase. The
  // conditioning store is freed with the result, so it may not rise any earlier.
  localparam int CorrResultGap = 3;

  // Finish a delivery after the set delay, copying only when a paired bit is set
  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      xchg_done[c] = xchg_req[c] && xchg_ready[c];
      xchg_copy[c] = !xchg_token[c] && paired_set[c];
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        if (xchg_req[c] && xchg_age[c] == 0) begin
          xchg_requests[c]++;
          check(params.corr_mode, "exchange request with the mode clear");
          check(xchg_token[c] == expect_token[c], $sformatf(
                "ctx %0d token %b, expected %b", c, xchg_token[c], expect_token[c]));
          check(xchg_shared[c] == expect_shared[c], $sformatf(
                "ctx %0d shared rounds %b, expected %b", c, xchg_shared[c], expect_shared[c]));
          if (longint'(cycle) >= xchg_forbidden_from[c] && longint'(cycle) < xchg_forbidden_to[c]) begin
            fail($sformatf("ctx %0d delivery while the receiver still held its store", c));
          end
        end
        if (xchg_done[c]) begin
          if (xchg_copy[c]) begin
            xchg_copies[c]++;
          end else begin
            xchg_tokens[c]++;
          end
        end
        if (xchg_req[c] && !xchg_done[c]) begin
          xchg_age[c]++;
        end else begin
          xchg_age[c] = 0;
        end
        xchg_ready[c] <= xchg_req[c] && !xchg_done[c] && xchg_delay[c] >= 0 &&
            xchg_age[c] >= xchg_delay[c];
      end
      if (|corr_leg) begin
        corr_leg_pulses++;
      end
      if (|corr_win) begin
        corr_win_pulses++;
      end
    end
  end

  task automatic reset_context(int ctx);
    leg_seen[ctx] = 0;
    corr_legs_seen[ctx] = 0;
    corr_leg_at[ctx] = -1;
    corr_solve_passes[ctx] = 0;
    iteration_seen[ctx] = 0;
    walk_index[ctx] = 0;
    verdicts_sent[ctx] = 0;
    solve_passes[ctx] = 0;
    capture_passes[ctx] = 0;
    fallback_passes[ctx] = 0;
    model_fallback[ctx] = 1'b0;
    model_fallback_score[ctx] = 0;
    for (int leg = 0; leg < MaxLegs; leg++) begin
      leg_iterations[ctx][leg] = 0;
      leg_converged[ctx][leg] = -1;
      leg_score[ctx][leg] = -1;
    end
  endtask

  // A leg completes when it runs its cap without converging
  function automatic bit leg_completed(int ctx, int leg);
    return leg_converged[ctx][leg] < 0 && leg_iterations[ctx][leg] == int'(params.leg_cap[leg]);
  endfunction

  function automatic bit any_solution(int ctx, int legs);
    for (int leg = 0; leg < legs; leg++) begin
      if (leg_converged[ctx][leg] >= 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Keep the ended leg as the fallback when it completed with a lower score
  function automatic bit takes_fallback(int ctx, int leg);
    return leg_completed(ctx, leg) &&
        (!model_fallback[ctx] || leg_score[ctx][leg] < model_fallback_score[ctx]);
  endfunction

  // Check one layer beat against the reference walk, steering and scoreboard
  task automatic check_layer_beat();
    int ctx;
    int layer;
    int row;
    int round;
    bit has_cols;
    window_t window;
    ctx = int'(beat.ctx);
    window = active_window[ctx];
    layer = int'(beat.layer);
    row = layer / 8;
    round = layer % 8;

    if (beat.first) begin
      check(!unit_open, "layer starts inside another unit");
      check(int'(beat.beat) == 0, "first beat index");
      check(walk_index[ctx] < expected_layers[ctx].size(), "walk overrun");
      check(layer == expected_layers[ctx][walk_index[ctx]], $sformatf(
            "ctx %0d layer %0d, expected %0d", ctx, layer, expected_layers[ctx][walk_index[ctx]]));
      check(beat.iter_first == (walk_index[ctx] == 0), "iter_first flag");
      if (walk_index[ctx] == 0) begin
        // Run-ahead: iteration i + 2 waits for the verdict of iteration i
        check(iteration_seen[ctx] - verdicts_sent[ctx] <= 1, $sformatf(
              "ctx %0d run-ahead: iteration %0d with %0d verdicts",
              ctx,
              iteration_seen[ctx],
              verdicts_sent[ctx]
              ));
        check(leg_converged[ctx][leg_seen[ctx]-1] < 0, "iteration after convergence");
        if (iteration_seen[ctx] > 0 && deadline_from[ctx] >= 0 && cycle > deadline_from[ctx]) begin
          fail($sformatf("ctx %0d iteration started after the deadline", ctx));
        end
        if (iteration_seen[ctx] > 0 && leg_seen[ctx] > 1 && watermark_from[ctx/Bases] >= 0 &&
            cycle > watermark_from[ctx/Bases]) begin
          fail($sformatf("ctx %0d restart iteration started above the watermark", ctx));
        end
        if (iteration_seen[ctx] >= 2 && iteration_seen[ctx] - verdicts_sent[ctx] == 1 &&
            last_verdict_cycle[ctx] == longint'(cycle) - 1) begin
          run_ahead_waits++;
        end
        if (ctx == 0) begin
          iteration_start.push_back(longint'(cycle));
        end
        iteration_starts[ctx].push_back(longint'(cycle));
        iteration_seen[ctx]++;
        leg_iterations[ctx][leg_seen[ctx]-1] = iteration_seen[ctx];
      end

      // Check that the message word of the layer has landed
      if (!beat.zero_msg && last_layer_issue[ctx][layer] >= 0 &&
          longint'(cycle) < last_layer_issue[ctx][layer] + Latency + 1) begin
        fail($sformatf("ctx %0d layer %0d reads its message word written by the beat at %0d",
                       ctx, layer, last_layer_issue[ctx][layer]));
      end

      // Every column of every beat of the layer must have landed
      has_cols = 1'b0;
      for (int b = 0; b < int'(geom[ctx%Bases].row_beats[row]); b++) begin
        slot_t [Slots-1:0] slots;
        slots = layer_slots(ctx, window, row, round, b);
        for (int s = 0; s < Slots; s++) begin
          if (slots[s].valid) begin
            longint written;
            has_cols = 1'b1;
            written = last_write[ctx][slots[s].round][slots[s].col];
            if (written >= 0 && longint'(cycle) < written + Latency + 1) begin
              fail($sformatf(
                   "ctx %0d layer %0d reads column (%0d, %0d) written at %0d",
                   ctx,
                   layer,
                   slots[s].round,
                   slots[s].col,
                   written
                   ));
            end
          end
        end
      end
      if (last_issue[ctx] >= 0 && longint'(cycle) > last_issue[ctx] + 1) begin
        stalls_seen++;
        if (!has_cols) begin
          empty_layer_waits++;
        end
      end
      unit_open  = 1'b1;
      unit_beat  = beat;
      unit_row   = row;
      unit_round = round;
    end else begin
      check(
          unit_open && unit_beat.kind == BeatLayer && int'(unit_beat.layer) == layer &&
            unit_beat.ctx == beat.ctx && beat.beat == unit_beat.beat + 1'b1,
          "layer beats not consecutive");
      unit_beat = beat;
    end

    // Fail the message read of the planned iteration
    // An iteration after the converged one of its leg is abandoned, so its reads must not
    // flag the window.
    if (beat.first && !beat.zero_msg && ctx == msg_fail_ctx && leg_seen[ctx] - 1 == msg_fail_leg &&
        iteration_seen[ctx] - 1 == msg_fail_iteration) begin
      msg_report_t report;
      int converged_at;
      converged_at = converge_at[ctx][leg_seen[ctx]-1];
      report.due = longint'(cycle) + MsgReportDelay;
      report.ctx = ctx;
      report.tag = beat.iter_tag;
      report.iteration = iteration_seen[ctx] - 1;
      report.abandoned = converged_at >= 0 && report.iteration > converged_at;
      msg_queue.push_back(report);
      if (!report.abandoned) msg_expect_flag[ctx] = 1'b1;
    end

    check(beat.last == (int'(beat.beat) == int'(geom[ctx%Bases].row_beats[row]) - 1), "last flag");
    check(beat.zero_msg == (iteration_seen[ctx] == 1), "zero_msg flag");
    check(beat.iter_tag == ((iteration_seen[ctx] - 1) % 2 == 1), "iter_tag flag");
    check(slots_match(beat.slot, layer_slots(ctx, window, row, round, int'(beat.beat))), $sformatf(
          "ctx %0d layer %0d beat %0d steering", ctx, layer, beat.beat));

    if (beat.last) begin
      check(beat.iter_last == (walk_index[ctx] == expected_layers[ctx].size() - 1),
            "iter_last flag");
      unit_open = 1'b0;
      walk_index[ctx] = (walk_index[ctx] + 1) % expected_layers[ctx].size();
      if (beat.iter_last) begin
        verdict_queue.push_back('{longint'(cycle) + Latency + 1, ctx, leg_seen[ctx] - 1,
                                iteration_seen[ctx] - 1});
      end
    end else begin
      check(!beat.iter_last, "iter_last before the last beat");
    end

    // Layer beats between a converged verdict and the next injection pass are dropped
    if (!dropping[ctx]) begin
      last_layer_issue[ctx][layer] = longint'(cycle);
      for (int s = 0; s < Slots; s++) begin
        if (beat.slot[s].valid) begin
          last_write[ctx][beat.slot[s].round][beat.slot[s].col] = longint'(cycle);
        end
      end
    end
  endtask

  // Reference injection order: the same-round columns of the first row with beats, then the rest
  function automatic int inject_column(int ctx, int index);
    bit first_cols[Cols];
    int row;
    int order[$];
    row = geom[ctx%Bases].row_beats[0] != 0 ? 0 : 1;
    for (int j = 0; j < Cols; j++) begin
      first_cols[j] = 1'b0;
    end
    for (int b = 0; b < int'(geom[ctx%Bases].row_beats[row]); b++) begin
      for (int p = 0; p < Slots; p++) begin
        if (base_table[ctx%Bases][row][b][p].valid && !base_table[ctx%Bases][row][b][p].offset) begin
          first_cols[base_table[ctx%Bases][row][b][p].col] = 1'b1;
        end
      end
    end
    for (int j = 0; j < Cols; j++) begin
      if (first_cols[j]) order.push_back(j);
    end
    for (int j = 0; j < Cols; j++) begin
      if (!first_cols[j]) order.push_back(j);
    end
    return order[index];
  endfunction

  // Check one pass beat
  int pass_index;

  task automatic check_pass_beat();
    int ctx;
    int col;
    ctx = int'(beat.ctx);
    col = int'(beat.col);
    pass_index = beat.first ? 0 : pass_index + 1;
    if (beat.kind == BeatInject) begin
      check(col == inject_column(ctx, pass_index), $sformatf(
            "ctx %0d injection beat %0d column %0d, expected %0d",
            ctx,
            pass_index,
            col,
            inject_column(
                ctx, pass_index
            )
            ));
    end else begin
      check(col == pass_index, "solution or capture beats out of column order");
    end
    if (beat.first) begin
      check(!unit_open, "pass starts inside another unit");
      if (last_issue[ctx] >= 0 && longint'(cycle) < last_issue[ctx] + Latency + 1) begin
        early_passes++;
      end
      unit_open = 1'b1;
      if (beat.kind == BeatInject) begin
        drop_flag_clear_at[ctx] = longint'(cycle) + Latency;
      end
      if (beat.kind == BeatInject && beat.corr) begin
        // Phase 2 injects like leg 0, with no restart, strength set or fallback
        check(corr_expected[ctx], $sformatf("ctx %0d phase 2 started unexpectedly", ctx));
        check(params.corr_mode, "phase-2 beat with the mode clear");
        expect_fallback[ctx] = 1'b0;
        dropping[ctx] = 1'b0;
        leg_seen[ctx]++;
        corr_legs_seen[ctx]++;
        corr_leg_at[ctx] = leg_seen[ctx] - 1;
        iteration_seen[ctx] = 0;
        walk_index[ctx] = 0;
        verdicts_sent[ctx] = 0;
        check(!beat.restart && beat.set == '0, "phase-2 injection carries restart fields");
        if (deadline_from[ctx] >= 0 && cycle > deadline_from[ctx] + 2) begin
          fail($sformatf("ctx %0d phase 2 started after the deadline", ctx));
        end
        if (watermark_from[ctx/Bases] >= 0 && cycle > watermark_from[ctx/Bases] + 2) begin
          fail($sformatf("ctx %0d phase 2 started above the watermark", ctx));
        end
      end else if (beat.kind == BeatInject) begin
        expect_fallback[ctx] = 1'b0;
        if (leg_seen[ctx] > 0 && !any_solution(
                ctx, leg_seen[ctx]
            ) && takes_fallback(
                ctx, leg_seen[ctx] - 1
            )) begin
          expect_fallback[ctx] = 1'b1;
          model_fallback[ctx] = 1'b1;
          model_fallback_score[ctx] = leg_score[ctx][leg_seen[ctx]-1];
          fallback_passes[ctx]++;
        end
        dropping[ctx] = 1'b0;
        leg_seen[ctx]++;
        iteration_seen[ctx] = 0;
        walk_index[ctx] = 0;
        verdicts_sent[ctx] = 0;
        check(beat.restart == (leg_seen[ctx] > 1), "restart flag");
        if (leg_seen[ctx] > 1) begin
          check(int'(beat.set) == (leg_seen[ctx] - 2) % StrengthSets, "strength set");
          if (deadline_from[ctx] >= 0 &&
              cycle > deadline_from[ctx] + Latency + SolveDelay + 4) begin
            fail($sformatf("ctx %0d leg started after the deadline", ctx));
          end
        end
      end else if (beat.kind == BeatSolve) begin
        solve_passes[ctx]++;
        check(beat.corr == (corr_leg_at[ctx] == leg_seen[ctx] - 1), "corr flag of a solution pass");
        if (beat.corr) begin
          corr_solve_passes[ctx]++;
        end
      end else begin
        check(!beat.corr, "capture pass in phase 2");
        capture_passes[ctx]++;
      end
    end else begin
      check(unit_open && unit_beat.kind == beat.kind && unit_beat.ctx == beat.ctx,
            "pass beats not consecutive");
    end
    unit_beat = beat;
    check(beat.last == (pass_index == Cols - 1), "pass last flag");
    check(!beat.iter_first && !beat.iter_last, "pass carries iteration flags");
    check(beat.fallback == (beat.kind == BeatInject && expect_fallback[ctx]), $sformatf(
          "ctx %0d leg %0d pass fallback flag %0d", ctx, leg_seen[ctx], beat.fallback));
    check(slots_match(beat.slot, pass_slots(ctx, active_window[ctx], col)), $sformatf(
          "ctx %0d pass column %0d slots", ctx, col));

    // A pass may follow layers at once, but never reads a write that still lands
    for (int s = 0; s < Slots; s++) begin
      if (beat.slot[s].valid) begin
        longint written;
        written = last_write[ctx][beat.slot[s].round][beat.slot[s].col];
        if (written >= 0 && longint'(cycle) < written + Latency + 1) begin
          fail($sformatf(
               "ctx %0d pass reads column (%0d, %0d) written at %0d",
               ctx,
               beat.slot[s].round,
               beat.slot[s].col,
               written
               ));
        end
      end
    end
    if (beat.kind == BeatInject) begin
      for (int s = 0; s < Slots; s++) begin
        if (beat.slot[s].valid) begin
          last_write[ctx][beat.slot[s].round][beat.slot[s].col] = longint'(cycle);
        end
      end
      if (beat.last) begin
        drop_clear_at[ctx] = int'(cycle) + Latency;
      end
    end
    if (beat.last) begin
      unit_open = 1'b0;
      if (beat.kind != BeatInject || beat.fallback) begin
        solve_queue.push_back(longint'(cycle) + SolveDelay);
        solve_ctx_queue.push_back(ctx);
        solve_corr_queue.push_back(beat.corr && corr_choice[ctx]);
      end
    end
  endtask

  // Monitor, reference verdicts and pass completion
  always @(posedge clk) begin
    if (rst_n) begin
      // Compare the consumer copies with the checked beat
      check(beat_post == beat, "kao_post copy of the beat differs from beat_o");
      check(beat_msg == beat, "kao_msg copy of the beat differs from beat_o");

      if (measuring && !beat.valid) begin
        idle_cycles++;
      end
      if (unit_open && !beat.valid) begin
        fail("unit interrupted");
        unit_open = 1'b0;
      end
      if (beat.valid) begin
        beats_seen++;
        if (beat.kind == BeatLayer) begin
          check_layer_beat();
        end else begin
          check_pass_beat();
        end
        last_issue[beat.ctx] = longint'(cycle);
        if (beat.first) begin
          check_unit_share(int'(beat.ctx));
          if (unit_logging) begin
            unit_ctx_log.push_back(int'(beat.ctx));
          end
          last_unit_ctx = int'(beat.ctx);
        end
      end

      // Attribute the issued beat and the phase-2 leg to the block of the beat's context
      check(issue_block == (beat.valid ? Blocks'(1) << (int'(beat.ctx) / Bases) : '0), $sformatf(
            "issue_block %b for a beat of ctx %0d valid %b", issue_block, beat.ctx, beat.valid));
      check(corr_leg == (beat.valid && beat.first && beat.kind == BeatInject && beat.corr ?
                         Blocks'(1) << (int'(beat.ctx) / Bases) : '0), "corr_leg block");
      check(corr_win == (result_valid && result_ready && result.correlated ?
                         Blocks'(1) << (int'(result.ctx) / Bases) : '0), "corr_win block");
      for (int c = 0; c < Contexts; c++) begin
        if (drop[c] && drop_clear_at[c] >= 0 && int'(cycle) >= drop_clear_at[c]) begin
          drop[c] = 1'b0;
        end
        if (win_start[c]) begin
          reset_context(c);
        end
      end

      // Count the paths of the message report shown in this cycle
      if (msg_shown_valid) begin
        if (msg_shown.abandoned) begin
          if (drop_flag[msg_shown.ctx]) msg_abandoned_after++;
          else msg_abandoned_before++;
        end else begin
          msg_reports_kept++;
          if (verdicts_sent[msg_shown.ctx] < msg_shown.iteration) msg_reports_ahead++;
        end
      end

      // Verdict seen by the sequencer in this cycle
      if (verdict_valid) begin
        verdicts_sent[verdict_ctx]++;
        last_verdict_cycle[verdict_ctx] = longint'(cycle);
        if (verdict_converged) begin
          // Writes that land from this cycle on are dropped
          dropping[verdict_ctx] = 1'b1;
          for (int l = 0; l < Layers; l++) begin
            if (last_layer_issue[verdict_ctx][l] + Latency + 1 > longint'(cycle)) begin
              last_layer_issue[verdict_ctx][l] = -1;
            end
          end
          for (int q = 0; q < WinRounds; q++) begin
            for (int j = 0; j < Cols; j++) begin
              if (last_write[verdict_ctx][q][j] >= 0 &&
                  last_write[verdict_ctx][q][j] + Latency + 1 > longint'(cycle)) begin
                last_write[verdict_ctx][q][j] = -1;
              end
            end
          end
          drop[verdict_ctx] = 1'b1;
          drop_clear_at[verdict_ctx] = -1;
          leg_converged[verdict_ctx][verdict_leg] = verdict_iteration;
        end
      end

      // Verdict of the next cycle, dropped after convergence as kao_conv does
      verdict_valid <= 1'b0;
      verdict_converged <= 1'b0;
      while (verdict_queue.size() > 0 && verdict_queue[0].due <= longint'(cycle) + 1) begin
        verdict_t verdict;
        verdict = verdict_queue.pop_front();
        if (!drop[verdict.ctx] && !(verdict_valid && verdict_converged &&
                                    int'(verdict_ctx) == verdict.ctx)) begin
          verdict_valid <= 1'b1;
          verdict_ctx <= ctx_t'(verdict.ctx);
          verdict_converged <= verdict.iteration == converge_at[verdict.ctx][verdict.leg];
          if (verdict.iteration == converge_at[verdict.ctx][verdict.leg]) begin
            verdict_score <= '0;
            drop_flag[verdict.ctx] <= 1'b1;
          end else begin
            // Draw small scores so that ties are frequent
            automatic
            int
            score = score_plan[verdict.ctx][verdict.leg] >= 0 ?
                score_plan[verdict.ctx][verdict.leg] : $urandom_range(
                0, 3
            );
            verdict_score <= ScoreW'(score);
            leg_score[verdict.ctx][verdict.leg] = score;
          end
          verdict_leg <= verdict.leg;
          verdict_iteration <= verdict.iteration;
        end
      end

      // Drop flag and message report of the next cycle
      for (int c = 0; c < Contexts; c++) begin
        if (drop_flag_clear_at[c] == longint'(cycle)) begin
          drop_flag[c] <= 1'b0;
        end
      end
      msg_store_err <= '0;
      msg_store_err_tag <= 1'b0;
      msg_shown_valid = 1'b0;
      if (msg_queue.size() > 0 && msg_queue[0].due <= longint'(cycle) + 1) begin
        msg_shown = msg_queue.pop_front();
        msg_shown_valid = 1'b1;
        msg_store_err[msg_shown.ctx] <= 1'b1;
        msg_store_err_tag <= msg_shown.tag;
      end

      solve_done <= 1'b0;
      solve_corr <= 1'b0;
      if (solve_queue.size() > 0 && solve_queue[0] <= longint'(cycle) + 1) begin
        void'(solve_queue.pop_front());
        solve_done <= 1'b1;
        solve_done_ctx <= ctx_t'(solve_ctx_queue.pop_front());
        solve_corr <= solve_corr_queue.pop_front();
      end

      if (result_valid && result_ready) begin
        results[result.ctx].push_back(result);
        foreach (solve_ctx_queue[index]) begin
          if (solve_ctx_queue[index] == int'(result.ctx)) begin
            fail($sformatf("ctx %0d result ahead of its pass selection", result.ctx));
          end
        end
      end
      // Check a new result against the last phase-2 pass of its context
      if (beat.valid && beat.kind != BeatLayer && beat.corr && beat.last) begin
        corr_pass_end[beat.ctx] = longint'(cycle);
      end
      if (result_valid && !result_held) begin
        corr_result_at[result.ctx] = longint'(cycle);
        if (corr_pass_end[result.ctx] >= 0 &&
            longint'(cycle) < corr_pass_end[result.ctx] + CorrResultGap) begin
          fail($sformatf(
               "ctx %0d result %0d cycles after the last phase-2 beat, at least %0d",
               result.ctx,
               longint'(cycle) - corr_pass_end[result.ctx],
               CorrResultGap
               ));
        end
      end
      result_held = result_valid && !result_ready;

      // The engine clock must run until the verdict of the last beat has been taken
      if (!engine_busy && last_any_issue >= 0 &&
          longint'(cycle) <= last_any_issue + Latency + 2) begin
        fail("engine clock off with a beat in flight");
      end
      if (beat.valid) begin
        last_any_issue = longint'(cycle);
      end
    end
    cycle++;
  end

  // Offer one window and wait for the hand-over
  task automatic offer(int ctx, window_t window, bit skip_window);
    active_window[ctx] = window;
    plan_walk(ctx, window);
    @(negedge clk);
    win[ctx] = window;
    skip[ctx] = skip_window;
    win_valid[ctx] = 1'b1;
    while (!win_ready[ctx]) begin
      @(negedge clk);
    end
    @(negedge clk);
    win_valid[ctx] = 1'b0;
    skip[ctx] = 1'b0;
  endtask

  task automatic wait_result(int ctx, output win_result_t window_result);
    int unsigned waited;
    waited = 0;
    while (results[ctx].size() == 0 && waited < TimeoutCycles) begin
      @(posedge clk);
      waited++;
    end
    if (results[ctx].size() == 0) begin
      fail($sformatf("ctx %0d: no result", ctx));
      window_result = '0;
    end else begin
      window_result = results[ctx].pop_front();
    end
  endtask

  // Iteration total from the observed legs and verdicts
  function automatic int observed_iterations(int ctx);
    int total;
    total = 0;
    for (int leg = 0; leg < leg_seen[ctx]; leg++) begin
      total += leg_converged[ctx][leg] >= 0 ? leg_converged[ctx][leg] + 1 :
          leg_iterations[ctx][leg];
    end
    return total;
  endfunction

  task automatic check_result(int ctx, win_result_t window_result, int iterations, int legs,
                              bit converged, bit deadline_cut, bit watermark_cut, bit skipped,
                              bit store_error = 1'b0);
    $display("ctx %0d result: iterations %0d legs %0d flags %b store_err %b", ctx,
             window_result.iterations, window_result.legs, window_result.flags,
             window_result.store_err);
    check(window_result.store_err == store_error, $sformatf(
          "ctx %0d store_err %b, expected %b", ctx, window_result.store_err, store_error));
    check(int'(window_result.ctx) == ctx, "result context");
    check(window_result.window == active_window[ctx], "result window");
    check(int'(window_result.iterations) == iterations, $sformatf(
          "ctx %0d iterations %0d, expected %0d", ctx, window_result.iterations, iterations));
    check(int'(window_result.legs) == legs, $sformatf(
          "ctx %0d legs %0d, expected %0d", ctx, window_result.legs, legs));
    check(window_result.flags.converged == (converged && !skipped), "converged flag");
    check(window_result.flags.unconverged == (!converged && !skipped), "unconverged flag");
    check(window_result.flags.skipped == skipped, "skipped flag");
    check(window_result.flags.deadline_cut == deadline_cut, "deadline_cut flag");
    check(window_result.flags.watermark_cut == watermark_cut, "watermark_cut flag");
    check(window_result.flags.final_window == active_window[ctx].final_window, "final flag");
    check(!window_result.flags.escalated, "escalated flag");
    if (!skipped) begin
      int capture_expected;
      check(observed_iterations(ctx) == iterations, "observed iterations disagree");
      check(leg_seen[ctx] == legs, "observed legs disagree");
      // Capture the last leg when no leg completed or it beats the held fallback
      capture_expected = 0;
      if (!converged && (!model_fallback[ctx] || takes_fallback(ctx, legs - 1))) begin
        capture_expected = 1;
      end
      check(capture_passes[ctx] == capture_expected, $sformatf(
            "ctx %0d capture passes %0d, expected %0d", ctx, capture_passes[ctx], capture_expected
            ));
      if (!converged && legs > 1 && leg_iterations[ctx][legs-1] == 0) begin
        zero_iteration_cuts++;
      end
    end
  endtask

  // Check the fallback and capture passes of an unconverged window against a hand count
  task automatic check_choice(int ctx, int fallbacks, int captures);
    check(fallback_passes[ctx] == fallbacks, $sformatf(
          "ctx %0d fallback passes %0d, expected %0d", ctx, fallback_passes[ctx], fallbacks));
    check(capture_passes[ctx] == captures, $sformatf(
          "ctx %0d capture passes %0d, expected %0d", ctx, capture_passes[ctx], captures));
  endtask

  // Check a correlated-mode result, whose capture passes follow phase 1 only
  task automatic check_corr_result(int ctx, win_result_t window_result, int iterations, int legs,
                                   bit converged, bit deadline_cut, bit watermark_cut,
                                   bit skipped, bit correlated, bit store_error, int corr_legs);
    $display("ctx %0d result: iterations %0d legs %0d flags %b correlated %b store_err %b", ctx,
             window_result.iterations, window_result.legs, window_result.flags,
             window_result.correlated, window_result.store_err);
    check(int'(window_result.ctx) == ctx, "result context");
    check(window_result.window == active_window[ctx], "result window");
    check(int'(window_result.iterations) == iterations, $sformatf(
          "ctx %0d iterations %0d, expected %0d", ctx, window_result.iterations, iterations));
    check(int'(window_result.legs) == legs, $sformatf(
          "ctx %0d legs %0d, expected %0d", ctx, window_result.legs, legs));
    check(window_result.flags.converged == (converged && !skipped), "converged flag");
    check(window_result.flags.unconverged == (!converged && !skipped), "unconverged flag");
    check(window_result.flags.skipped == skipped, "skipped flag");
    check(window_result.flags.deadline_cut == deadline_cut, $sformatf(
          "ctx %0d deadline_cut %b, expected %b", ctx, window_result.flags.deadline_cut,
          deadline_cut));
    check(window_result.flags.watermark_cut == watermark_cut, $sformatf(
          "ctx %0d watermark_cut %b, expected %b", ctx, window_result.flags.watermark_cut,
          watermark_cut));
    check(window_result.correlated == correlated, $sformatf(
          "ctx %0d correlated %b, expected %b", ctx, window_result.correlated, correlated));
    check(window_result.store_err == store_error, "store_err flag");
    check(corr_legs_seen[ctx] == corr_legs, $sformatf(
          "ctx %0d phase-2 legs %0d, expected %0d", ctx, corr_legs_seen[ctx], corr_legs));
    if (!skipped) begin
      check(observed_iterations(ctx) == iterations, "observed iterations disagree");
      check(leg_seen[ctx] == legs, "observed legs disagree");
    end
  endtask

  // Set the exchange plan of one context
  task automatic plan_exchange(int ctx, bit paired, int delay, bit token, logic [7:0] shared,
                               bit phase2, bit choice);
    paired_set[ctx] = paired;
    xchg_delay[ctx] = delay;
    expect_token[ctx] = token;
    expect_shared[ctx] = shared;
    corr_expected[ctx] = phase2;
    corr_choice[ctx] = choice;
  endtask

  function automatic window_t make_window(int index, int rounds, bit first, bit final_window,
                                          bit has_last, int last_round);
    window_t window;
    window = '0;
    window.index = WindowW'(index);
    window.first_round = RoundW'(4 * index);
    window.rounds = 4'(rounds);
    window.first_window = first;
    window.final_window = final_window;
    window.has_last_round = has_last;
    window.last_round = WinRoundW'(last_round);
    return window;
  endfunction

  // Pulse the store error of a context a number of cycles after its window is taken
  // Offset 0 is the cycle in which kao_sched takes the window.
  task automatic pulse_after_take(int ctx, int offset, int target = -1);
    do begin
      @(negedge clk);
    end while (!(win_valid[ctx] && win_ready[ctx]));
    repeat (offset) @(negedge clk);
    store_err[target < 0 ? ctx : target] = 1'b1;
    @(negedge clk);
    store_err[target < 0 ? ctx : target] = 1'b0;
  endtask

  task automatic set_plan(int ctx, int leg0, int leg1, int leg2);
    for (int leg = 0; leg < MaxLegs; leg++) begin
      converge_at[ctx][leg] = -1;
      score_plan[ctx][leg]  = -1;
    end
    converge_at[ctx][0] = leg0;
    converge_at[ctx][1] = leg1;
    converge_at[ctx][2] = leg2;
  endtask

  // Raise the cuts after the last iteration of a leg has started
  task automatic hit_at_leg_end(int ctx, int leg, bit converges, bit deadline, bit watermark);
    // Wait for the take, which clears the observed legs
    do begin
      @(negedge clk);
    end while (!win_start[ctx]);
    @(negedge clk);

    // Wait for the converged verdict, or for the start of the last iteration under the cap.
    // A deadline raised any earlier would cut the leg instead of meeting its end.
    if (converges) begin
      wait (leg_seen[ctx] == leg + 1 && leg_converged[ctx][leg] >= 0);
    end else begin
      wait (leg_seen[ctx] == leg + 1 && iteration_seen[ctx] == int'(params.leg_cap[leg]));
    end
    @(negedge clk);

    // Raise the chosen cuts
    if (deadline) begin
      deadline_hit[ctx]  = 1'b1;
      deadline_from[ctx] = longint'(cycle);
    end
    if (watermark) begin
      watermark_hit[0]  = 1'b1;
      watermark_from[0] = longint'(cycle);
    end
  endtask

  // Run one window whose last planned leg meets the cuts at its end
  task automatic run_leg_end_cut(int ctx, int index, int end_leg, bit converges, bit natural_end,
                                 bit deadline, bit watermark);
    win_result_t window_result;
    int iterations;
    string outcome;
    string limit;
    outcome = converges ? "converges" : "completes";
    limit = natural_end ? "natural end" : "more legs allowed";
    $display("test 12: ctx %0d, leg %0d %s, %s, deadline %b, watermark %b", ctx, end_leg, outcome,
             limit, deadline, watermark);

    // Set the limits that make the leg end the window, or not
    params.leg_limit = LegW'(natural_end && !converges ? end_leg + 1 : 3);
    params.sol_count = SolW'(natural_end || !converges ? 1 : 2);
    for (int leg = 0; leg < 3; leg++) begin
      params.leg_cap[leg] = CapW'(2);
    end
    params.leg_cap[end_leg] = CapW'(converges ? 4 : 3);
    set_plan(ctx, -1, -1, -1);
    converge_at[ctx][end_leg] = converges ? 1 : -1;
    score_plan[ctx][0] = 5;
    score_plan[ctx][1] = 3;

    // Offer the window and cut it at the leg end
    fork
      offer(ctx, make_window(index, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      hit_at_leg_end(ctx, end_leg, converges, deadline, watermark);
    join
    wait_result(ctx, window_result);

    // Flag a cut only when it kept another leg from starting
    iterations = (end_leg == 1 ? 2 : 0) + (converges ? 2 : 3);
    check_result(ctx, window_result, iterations, end_leg + 1, converges,
                 !natural_end && deadline, !natural_end && watermark, 1'b0);

    // Drop the cuts before the next window
    deadline_hit[ctx]  = 1'b0;
    deadline_from[ctx] = -1;
    watermark_hit      = '0;
    watermark_from[0] = -1;
    @(negedge clk);
  endtask

  // Run one window per context with a failing message read in one planned iteration
  // The flag is expected exactly when that iteration ran and was not abandoned.
  task automatic run_msg_error(int ctx, int index, int leg, int iteration, int iterations, int legs,
                               bit converges);
    win_result_t window_result;
    if (leg == 0) begin
      set_plan(0, converges ? 2 : -1, -1, -1);
      set_plan(1, converges ? 2 : -1, -1, -1);
    end
    msg_fail_ctx = ctx;
    msg_fail_leg = leg;
    msg_fail_iteration = iteration;
    foreach (msg_expect_flag[c]) begin
      msg_expect_flag[c] = 1'b0;
    end
    fork
      offer(0, make_window(index, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      offer(1, make_window(index, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
    join
    for (int c = 0; c < Bases; c++) begin
      wait_result(c, window_result);
      $display("ctx %0d with a failing read of ctx %0d in leg %0d iteration %0d: flag expected %b",
               c, ctx, leg, iteration, msg_expect_flag[c]);
      check_result(c, window_result, iterations, legs, converges, 1'b0, 1'b0, 1'b0,
                   msg_expect_flag[c]);
    end
    msg_fail_ctx = -1;
    repeat (20) @(negedge clk);
  endtask

  // Tell whether a context still has layers to issue in leg 0 under the cap
  function automatic bit layers_left(int ctx);
    return results[ctx].size() == 0 && leg_seen[ctx] == 1 &&
        (iteration_seen[ctx] < share_cap || walk_index[ctx] != 0);
  endfunction

  // Check that units follow round robin while a block is above the watermark
  // Layers of the full-size table never share a column, so while every context has layers
  // left every context is eligible, and each unit goes to the context after the last one.
  task automatic check_unit_share(int ctx);
    bit all_waiting;
    int expected;
    if (share_block < 0 || longint'(cycle) <= share_from) begin
      return;
    end
    all_waiting = 1'b1;
    for (int c = 0; c < Contexts; c++) begin
      all_waiting &= layers_left(c);
    end
    if (!all_waiting) begin
      return;
    end
    share_units++;
    if (ctx / Bases == share_block) begin
      share_own++;
    end
    expected = (last_unit_ctx + 1) % Contexts;
    if (ctx != expected) begin
      fail($sformatf("ctx %0d granted after ctx %0d, round robin gives ctx %0d", ctx,
                     last_unit_ctx, expected));
    end
  endtask

  // Load the full-size table: 3-beat layers whose columns no other layer touches
  task automatic build_full_size();
    @(negedge clk);
    base_table = '0;
    for (int basis = 0; basis < Bases; basis++) begin
      for (int row = 0; row < Rows; row++) begin
        geom[basis].row_beats[row] = 3'd3;
        for (int b = 0; b < 3; b++) begin
          place(basis, row, b, make_entry(0, row * 6 + b, b, 0, 1'b0));
          place(basis, row, b, make_entry(1, row * 6 + 3 + (b + 1 + basis) % 3, 0, b, 1'b0));
        end
      end
      geom[basis].first_row_mask = 2'b11;
      geom[basis].final_col_mask = '1;
    end
    announce_tables();
    params.max_beats = 3'd3;
    Latency = 15;
  endtask

  // Offer one window to each of the first contexts in the same cycle
  task automatic offer_all(int count, int index);
    for (int c = 0; c < count; c++) begin
      fork
        automatic int ctx = c;
        offer(ctx, make_window(index, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      join_none
    end
    wait fork;
  endtask

  // Keep the first blocks busy on the full-size table and check the grant order and rate
  // With every layer eligible at once, round robin starts units in context order, and each
  // context starts an iteration every 48 beats per busy context.
  task automatic run_shared_rate(int busy_blocks, int index);
    int count;
    int expected_units;
    int first_ctx;
    win_result_t window_result;
    count = busy_blocks * Bases;
    $display("test 30: %0d busy contexts on the full-size table", count);
    params.leg_limit  = LegW'(1);
    params.sol_count  = SolW'(1);
    params.leg_cap[0] = CapW'(6);
    for (int c = 0; c < Contexts; c++) begin
      set_plan(c, -1, -1, -1);
      iteration_starts[c].delete();
    end
    unit_ctx_log.delete();
    unit_logging = 1'b1;
    // Start the order after the last granted context, wrapping past the busy ones
    first_ctx = last_unit_ctx + 1 < count ? last_unit_ctx + 1 : 0;
    offer_all(count, index);
    for (int c = 0; c < count; c++) begin
      wait_result(c, window_result);
      check_result(c, window_result, 6, 1, 1'b0, 1'b0, 1'b0, 1'b0);
    end
    unit_logging = 1'b0;

    // One injection pass, 16 layers in each of 6 iterations and one capture pass per context
    expected_units = count * (1 + 6 * 16 + 1);
    check(unit_ctx_log.size() == expected_units, $sformatf(
          "%0d units started, expected %0d", unit_ctx_log.size(), expected_units));
    foreach (unit_ctx_log[index_unit]) begin
      if (unit_ctx_log[index_unit] != (first_ctx + index_unit) % count) begin
        fail($sformatf("unit %0d granted to ctx %0d, round robin gives ctx %0d", index_unit,
                       unit_ctx_log[index_unit], (first_ctx + index_unit) % count));
        break;
      end
    end

    // Check the fairness bound: every other busy context starts exactly one unit between two
    // units of one context
    for (int c = 0; c < count; c++) begin
      int between[Contexts];
      int previous;
      previous = -1;
      foreach (unit_ctx_log[index_unit]) begin
        if (unit_ctx_log[index_unit] == c) begin
          if (previous >= 0) begin
            for (int other = 0; other < count; other++) begin
              if (other != c && between[other] != 1) begin
                fail($sformatf("ctx %0d started %0d units between two units of ctx %0d", other,
                               between[other], c));
              end
            end
          end
          previous = index_unit;
          foreach (between[other]) between[other] = 0;
        end else begin
          between[unit_ctx_log[index_unit]]++;
        end
      end
    end

    // Check the iteration period of every busy context
    for (int c = 0; c < count; c++) begin
      check(iteration_starts[c].size() == 6, $sformatf(
            "ctx %0d started %0d iterations", c, iteration_starts[c].size()));
      for (int k = 1; k < iteration_starts[c].size(); k++) begin
        check(iteration_starts[c][k] - iteration_starts[c][k-1] == 48 * count, $sformatf(
              "ctx %0d iteration %0d started %0d cycles after the one before, expected %0d", c,
              k, iteration_starts[c][k] - iteration_starts[c][k-1], 48 * count));
      end
    end
    $display("ctx 0 iteration periods: %0d cycles for %0d busy contexts",
             iteration_starts[0][1] - iteration_starts[0][0], count);
    repeat (20) @(negedge clk);
  endtask

  // Raise the watermark of one block while every block iterates
  // The block above it keeps its round-robin turn and no more, its leg 0 runs to its cap and
  // ends the window with the watermark flag, and the other blocks keep their restart legs.
  task automatic run_shared_watermark(int block, int index);
    win_result_t window_result;
    $display("test 31: block %0d above the watermark while every block iterates", block);
    params.leg_limit  = LegW'(2);
    params.sol_count  = SolW'(1);
    params.leg_cap[0] = CapW'(6);
    params.leg_cap[1] = CapW'(6);
    share_cap = 6;
    share_units = 0;
    share_own = 0;
    for (int c = 0; c < Contexts; c++) begin
      set_plan(c, -1, -1, -1);
    end
    fork
      offer_all(Contexts, index);
      begin
        do begin
          @(negedge clk);
        end while (!win_start[0]);
        @(negedge clk);
        for (int c = 0; c < Contexts; c++) begin
          wait (results[c].size() == 0 && leg_seen[c] == 1 && iteration_seen[c] >= 2);
        end
        @(negedge clk);
        watermark_hit[block] = 1'b1;
        watermark_from[block] = longint'(cycle);
        share_from = longint'(cycle);
        share_block = block;
      end
    join
    for (int c = 0; c < Contexts; c++) begin
      wait_result(c, window_result);
      if (c / Bases == block) begin
        check_result(c, window_result, 6, 1, 1'b0, 1'b0, 1'b1, 1'b0);
      end else begin
        check_result(c, window_result, 12, 2, 1'b0, 1'b0, 1'b0, 1'b0);
      end
    end
    $display("units in round robin while block %0d was above the watermark: %0d own, %0d others",
             block, share_own, share_units - share_own);
    check(share_units >= 2 * 16 * Contexts, $sformatf(
          "round robin checked on %0d units only", share_units));
    check(share_own * Contexts <= (share_units + Contexts) * Bases, $sformatf(
          "block %0d took %0d of %0d units above the watermark", block, share_own, share_units));
    share_block = -1;
    watermark_hit = '0;
    watermark_from[block] = -1;
    repeat (20) @(negedge clk);
  endtask

  // Pulse RUN of one block
  task automatic pulse_run(int block);
    @(negedge clk);
    run[block] = 1'b1;
    @(negedge clk);
    run[block] = 1'b0;
    @(negedge clk);
  endtask

  // Hold a delivered copy in one block, then RUN the other blocks and the block itself
  task automatic run_block_restart(int block, int index);
    win_result_t window_result;
    int ctx_x;
    int ctx_z;
    int requests_before[Contexts];
    ctx_x = block * Bases;
    ctx_z = ctx_x + 1;
    $display("test 32: RUN of other blocks keeps the held copy of block %0d", block);
    pulse_run(block);
    foreach (requests_before[c]) begin
      requests_before[c] = xchg_requests[c];
    end
    params.corr_mode  = 1'b1;
    params.corr_cap   = CapW'(4);
    params.leg_limit  = LegW'(1);
    params.sol_count  = SolW'(1);
    params.leg_cap[0] = CapW'(3);
    set_plan(ctx_x, 0, 0, -1);
    set_plan(ctx_z, 0, 0, -1);
    plan_exchange(ctx_x, 1'b1, 2, 1'b0, 8'hff, 1'b1, 1'b0);
    plan_exchange(ctx_z, 1'b1, 2, 1'b0, 8'hff, 1'b1, 1'b0);
    record_free[ctx_z] = 1'b0;
    fork
      offer(ctx_x, make_window(index, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      offer(ctx_z, make_window(index, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
    join
    wait_result(ctx_x, window_result);
    check_corr_result(ctx_x, window_result, 2, 2, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1);
    repeat (20) @(negedge clk);
    check(cond_held == Contexts'(1) << ctx_z, $sformatf("held stores %b before the RUNs", cond_held));

    // A RUN of any other block leaves the store held
    for (int other = 0; other < Blocks; other++) begin
      if (other != block) begin
        pulse_run(other);
        check(cond_held[ctx_z], $sformatf("RUN of block %0d freed a store of block %0d", other,
                                          block));
      end
    end

    // The block's own RUN frees it
    pulse_run(block);
    check(!cond_held[ctx_z], "RUN of the block kept its held store");
    record_free[ctx_z] = 1'b1;
    wait_result(ctx_z, window_result);
    check_corr_result(ctx_z, window_result, 2, 2, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1);

    // Pair the two contexts of the block only
    for (int c = 0; c < Contexts; c++) begin
      check((xchg_requests[c] != requests_before[c]) == (c / Bases == block), $sformatf(
            "ctx %0d made %0d exchange requests", c, xchg_requests[c] - requests_before[c]));
    end
    params.corr_mode = 1'b0;
    repeat (20) @(negedge clk);
  endtask

  // Sample DEBUG of each block for its own windows only
  task automatic run_block_debug(int block, int index);
    win_result_t window_result;
    $display("test 33: DEBUG of block %0d with a skipped window in every context", block);
    debug = '0;
    debug[block] = 1'b1;
    for (int c = 0; c < Contexts; c++) begin
      fork
        automatic int ctx = c;
        offer(ctx, make_window(index, 8, 1'b0, 1'b0, 1'b0, 0), 1'b1);
      join_none
    end
    wait fork;
    for (int c = 0; c < Contexts; c++) begin
      wait_result(c, window_result);
      check_result(c, window_result, 0, 0, 1'b0, 1'b0, 1'b0, 1'b1);
      check(window_result.debug == (c / Bases == block), $sformatf(
            "ctx %0d result debug %b with DEBUG set in block %0d", c, window_result.debug, block));
    end
    debug = '0;
    repeat (10) @(negedge clk);
  endtask

  initial begin
    win_result_t result_x;
    win_result_t result_z;
    window_t window_x;
    window_t window_z;

    errors = 0;
    checks = 0;
    cycle = 0;
    beats_seen = 0;
    stalls_seen = 0;
    run_ahead_waits = 0;
    empty_layer_waits = 0;
    early_passes = 0;
    measuring = 1'b0;
    idle_cycles = 0;
    unit_open = 1'b0;
    build_config();
    watermark_hit = '0;
    deadline_hit = '0;
    win_valid = '0;
    win = '0;
    skip = '0;
    verdict_valid = 1'b0;
    verdict_ctx = 1'b0;
    verdict_converged = 1'b0;
    verdict_score = '0;
    zero_iteration_cuts = 0;
    solve_done = 1'b0;
    solve_done_ctx = 1'b0;
    store_err = '0;
    msg_store_err = '0;
    msg_store_err_tag = 1'b0;
    drop_flag = '0;
    msg_shown_valid = 1'b0;
    msg_fail_ctx = -1;
    msg_fail_leg = -1;
    msg_fail_iteration = -1;
    msg_reports_kept = 0;
    msg_reports_ahead = 0;
    msg_abandoned_before = 0;
    msg_abandoned_after = 0;
    result_ready = 1'b1;
    debug = '0;
    record_free = '1;
    for (int b = 0; b < Blocks; b++) begin
      watermark_from[b] = -1;
    end
    for (int c = 0; c < Contexts; c++) begin
      drop[c] = 1'b0;
      dropping[c] = 1'b0;
      drop_clear_at[c] = -1;
      drop_flag_clear_at[c] = -1;
      msg_expect_flag[c] = 1'b0;
      last_issue[c] = -1;
      for (int l = 0; l < Layers; l++) begin
        last_layer_issue[c][l] = -1;
      end
      last_verdict_cycle[c] = -1;
      deadline_from[c] = -1;
      reset_context(c);
      for (int q = 0; q < WinRounds; q++) begin
        for (int j = 0; j < Cols; j++) begin
          last_write[c][q][j] = -1;
        end
      end
    end

    table_update = 1'b0;
    update_cycle = -1;
    last_valid = '0;
    last_empty = '0;
    last_round = '0;
    corr_leg_pulses = 0;
    corr_win_pulses = 0;
    for (int c = 0; c < Contexts; c++) begin
      plan_exchange(c, 1'b0, 0, 1'b0, '0, 1'b0, 1'b0);
      xchg_age[c] = 0;
      xchg_ready[c] = 1'b0;
      xchg_copies[c] = 0;
      xchg_tokens[c] = 0;
      xchg_requests[c] = 0;
      xchg_forbidden_from[c] = -1;
      xchg_forbidden_to[c] = -1;
      corr_pass_end[c] = -1;
      corr_result_at[c] = -1;
    end
    result_held = 1'b0;
    unit_logging = 1'b0;
    last_unit_ctx = Contexts - 1;
    share_block = -1;
    share_from = -1;
    share_cap = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Both contexts together: X converges in leg 0, Z never converges and runs out of legs
    $display("test 1: interleaved contexts, convergence and leg limit");
    set_plan(0, 1, -1, -1);
    set_plan(1, -1, -1, -1);
    window_x = make_window(0, 8, 1'b1, 1'b0, 1'b0, 0);
    window_z = make_window(0, 6, 1'b1, 1'b1, 1'b1, 5);
    fork
      offer(0, window_x, 1'b0);
      offer(1, window_z, 1'b0);
    join
    wait_result(0, result_x);
    check_result(0, result_x, 2, 1, 1'b1, 1'b0, 1'b0, 1'b0);
    check(solve_passes[0] == 1, "one solution pass");
    wait_result(1, result_z);
    check_result(1, result_z, 7, 3, 1'b0, 1'b0, 1'b0, 1'b0);
    check(solve_passes[1] == 0, "no solution pass");

    // All-zero windows
    $display("test 2: skipped windows");
    fork
      offer(0, make_window(1, 8, 1'b0, 1'b0, 1'b0, 0), 1'b1);
      offer(1, make_window(1, 8, 1'b0, 1'b0, 1'b0, 0), 1'b1);
    join
    wait_result(0, result_x);
    check_result(0, result_x, 0, 0, 1'b0, 1'b0, 1'b0, 1'b1);
    wait_result(1, result_z);
    check_result(1, result_z, 0, 0, 1'b0, 1'b0, 1'b0, 1'b1);

    // Two solutions on X; Z is cut by its deadline
    $display("test 3: two solutions, deadline cut");
    params.sol_count  = SolW'(2);
    params.leg_cap[0] = CapW'(5);
    set_plan(0, 2, 0, -1);
    set_plan(1, -1, -1, -1);
    fork
      offer(0, make_window(2, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      offer(1, make_window(2, 5, 1'b0, 1'b0, 1'b1, 4), 1'b0);
      begin
        wait (iteration_seen[1] == 2);
        @(negedge clk);
        deadline_hit[1]  = 1'b1;
        deadline_from[1] = longint'(cycle);
      end
    join
    wait_result(0, result_x);
    check_result(0, result_x, 4, 2, 1'b1, 1'b0, 1'b0, 1'b0);
    check(solve_passes[0] == 2, "two solution passes");
    wait_result(1, result_z);
    check_result(1, result_z, observed_iterations(1), 1, 1'b0, 1'b1, 1'b0, 1'b0);
    check(observed_iterations(1) >= 2 && observed_iterations(1) <= 3,
          "deadline cut leaves two or three iterations");
    deadline_hit[1]  = 1'b0;
    deadline_from[1] = -1;

    // Watermark stops the restart legs of X; leg 0 is never cut by it
    $display("test 4: watermark cut in a restart leg");
    params.sol_count  = SolW'(1);
    params.leg_cap[0] = CapW'(2);
    params.leg_cap[1] = CapW'(6);
    set_plan(0, -1, -1, -1);
    fork
      offer(0, make_window(3, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      begin
        wait (leg_seen[0] == 2 && iteration_seen[0] == 1);
        @(negedge clk);
        watermark_hit[0]  = 1'b1;
        watermark_from[0] = longint'(cycle);
      end
    join
    wait_result(0, result_x);
    check_result(0, result_x, observed_iterations(0), 2, 1'b0, 1'b0, 1'b1, 1'b0);
    check(leg_iterations[0][1] >= 1 && leg_iterations[0][1] <= 2,
          "watermark cut leaves one or two restart iterations");
    watermark_hit  = '0;
    watermark_from[0] = -1;

    // Watermark during leg 0 lets the leg finish but starts no restart leg
    $display("test 4b: watermark during leg 0");
    set_plan(0, -1, -1, -1);
    fork
      offer(0, make_window(4, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      begin
        wait (leg_seen[0] == 1 && iteration_seen[0] == 1);
        @(negedge clk);
        watermark_hit[0]  = 1'b1;
        watermark_from[0] = longint'(cycle);
      end
    join
    wait_result(0, result_x);
    check_result(0, result_x, 2, 1, 1'b0, 1'b0, 1'b1, 1'b0);
    watermark_hit  = '0;
    watermark_from[0] = -1;

    // A leg that converges in the iteration issued ahead of its verdict
    $display("test 5: convergence at the cap with a full leg limit");
    params.leg_limit  = LegW'(1);
    params.leg_cap[0] = CapW'(3);
    set_plan(0, 2, -1, -1);
    set_plan(1, 0, -1, -1);
    fork
      offer(0, make_window(4, 8, 1'b0, 1'b1, 1'b1, 7), 1'b0);
      offer(1, make_window(3, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
    join
    wait_result(0, result_x);
    check_result(0, result_x, 3, 1, 1'b1, 1'b0, 1'b0, 1'b0);
    wait_result(1, result_z);
    check_result(1, result_z, 1, 1, 1'b1, 1'b0, 1'b0, 1'b0);

    // Layers whose entries are all masked have no columns, so only the writes of their
    // context in flight hold them back. Sweep the deadline across the iteration boundary.
    $display("test 6: run-ahead limit and deadline sweep");
    @(negedge clk);
    base_table[1] = '0;
    place(1, 0, 0, make_entry(1, 3, 0, 0, 1'b0));
    announce_tables();
    params.leg_limit  = LegW'(1);
    params.leg_cap[0] = CapW'(40);
    set_plan(1, -1, -1, -1);
    for (int offset = 0; offset < 20; offset++) begin
      fork
        offer(1, make_window(5 + offset, 1, 1'b0, 1'b0, 1'b0, 0), 1'b0);
        begin
          wait (iteration_seen[1] == 3);
          repeat (offset) @(negedge clk);
          @(negedge clk);
          deadline_hit[1]  = 1'b1;
          deadline_from[1] = longint'(cycle);
        end
      join
      wait_result(1, result_z);
      check_result(1, result_z, observed_iterations(1), 1, 1'b0, 1'b1, 1'b0, 1'b0);
      check(observed_iterations(1) < 40, "deadline did not stop the leg");
      deadline_hit[1]  = 1'b0;
      deadline_from[1] = -1;
      @(negedge clk);
    end
    check(empty_layer_waits > 0, "no layer without columns waited for its context's writes");

    // Full-size layers with disjoint columns: both contexts alternate without a gap
    $display("test 7: throughput with three-beat layers");
    build_full_size();
    params.leg_limit = LegW'(1);
    params.leg_cap[0] = CapW'(6);
    set_plan(0, 3, -1, -1);
    set_plan(1, 3, -1, -1);
    iteration_start.delete();
    idle_cycles = 0;
    fork
      offer(0, make_window(20, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      offer(1, make_window(20, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      begin
        wait (iteration_seen[0] == 2);
        measuring = 1'b1;
        wait (iteration_seen[0] == 4);
        measuring = 1'b0;
      end
    join
    wait_result(0, result_x);
    check_result(0, result_x, 4, 1, 1'b1, 1'b0, 1'b0, 1'b0);
    wait_result(1, result_z);
    check_result(1, result_z, 4, 1, 1'b1, 1'b0, 1'b0, 1'b0);
    $display("ctx 0 iteration starts %p, idle cycles %0d", iteration_start, idle_cycles);
    // The fifth iteration may start ahead of the converged verdict of the fourth
    check(iteration_start.size() >= 4, "iteration count in test 7");
    if (iteration_start.size() >= 4) begin
      check(
          iteration_start[2] - iteration_start[1] == 96 &&
                iteration_start[3] - iteration_start[2] == 96,
          "full-size iteration over both contexts is not 96 cycles");
    end
    check(idle_cycles == 0, "idle cycles while both contexts iterate");

    // Scored legs without a solution: the completed leg with the lowest score is committed
    $display("test 8: best completed leg, lower score later");
    params.leg_limit  = LegW'(3);
    params.leg_cap[0] = CapW'(2);
    params.leg_cap[1] = CapW'(2);
    params.leg_cap[2] = CapW'(2);
    set_plan(0, -1, -1, -1);
    score_plan[0][0] = 50;
    score_plan[0][1] = 20;
    score_plan[0][2] = 30;
    offer(0, make_window(10, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
    wait_result(0, result_x);
    check_result(0, result_x, 6, 3, 1'b0, 1'b0, 1'b0, 1'b0);
    check_choice(0, 2, 0);

    $display("test 8b: a tie keeps the earlier leg, a lower last leg is captured");
    set_plan(0, -1, -1, -1);
    score_plan[0][0] = 20;
    score_plan[0][1] = 20;
    score_plan[0][2] = 10;
    offer(0, make_window(11, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
    wait_result(0, result_x);
    check_result(0, result_x, 6, 3, 1'b0, 1'b0, 1'b0, 1'b0);
    check_choice(0, 1, 1);

    $display("test 8c: a last leg that ties the fallback is not captured");
    set_plan(0, -1, -1, -1);
    score_plan[0][0] = 20;
    score_plan[0][1] = 30;
    score_plan[0][2] = 20;
    offer(0, make_window(12, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
    wait_result(0, result_x);
    check_result(0, result_x, 6, 3, 1'b0, 1'b0, 1'b0, 1'b0);
    check_choice(0, 1, 0);

    $display("test 8d: a restart leg cut after its injection pass");
    set_plan(0, -1, -1, -1);
    score_plan[0][0] = 7;
    fork
      offer(0, make_window(13, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      begin
        wait (leg_seen[0] == 2);
        @(negedge clk);
        deadline_hit[0]  = 1'b1;
        deadline_from[0] = longint'(cycle);
      end
    join
    wait_result(0, result_x);
    check_result(0, result_x, 2, 2, 1'b0, 1'b1, 1'b0, 1'b0);
    check(leg_iterations[0][1] == 0, "restart leg ran an iteration after the deadline");
    check_choice(0, 1, 0);
    deadline_hit[0]  = 1'b0;
    deadline_from[0] = -1;

    $display("test 8e: no fallback once a leg has converged");
    params.sol_count = SolW'(2);
    set_plan(0, 0, -1, -1);
    offer(0, make_window(14, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
    wait_result(0, result_x);
    check_result(0, result_x, 5, 3, 1'b1, 1'b0, 1'b0, 1'b0);
    check_choice(0, 0, 0);
    params.sol_count = SolW'(1);

    // Offer a window in the cycle after a table change, as a RUN right after the last
    // table word would. The new first-layer columns move the injection order, so a
    // window that started on the old sets fails the pass-beat check.
    $display("test 9: a window offered right after a table write");
    @(negedge clk);
    for (int b = 0; b < 3; b++) begin
      base_table[0][0][b] = '0;
      place(0, 0, b, make_entry(0, 9 + b, b, 0, 1'b0));
    end
    check(inject_column(0, 0) == 9, "test table moves the injection order");
    announce_tables();
    check(!tables_settled, "column sets reported settled right after a table write");
    check(!win_ready[0], "window ready right after a table write");
    set_plan(0, 0, -1, -1);
    fork
      offer(0, make_window(15, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      begin
        wait (win_start[0]);
        check(longint'(cycle) - update_cycle > longint'(WalkCycles),
              $sformatf("window taken %0d cycles after a table write",
                        longint'(cycle) - update_cycle));
      end
    join
    wait_result(0, result_x);
    check_result(0, result_x, 1, 1, 1'b1, 1'b0, 1'b0, 1'b0);

    // Hold back X while its record drains, and sample DEBUG when each window ends
    $display("test 10: record hold-back and the DEBUG sample at the window end");
    record_free[0] = 1'b0;
    debug[0] = 1'b1;
    fork
      offer(0, make_window(15, 8, 1'b0, 1'b0, 1'b0, 0), 1'b1);
      offer(1, make_window(15, 8, 1'b0, 1'b0, 1'b0, 0), 1'b1);
    join
    wait_result(1, result_z);
    check_result(1, result_z, 0, 0, 1'b0, 1'b0, 1'b0, 1'b1);
    check(result_z.debug, "Z result without the DEBUG it ended under");
    repeat (30) @(negedge clk);
    check(results[0].size() == 0 && !(result_valid && result.ctx == '0),
          "X result presented while its record was busy");
    debug = '0;
    @(negedge clk);
    record_free[0] = 1'b1;
    wait_result(0, result_x);
    check_result(0, result_x, 0, 0, 1'b0, 1'b0, 1'b0, 1'b1);
    check(result_x.debug, "X result took the DEBUG written while it waited for its record");
    result_ready = 1'b0;
    debug[0] = 1'b1;
    offer(1, make_window(16, 8, 1'b0, 1'b0, 1'b0, 0), 1'b1);
    while (!result_valid) begin
      @(negedge clk);
    end
    debug = '0;
    repeat (10) @(negedge clk);
    result_ready = 1'b1;
    wait_result(1, result_z);
    check(result_z.debug, "a waiting result took the DEBUG written after it ended");

    // Store errors between a window's start and its result flag that window only
    // A skipped window is taken in cycle 0 and its result is loaded in cycle 1.
    $display("test 11: store errors around the start and the result of a window");
    window_x = make_window(20, 8, 1'b0, 1'b0, 1'b0, 0);
    window_x.store_err = 1'b1;
    offer(0, window_x, 1'b1);
    wait_result(0, result_x);
    check_result(0, result_x, 0, 0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1);

    $display("test 11b: a pulse in the cycle a window is taken comes from an earlier read");
    fork
      offer(0, make_window(21, 8, 1'b0, 1'b0, 1'b0, 0), 1'b1);
      pulse_after_take(0, 0);
    join
    wait_result(0, result_x);
    check_result(0, result_x, 0, 0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0);

    $display("test 11c: a pulse in the cycle the result is loaded flags the window");
    fork
      offer(0, make_window(22, 8, 1'b0, 1'b0, 1'b0, 0), 1'b1);
      pulse_after_take(0, 1);
    join
    wait_result(0, result_x);
    check_result(0, result_x, 0, 0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1);

    $display("test 11d: a pulse after the result flags neither that window nor the next");
    fork
      offer(0, make_window(23, 8, 1'b0, 1'b0, 1'b0, 0), 1'b1);
      pulse_after_take(0, 2);
    join
    wait_result(0, result_x);
    check_result(0, result_x, 0, 0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0);
    repeat (5) @(negedge clk);
    offer(0, make_window(24, 8, 1'b0, 1'b0, 1'b0, 0), 1'b1);
    wait_result(0, result_x);
    check_result(0, result_x, 0, 0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0);

    $display("test 11e: a pulse during decoding flags a converged window, not the other basis");
    set_plan(0, 0, -1, -1);
    set_plan(1, 0, -1, -1);
    fork
      offer(0, make_window(25, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      offer(1, make_window(25, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      pulse_after_take(0, 6);
    join
    wait_result(0, result_x);
    check_result(0, result_x, 1, 1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b1);
    wait_result(1, result_z);
    check_result(1, result_z, 1, 1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0);

    $display("test 11f: the next window of the basis starts clean");
    set_plan(0, 0, -1, -1);
    offer(0, make_window(26, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
    wait_result(0, result_x);
    check_result(0, result_x, 1, 1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0);

    $display("test 11g: a pulse of the other basis while a window decodes");
    set_plan(0, 0, -1, -1);
    fork
      offer(0, make_window(27, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      pulse_after_take(0, 6, 1);
    join
    wait_result(0, result_x);
    check_result(0, result_x, 1, 1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0);

    // Cut windows at the end of leg 0 and of a restart leg
    $display("test 12: cuts at the end of a leg, with and without the natural end");
    for (int end_leg = 0; end_leg < 2; end_leg++) begin
      for (int converges = 0; converges < 2; converges++) begin
        for (int natural_end = 0; natural_end < 2; natural_end++) begin
          for (int cuts = 1; cuts < 4; cuts++) begin
            int number;
            number = ((end_leg * 2 + converges) * 2 + natural_end) * 3 + cuts - 1;
            run_leg_end_cut((number + end_leg) % 2, 30 + number, end_leg, converges[0],
                            natural_end[0], cuts[0], cuts[1]);
          end
        end
      end
    end


    // Correlated mode, from a new experiment so that window indices start at 0
    check(xchg_requests[0] == 0 && xchg_requests[1] == 0 && corr_leg_pulses == 0,
          "exchange activity with the mode clear");
    @(negedge clk);
    run[0] = 1'b1;
    @(negedge clk);
    run = '0;
    params.corr_mode = 1'b1;
    params.corr_cap = CapW'(4);
    params.leg_limit = LegW'(1);
    params.sol_count = SolW'(1);
    params.leg_cap[0] = CapW'(3);

    $display("test 13: both windows copy, X commits phase 2, Z keeps D1");
    // Z ends at round 5, so rounds 1 to 5 are shared in window 0
    last_valid[1] = 1'b1;
    last_round[1] = RoundW'(5);
    set_plan(0, 1, 0, -1);
    set_plan(1, 0, 2, -1);
    plan_exchange(0, 1'b1, 12, 1'b0, 8'b0011_1110, 1'b1, 1'b1);
    plan_exchange(1, 1'b1, 12, 1'b0, 8'b0011_1110, 1'b1, 1'b0);
    fork
      offer(0, make_window(0, 8, 1'b1, 1'b0, 1'b0, 0), 1'b0);
      offer(1, make_window(0, 6, 1'b1, 1'b1, 1'b0, 0), 1'b0);
    join
    wait_result(0, result_x);
    check_corr_result(0, result_x, 3, 2, 1'b1, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1);
    check(corr_solve_passes[0] == 1, "X phase-2 solution pass");
    wait_result(1, result_z);
    check_corr_result(1, result_z, 4, 2, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1);
    check(xchg_copies[0] == 1 && xchg_copies[1] == 1, "one copy each way");
    check(corr_leg_pulses == 2, "phase-2 leg pulses");
    check(corr_win_pulses == 1, "correlated window pulses");
    last_valid[1] = 1'b0;

    $display("test 14: a token from X, a copy from Z, X phase 2 runs to its cap");
    set_plan(0, -1, -1, -1);
    set_plan(1, 0, -1, -1);
    plan_exchange(0, 1'b0, 3, 1'b0, 8'hff, 1'b1, 1'b0);
    plan_exchange(1, 1'b1, 14, 1'b0, 8'hff, 1'b0, 1'b0);
    fork
      offer(0, make_window(1, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      offer(1, make_window(1, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
    join
    wait_result(0, result_x);
    check_corr_result(0, result_x, 7, 2, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1);
    check(capture_passes[0] == 1, "X captures phase 1 before the exchange");
    check(corr_solve_passes[0] == 0, "unconverged phase 2 ran a solution pass");
    wait_result(1, result_z);
    check_corr_result(1, result_z, 1, 1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    check(xchg_tokens[0] == 1 && xchg_copies[1] == 2, "token from X, copy from Z");

    $display("test 15: a skipped X and a Z with a phase-1 store error send tokens");
    set_plan(1, 0, -1, -1);
    plan_exchange(0, 1'b1, 2, 1'b1, 8'hff, 1'b0, 1'b0);
    plan_exchange(1, 1'b1, 2, 1'b1, 8'hff, 1'b0, 1'b0);
    // Hold X at its result, so that Z still has a window to deliver to
    record_free[0] = 1'b0;
    fork
      offer(0, make_window(2, 8, 1'b0, 1'b0, 1'b0, 0), 1'b1);
      offer(1, make_window(2, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      pulse_after_take(1, 6);
    join
    wait_result(1, result_z);
    check_corr_result(1, result_z, 1, 1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 0);
    record_free[0] = 1'b1;
    wait_result(0, result_x);
    check_corr_result(0, result_x, 0, 0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 0);
    check(xchg_tokens[0] == 2 && xchg_tokens[1] == 1, "forced tokens");

    $display("test 16: no partner window, no delivery and no wait");
    last_valid[1] = 1'b1;
    last_round[1] = RoundW'(4 * 3 - 1);
    set_plan(0, 0, -1, -1);
    plan_exchange(0, 1'b1, 2, 1'b0, 8'hff, 1'b0, 1'b0);
    offer(0, make_window(3, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
    wait_result(0, result_x);
    check_corr_result(0, result_x, 1, 1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    check(xchg_requests[0] == 3, "delivery requested without a partner window");
    last_valid[1] = 1'b0;
    // Close window 3 of Z, whose partner has committed
    plan_exchange(1, 1'b1, 2, 1'b1, 8'hff, 1'b0, 1'b0);
    offer(1, make_window(3, 8, 1'b0, 1'b0, 1'b0, 0), 1'b1);
    wait_result(1, result_z);
    check_corr_result(1, result_z, 0, 0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 0);
    check(xchg_requests[1] == 3, "delivery requested for a committed window");

    $display("test 17: the deadline ends X in its delivery wait, Z runs no phase 2");
    set_plan(0, 0, -1, -1);
    set_plan(1, 2, 0, -1);
    plan_exchange(0, 1'b1, -1, 1'b0, 8'hff, 1'b0, 1'b0);
    plan_exchange(1, 1'b1, 2, 1'b0, 8'hff, 1'b0, 1'b0);
    fork
      offer(0, make_window(4, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      offer(1, make_window(4, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      begin
        wait (xchg_req[0]);
        repeat (5) @(negedge clk);
        deadline_hit[0]  = 1'b1;
        deadline_from[0] = longint'(cycle);
      end
    join
    wait_result(0, result_x);
    check_corr_result(0, result_x, 1, 1, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    deadline_hit[0]  = 1'b0;
    deadline_from[0] = -1;
    wait_result(1, result_z);
    check_corr_result(1, result_z, 3, 1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    check(xchg_copies[0] + xchg_tokens[0] == 3, "a window cut in its delivery wait delivered");

    $display("test 18: the watermark ends X in its partner wait, Z still runs phase 2");
    params.leg_cap[0] = CapW'(6);
    set_plan(0, 0, -1, -1);
    set_plan(1, 5, 0, -1);
    plan_exchange(0, 1'b1, 2, 1'b0, 8'hff, 1'b0, 1'b0);
    plan_exchange(1, 1'b1, 2, 1'b0, 8'hff, 1'b1, 1'b1);
    fork
      offer(0, make_window(5, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      offer(1, make_window(5, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      begin
        wait (xchg_copies[0] == 2);
        repeat (3) @(negedge clk);
        watermark_hit[0]  = 1'b1;
        watermark_from[0] = longint'(cycle);
        wait (results[0].size() != 0);
        @(negedge clk);
        watermark_hit  = '0;
        watermark_from[0] = -1;
      end
    join
    wait_result(0, result_x);
    check_corr_result(0, result_x, 1, 1, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 0);
    wait_result(1, result_z);
    check_corr_result(1, result_z, 7, 2, 1'b1, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1);
    check(xchg_copies[1] == 2, "Z delivered to a committed window");
    params.leg_cap[0] = CapW'(3);

    $display("test 19: the deadline cuts X phase 2 after its injection pass");
    set_plan(0, -1, -1, -1);
    set_plan(1, 0, -1, -1);
    plan_exchange(0, 1'b1, 2, 1'b0, 8'hff, 1'b1, 1'b0);
    plan_exchange(1, 1'b1, 2, 1'b0, 8'hff, 1'b1, 1'b0);
    fork
      offer(0, make_window(6, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      offer(1, make_window(6, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      begin
        wait (corr_legs_seen[0] == 1);
        @(negedge clk);
        deadline_hit[0]  = 1'b1;
        deadline_from[0] = longint'(cycle);
      end
    join
    wait_result(0, result_x);
    check_corr_result(0, result_x, 3, 2, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1);
    check(leg_iterations[0][1] == 0, "phase 2 ran an iteration after the deadline");
    deadline_hit[0]  = 1'b0;
    deadline_from[0] = -1;
    wait_result(1, result_z);
    check_corr_result(1, result_z, 5, 2, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1);

    $display("test 20: a delivery waits until the receiver has committed its last copy");
    set_plan(0, 0, 0, -1);
    set_plan(1, 0, 0, -1);
    plan_exchange(0, 1'b1, 2, 1'b0, 8'hff, 1'b1, 1'b0);
    plan_exchange(1, 1'b1, 2, 1'b0, 8'hff, 1'b1, 1'b0);
    record_free[1] = 1'b0;
    fork
      offer(0, make_window(7, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      offer(1, make_window(7, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
    join
    wait_result(0, result_x);
    check_corr_result(0, result_x, 2, 2, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1);
    check(cond_held[1], "Z store released before its window committed");
    plan_exchange(0, 1'b1, 2, 1'b1, 8'hff, 1'b0, 1'b0);
    xchg_forbidden_from[0] = longint'(cycle);
    xchg_forbidden_to[0] = longint'(cycle) + 1000;
    offer(0, make_window(8, 8, 1'b0, 1'b0, 1'b0, 0), 1'b1);
    repeat (60) @(negedge clk);
    check(results[0].size() == 0, "X committed before delivering its token");
    xchg_forbidden_to[0] = longint'(cycle) + 1;
    record_free[1] = 1'b1;
    wait_result(1, result_z);
    check_corr_result(1, result_z, 2, 2, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1);
    wait_result(0, result_x);
    check_corr_result(0, result_x, 0, 0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 0);
    plan_exchange(1, 1'b1, 2, 1'b1, 8'hff, 1'b0, 1'b0);
    offer(1, make_window(8, 8, 1'b0, 1'b0, 1'b0, 0), 1'b1);
    wait_result(1, result_z);
    check_corr_result(1, result_z, 0, 0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 0);
    check(corr_win_pulses == 2, "correlated window pulses");

    $display("test 21: both cuts in one cycle of the partner wait");
    params.leg_cap[0] = CapW'(6);
    set_plan(0, 0, -1, -1);
    set_plan(1, 5, 0, -1);
    plan_exchange(0, 1'b1, 2, 1'b0, 8'hff, 1'b0, 1'b0);
    plan_exchange(1, 1'b1, 2, 1'b0, 8'hff, 1'b1, 1'b0);
    fork
      offer(0, make_window(9, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      offer(1, make_window(9, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      begin
        wait (xchg_copies[0] == 5);
        repeat (2) @(negedge clk);
        deadline_hit[0] = 1'b1;
        deadline_from[0] = longint'(cycle);
        watermark_hit[0] = 1'b1;
        watermark_from[0] = longint'(cycle);
        wait (results[0].size() != 0);
        @(negedge clk);
        deadline_hit[0] = 1'b0;
        deadline_from[0] = -1;
        watermark_hit = '0;
        watermark_from[0] = -1;
      end
    join
    wait_result(0, result_x);
    check_corr_result(0, result_x, 1, 1, 1'b1, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 0);
    wait_result(1, result_z);
    check_corr_result(1, result_z, 7, 2, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1);
    params.leg_cap[0] = CapW'(3);

    $display("test 22: the watermark cuts phase 2 at an iteration boundary");
    set_plan(0, 0, -1, -1);
    set_plan(1, 0, -1, -1);
    plan_exchange(0, 1'b0, 2, 1'b0, 8'hff, 1'b1, 1'b0);
    plan_exchange(1, 1'b1, 2, 1'b0, 8'hff, 1'b0, 1'b0);
    fork
      offer(0, make_window(10, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      offer(1, make_window(10, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      begin
        wait (corr_legs_seen[0] == 1 && iteration_seen[0] == 2);
        @(negedge clk);
        watermark_hit[0] = 1'b1;
        watermark_from[0] = longint'(cycle);
        wait (results[0].size() != 0);
        @(negedge clk);
        watermark_hit = '0;
        watermark_from[0] = -1;
      end
    join
    wait_result(0, result_x);
    check_corr_result(0, result_x, 1 + leg_iterations[0][1], 2, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0,
                      1);
    check(leg_iterations[0][1] >= 2 && leg_iterations[0][1] < int'(params.corr_cap),
          "watermark did not cut phase 2 before its cap");
    wait_result(1, result_z);
    check_corr_result(1, result_z, 1, 1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0);

    $display("test 23: the deadline cuts X phase 2 halfway through its injection pass");
    set_plan(0, -1, -1, -1);
    set_plan(1, 0, -1, -1);
    plan_exchange(0, 1'b1, 2, 1'b0, 8'hff, 1'b1, 1'b0);
    plan_exchange(1, 1'b1, 2, 1'b0, 8'hff, 1'b1, 1'b0);
    fork
      offer(0, make_window(11, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      offer(1, make_window(11, 8, 1'b0, 1'b0, 1'b0, 0), 1'b0);
      begin
        // Raise the deadline on beat 6 of the 12, so that the first boundary cuts the leg
        // Wait for the take first, because the count still holds the phase 2 of test 22.
        do begin
          @(negedge clk);
        end while (!win_start[0]);
        @(negedge clk);
        wait (corr_legs_seen[0] == 1);
        repeat (5) @(negedge clk);
        deadline_hit[0]  = 1'b1;
        deadline_from[0] = longint'(cycle);
      end
    join
    wait_result(0, result_x);
    check_corr_result(0, result_x, 3, 2, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1);
    check(leg_iterations[0][1] == 0, "phase 2 ran an iteration after the deadline");
    check(deadline_from[0] < corr_pass_end[0], "deadline raised after the injection pass");
    $display("ctx 0 deadline %0d, last injection beat %0d, result %0d", deadline_from[0],
             corr_pass_end[0], corr_result_at[0]);
    check(corr_result_at[0] >= corr_pass_end[0] + CorrResultGap, $sformatf(
          "ctx 0 result at %0d, last phase-2 beat at %0d", corr_result_at[0], corr_pass_end[0]));
    deadline_hit[0]  = 1'b0;
    deadline_from[0] = -1;
    wait_result(1, result_z);
    check_corr_result(1, result_z, 5, 2, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1);
    params.corr_mode = 1'b0;
    // Message-store errors by iteration
    // X and Z run the same plan side by side, so that an iteration issues ahead of each
    // verdict, and the read of one planned iteration of one context fails.
    $display("test 13: message-store errors of kept and abandoned iterations");
    params.sol_count  = SolW'(1);
    params.leg_limit  = LegW'(1);
    params.leg_cap[0] = CapW'(6);
    for (int ctx = 0; ctx < Bases; ctx++) begin
      for (int iteration = 0; iteration < 4; iteration++) begin
        run_msg_error(ctx, 40 + 4 * ctx + iteration, 0, iteration, 3, 1, 1'b1);
      end
    end

    $display("test 13b: message-store errors in a restart leg");
    params.leg_limit  = LegW'(2);
    params.leg_cap[0] = CapW'(2);
    params.leg_cap[1] = CapW'(6);
    for (int iteration = 1; iteration < 3; iteration++) begin
      set_plan(0, -1, 1, -1);
      set_plan(1, -1, 1, -1);
      run_msg_error(iteration % 2, 50 + iteration, 1, iteration, 4, 2, 1'b1);
    end

    $display("test 13c: a message-store error in the last iteration of an unconverged leg");
    params.leg_limit  = LegW'(1);
    params.leg_cap[0] = CapW'(3);
    run_msg_error(0, 53, 0, 2, 3, 1, 1'b0);

    $display("message reports: %0d kept, %0d of them ahead of a verdict", msg_reports_kept,
             msg_reports_ahead);
    $display("abandoned message reports: %0d before the verdict, %0d after it",
             msg_abandoned_before, msg_abandoned_after);
    check(msg_reports_kept > 0 && msg_reports_ahead > 0, "no message report waited for a verdict");
    check(msg_abandoned_before > 0 && msg_abandoned_after > 0,
          "abandoned message reads not seen both before and after the converged verdict");

    // Time-sliced blocks
    if (Blocks >= 4) begin
      build_full_size();
      run_shared_rate(2, 100);
      run_shared_rate(3, 101);
      run_shared_rate(4, 102);
      run_shared_watermark(2, 103);
      run_shared_watermark(0, 104);
      run_block_restart(1, 0);
      run_block_debug(3, 1);
    end

    repeat (40) @(posedge clk);
    check(!engine_busy, "engine clock still enabled when idle");
    check(stalls_seen > 0, "no layer ever waited for its columns");
    check(early_passes > 0, "no pass followed the layers of its context without a drain");
    check(zero_iteration_cuts > 0, "no restart leg was cut before its first iteration");
    $display("beats %0d, layer waits %0d, run-ahead waits %0d, early passes %0d, checks %0d",
             beats_seen, stalls_seen, run_ahead_waits, early_passes, checks);
    if (errors == 0 && checks > 0) begin
      $display("PASS kao_sched_tb");
    end else begin
      $display("FAIL kao_sched_tb: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL kao_sched_tb: time-out");
    $finish;
  end

endmodule
