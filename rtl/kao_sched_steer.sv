// Slot steering and column sets

`include "kao_assert.svh"

module kao_sched_steer
  import kao_pkg::*;
#(
    parameter int unsigned Units = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Static configuration
    input geom_t       [Bases-1:0] geom_i,
    input base_table_t [Bases-1:0] table_i,

    // Windows in decode
    input window_t [Contexts-1:0] window_i,

    // Beats to steer
    input  ctx_t  [Units-1:0]                unit_ctx_i,
    input  logic  [Units-1:0]                unit_layer_i,
    input  logic  [Units-1:0]                unit_inject_i,
    input  logic  [Units-1:0][     RowW-1:0] unit_row_i,
    input  logic  [Units-1:0][WinRoundW-1:0] unit_round_i,
    input  logic  [Units-1:0][     ColW-1:0] unit_beat_i,
    output slot_t [Units-1:0][    Slots-1:0] unit_slots_o,
    output logic  [Units-1:0][  WinCols-1:0] unit_cols_o,

    // Whole-layer column sets of two walk steps per context
    input  logic [Contexts-1:0][1:0][ LayerW-1:0] step_i,
    output logic [Contexts-1:0][1:0][WinCols-1:0] layer_cols_o,

    // Column of each injection beat
    output logic [Bases-1:0][Cols-1:0][ColW-1:0] inject_col_o,

    // Table or geometry update, and the sets settled since the last one
    input  logic update_i,
    output logic settled_o
);

  typedef logic [Cols-1:0] col_set_t;

  // Map walk steps 0 to 7 to rounds 0, 2, 4, 6, 1, 3, 5, 7
  function automatic logic [WinRoundW-1:0] step_round(logic [WinRoundW-1:0] round_step);
    return {round_step[1:0], round_step[2]};
  endfunction

  // Place a column set at one window round, dropping columns removed in the last round
  function automatic logic [WinCols-1:0] place_cols(
      col_set_t cols, logic [WinRoundW-1:0] round, logic enable, logic has_last_round,
      logic [WinRoundW-1:0] last_round, col_set_t final_mask);
    logic [WinCols-1:0] placed;
    placed = '0;
    for (int unsigned q = 0; q < WinRounds; q++) begin
      if (enable && round == WinRoundW'(q)) begin
        if (has_last_round && last_round == WinRoundW'(q)) begin
          placed[q*Cols+:Cols] = cols & final_mask;
        end else begin
          placed[q*Cols+:Cols] = cols;
        end
      end
    end
    return placed;
  endfunction

  // Collect the columns a layer or beat of window round r reads and writes
  function automatic logic [WinCols-1:0] round_cols(
      col_set_t same_round, col_set_t prev_round, logic [WinRoundW-1:0] round, logic has_last_round,
      logic [WinRoundW-1:0] last_round, col_set_t final_mask);
    return place_cols(same_round, round, 1'b1, has_last_round, last_round, final_mask) |
        place_cols(prev_round, round - 1'b1, round != '0, has_last_round, last_round, final_mask);
  endfunction

  // Mark every round of one column for injection beats
  function automatic logic [WinCols-1:0] column_all_rounds(logic [ColW-1:0] col);
    logic [WinCols-1:0] placed;
    placed = '0;
    for (int unsigned q = 0; q < WinRounds; q++) begin
      for (int unsigned j = 0; j < Cols; j++) begin
        placed[q*Cols+j] = col == ColW'(j);
      end
    end
    return placed;
  endfunction

  // Walk the static base table one beat per cycle
  // The column sets and the injection order are refreshed in a loop instead of
  // being decoded from every table entry in parallel, so they lag a change of
  // the table or of the row beats by up to three walks (see settled_o).
  localparam int unsigned WalkSteps = Bases * Rows * MaxBeats;
  localparam int unsigned WalkW = $clog2(WalkSteps);

  logic [WalkW-1:0] walk_q;
  logic walk_basis;
  logic [RowW-1:0] walk_row;
  logic [BeatW-1:0] walk_beat;
  col_set_t walk_same;
  col_set_t walk_prev;

  assign {walk_basis, walk_row, walk_beat} = walk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= '0;
    end else begin
      walk_q <= walk_q + 1'b1;
    end
  end

  // Decode the columns of the walked beat
  entry_t [Slots-1:0] walk_entries;
  assign walk_entries = table_i[walk_basis][walk_row][walk_beat];

  always_comb begin
    walk_same = '0;
    walk_prev = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      for (int unsigned j = 0; j < Cols; j++) begin
        if (walk_entries[slot].valid && walk_entries[slot].col == ColW'(j)) begin
          if (walk_entries[slot].offset) begin
            walk_prev[j] = 1'b1;
          end else begin
            walk_same[j] = 1'b1;
          end
        end
      end
    end
  end

  // Keep the column sets of every beat and row
  col_set_t [Bases-1:0][Rows-1:0][MaxBeats-1:0] beat_same_q;
  col_set_t [Bases-1:0][Rows-1:0][MaxBeats-1:0] beat_prev_q;
  col_set_t [Bases-1:0][Rows-1:0] row_same_d, row_same_q;
  col_set_t [Bases-1:0][Rows-1:0] row_prev_d, row_prev_q;

  always_comb begin
    row_same_d = '0;
    row_prev_d = '0;
    for (int unsigned basis = 0; basis < Bases; basis++) begin
      for (int unsigned row = 0; row < Rows; row++) begin
        for (int unsigned beat = 0; beat < MaxBeats; beat++) begin
          if (BeatCountW'(beat) < geom_i[basis].row_beats[row]) begin
            row_same_d[basis][row] = row_same_d[basis][row] | beat_same_q[basis][row][beat];
            row_prev_d[basis][row] = row_prev_d[basis][row] | beat_prev_q[basis][row][beat];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_same_q <= '0;
      beat_prev_q <= '0;
      row_same_q  <= '0;
      row_prev_q  <= '0;
    end else begin
      beat_same_q[walk_basis][walk_row][walk_beat] <= walk_same;
      beat_prev_q[walk_basis][walk_row][walk_beat] <= walk_prev;
      row_same_q <= row_same_d;
      row_prev_q <= row_prev_d;
    end
  end

  // Inject the columns of the first layer of the walk first, so that it can start early
  // One column per basis is ranked per walk step. Steps 0 to 11 take columns 0 to 11, and
  // the early columns fill the order from the front and the others from their count on.
  logic [Bases-1:0][Cols-1:0][ColW-1:0] inject_col_q;
  logic [Bases-1:0][ColW-1:0] early_q;
  logic [Bases-1:0][ColW-1:0] late_q;

  for (genvar basis = 0; basis < Bases; basis++) begin : g_inject
    col_set_t first_cols;
    logic [ColW-1:0] first_count;
    logic early;
    logic [ColW-1:0] rank;

    assign first_cols = geom_i[basis].row_beats[0] != '0 ? row_same_q[basis][0]
                                                         : row_same_q[basis][1];
    always_comb begin
      first_count = '0;
      for (int unsigned j = 0; j < Cols; j++) begin
        first_count = first_count + ColW'(first_cols[j]);
      end
    end

    assign early = |(first_cols & (col_set_t'(1) << walk_q));
    assign rank = walk_q == '0 ? (early ? '0 : first_count)
                               : (early ? early_q[basis] : late_q[basis]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        inject_col_q[basis] <= '0;
        early_q[basis] <= '0;
        late_q[basis] <= '0;
      end else if (walk_q < WalkW'(Cols)) begin
        inject_col_q[basis][rank] <= walk_q;
        if (walk_q == '0) begin
          early_q[basis] <= ColW'(early);
          late_q[basis]  <= first_count + ColW'(!early);
        end else if (early) begin
          early_q[basis] <= early_q[basis] + 1'b1;
        end else begin
          late_q[basis] <= late_q[basis] + 1'b1;
        end
      end
    end
  end

  assign inject_col_o = inject_col_q;

  // Count whole walks since the last update
  // The first counted walk may be partial and the second refreshes every beat, so
  // the third ranks the injection order from settled row sets. An update restarts
  // the count.
  logic [1:0] walks_q;
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walks_q <= '0;
      settled_q <= 1'b0;
    end else if (update_i) begin
      walks_q <= '0;
      settled_q <= 1'b0;
    end else if (walk_q == WalkW'(WalkSteps - 1) && !settled_q) begin
      walks_q <= walks_q + 1'b1;
      settled_q <= walks_q == 2'd2;
    end
  end

  // Drop settled in the update cycle itself, because the new table is already visible
  assign settled_o = settled_q && !update_i;

  // Steer each beat
  for (genvar u = 0; u < Units; u++) begin : g_unit
    ctx_t ctx;
    basis_e basis;
    logic [BeatW-1:0] beat;
    logic [ColW-1:0] col;
    logic has_last;
    logic [WinRoundW-1:0] last_round;
    logic [WinRoundW:0] rounds;
    col_set_t final_mask;
    slot_t [Slots-1:0] layer_slots;
    slot_t [Slots-1:0] pass_slots;

    assign ctx = unit_ctx_i[u];
    assign basis = ctx_basis(ctx);
    assign beat = BeatW'(unit_beat_i[u]);
    assign col = unit_beat_i[u];
    assign has_last = window_i[ctx].has_last_round;
    assign last_round = window_i[ctx].last_round;
    assign rounds = window_i[ctx].rounds;
    assign final_mask = geom_i[basis].final_col_mask;

    // Rotate the base slots by the round and mask entries outside the window
    always_comb begin
      entry_t entry;
      logic [WinRoundW-1:0] q;
      entry = '0;
      q = '0;
      for (int unsigned s = 0; s < Slots; s++) begin
        entry = table_i[basis][unit_row_i[u]][beat][SlotW'(s)-unit_round_i[u]];
        q = unit_round_i[u] - WinRoundW'(entry.offset);
        layer_slots[s].valid = entry.valid && !(entry.offset && unit_round_i[u] == '0) &&
            !(has_last && q == last_round && !final_mask[entry.col]);
        layer_slots[s].round = q;
        layer_slots[s].col = entry.col;
        layer_slots[s].shift_x = entry.shift_x;
        layer_slots[s].shift_y = entry.shift_y;
        layer_slots[s].merge_next = entry.merge_next;
      end
    end

    // Map slot s of a pass beat to window round (s - bank) mod 8
    always_comb begin
      logic [WinRoundW-1:0] q;
      q = '0;
      for (int unsigned s = 0; s < Slots; s++) begin
        q = SlotW'(s) - geom_i[basis].col_bank[col];
        pass_slots[s] = '0;
        pass_slots[s].valid = {1'b0, q} < rounds &&
            !(has_last && q == last_round && !final_mask[col]);
        pass_slots[s].round = q;
        pass_slots[s].col = col;
      end
    end

    // Select the slots and the written columns
    always_comb begin
      if (unit_layer_i[u]) begin
        unit_slots_o[u] = layer_slots;
        unit_cols_o[u] = round_cols(
          beat_same_q[basis][unit_row_i[u]][beat],
          beat_prev_q[basis][unit_row_i[u]][beat],
          unit_round_i[u],
          has_last,
          last_round,
          final_mask
        );
      end else begin
        unit_slots_o[u] = pass_slots;
        unit_cols_o[u]  = unit_inject_i[u] ? column_all_rounds(col) : '0;
      end
    end
  end

  // Collect the columns of every beat of a layer
  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      for (int unsigned k = 0; k < 2; k++) begin
        layer_cols_o[c][k] = round_cols(
          row_same_q[c%Bases][step_i[c][k][LayerW-1]],
          row_prev_q[c%Bases][step_i[c][k][LayerW-1]],
          step_round(
            step_i[c][k][WinRoundW-1:0]
          ),
          window_i[c].has_last_round,
          window_i[c].last_round,
          geom_i[c%Bases].final_col_mask
        );
      end
    end
  end

  // Assertions

  `KAO_ASSERT_INIT(StepHoldsRowAndRound, LayerW == RowW + WinRoundW && Units >= 1)

  `KAO_ASSERT_INIT(WalkCoversColumns, WalkW == ColW && WalkSteps >= Cols)

`ifndef KAO_ASSERTIONS_OFF
  // Decode every set in parallel as the reference for the walk
  col_set_t [Bases-1:0][Rows-1:0][MaxBeats-1:0] check_same;
  col_set_t [Bases-1:0][Rows-1:0][MaxBeats-1:0] check_prev;
  col_set_t [Bases-1:0][Rows-1:0] check_row_same;
  logic [Bases-1:0][Cols-1:0][ColW-1:0] check_inject;

  always_comb begin
    check_same = '0;
    check_prev = '0;
    check_row_same = '0;
    for (int unsigned basis = 0; basis < Bases; basis++) begin
      for (int unsigned row = 0; row < Rows; row++) begin
        for (int unsigned beat = 0; beat < MaxBeats; beat++) begin
          for (int unsigned slot = 0; slot < Slots; slot++) begin
            if (table_i[basis][row][beat][slot].valid) begin
              if (table_i[basis][row][beat][slot].offset) begin
                check_prev[basis][row][beat][table_i[basis][row][beat][slot].col] = 1'b1;
              end else begin
                check_same[basis][row][beat][table_i[basis][row][beat][slot].col] = 1'b1;
              end
            end
          end
          if (BeatCountW'(beat) < geom_i[basis].row_beats[row]) begin
            check_row_same[basis][row] |= check_same[basis][row][beat];
          end
        end
      end
    end
  end

  // Rank the injection columns in one step as the reference
  always_comb begin
    for (int unsigned basis = 0; basis < Bases; basis++) begin
      col_set_t first_cols;
      int unsigned early;
      int unsigned late;
      first_cols = geom_i[basis].row_beats[0] != '0 ? check_row_same[basis][0]
                                                   : check_row_same[basis][1];
      early = 0;
      late = $countones(first_cols);
      for (int unsigned j = 0; j < Cols; j++) begin
        if (first_cols[j]) begin
          check_inject[basis][early] = ColW'(j);
          early++;
        end else begin
          check_inject[basis][late] = ColW'(j);
          late++;
        end
      end
    end
  end

  // Require an update with every change of the table or the row beats
  base_table_t [Bases-1:0] table_seen_q;
  logic [Bases-1:0][Rows-1:0][BeatCountW-1:0] beats_seen_q;
  logic changed;

  always_comb begin
    changed = table_i != table_seen_q;
    for (int unsigned basis = 0; basis < Bases; basis++) begin
      changed |= geom_i[basis].row_beats != beats_seen_q[basis];
    end
  end

  // Track through reset, so a table set up before reset release is not a change
  always_ff @(posedge clk_i) begin
    table_seen_q <= table_i;
    for (int unsigned basis = 0; basis < Bases; basis++) begin
      beats_seen_q[basis] <= geom_i[basis].row_beats;
    end
  end

  `KAO_ASSERT(ChangeHasUpdate, changed |-> update_i)

  logic sets_match;
  assign sets_match = beat_same_q == check_same && beat_prev_q == check_prev &&
      row_same_q == check_row_same && inject_col_q == check_inject;

  `KAO_ASSERT(SetsSettled, settled_o |-> sets_match)

  // Check that the written columns of a layer beat cover its slots once the sets are settled
  for (genvar u = 0; u < Units; u++) begin : g_check
    logic [WinCols-1:0] slot_cols;

    always_comb begin
      slot_cols = '0;
      for (int unsigned s = 0; s < Slots; s++) begin
        if (unit_slots_o[u][s].valid) begin
          slot_cols[int'(unit_slots_o[u][s].round)*Cols+int'(unit_slots_o[u][s].col)] = 1'b1;
        end
      end
    end

    `KAO_ASSERT(LayerColsCoverSlots,
                unit_layer_i[u] && settled_o |-> (slot_cols & ~unit_cols_o[u]) == '0)
  end
`endif

endmodule
