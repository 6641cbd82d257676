// Base table checker

`include "kao_assert.svh"

module kao_csr_checker
  import kao_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Control
    input logic start_i,
    input logic fetch_i,

    // Decoded words
    input img_word_t word_i,

    // Verdict per word
    output logic                       verdict_valid_o,
    output cfg_err_e                   verdict_error_o,
    output logic                       verdict_last_o,
    output logic     [ImageIndexW-1:0] verdict_index_o,

    // Base table and its write in this cycle
    output base_table_t [Bases-1:0] table_o,
    output logic                    table_write_o
);

  logic check_valid_q;
  logic [ImageIndexW-1:0] check_index_q;
  cfg_err_e check_error_q;
  logic check_base_q;
  logic check_last_q;
  basis_e check_basis_q;
  logic [RowW-1:0] check_row_q;
  logic [BeatW-1:0] check_beat_q;
  img_entry_t [1:0] check_entry_q;

  logic place_valid_q;
  logic [ImageIndexW-1:0] place_index_q;
  cfg_err_e place_error_q;
  logic place_base_q;
  logic place_last_q;
  basis_e place_basis_q;
  logic [RowW-1:0] place_row_q;
  logic [BeatW-1:0] place_beat_q;
  img_entry_t [1:0] place_entry_q;
  logic [1:0] place_conflict_q;
  logic [1:0] place_duplicate_q;
  logic [1:0][MaxBeats-1:0] place_seen_q;

  logic [Bases-1:0][EntryCountW:0] entry_count_q;
  base_table_t [Bases-1:0] table_q;

  entry_t [MaxBeats-1:0][Slots-1:0] row_table;
  logic forward;
  logic [1:0] conflict;
  logic [1:0] duplicate;
  logic [1:0][MaxBeats-1:0] pair_seen;
  cfg_err_e [1:0] entry_error;
  cfg_err_e check_error;
  logic place;

  // Register the decoded word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      check_index_q <= '0;
      check_error_q <= CfgOk;
      check_base_q  <= 1'b0;
      check_last_q  <= 1'b0;
      check_basis_q <= BasisX;
      check_row_q   <= '0;
      check_beat_q  <= '0;
      check_entry_q <= '0;
    end else begin
      check_valid_q <= word_i.valid && !start_i;
      if (!start_i && word_i.valid) begin
        check_index_q <= word_i.index;
        check_error_q <= word_i.error;
        check_base_q  <= word_i.base;
        check_last_q  <= word_i.last;
        check_basis_q <= word_i.basis;
        check_row_q   <= word_i.row;
        check_beat_q  <= word_i.beat;
        check_entry_q <= word_i.entry;
      end
    end
  end

  // Check against earlier entries of the row
  // The word one stage ahead is placed at the end of this cycle, so it is
  // compared here as well. Should it fail, the load stops before this word's
  // verdict is used.
  assign row_table = table_q[check_basis_q][check_row_q];
  assign forward = place_valid_q && place_base_q && place_basis_q == check_basis_q
      && place_row_q == check_row_q;

  for (genvar position = 0; position < 2; position++) begin : g_check
    img_entry_t candidate;
    logic [MaxBeats-1:0] table_seen;
    logic table_duplicate;
    logic [MaxBeats-1:0] ahead_seen;
    logic ahead_duplicate;
    logic ahead_conflict;
    logic unused_fields;

    assign candidate = check_entry_q[position];
    assign unused_fields = ^{candidate.valid, candidate.error};

    // Compare offset and column in every beat of this slot
    for (genvar beat = 0; beat < MaxBeats; beat++) begin : g_beat
      assign table_seen[beat] = row_table[beat][candidate.slot].valid
          && row_table[beat][candidate.slot].offset == candidate.offset
          && row_table[beat][candidate.slot].col == candidate.col;
    end

    // Compare every field against every earlier entry of the row
    always_comb begin
      table_duplicate = 1'b0;
      for (int unsigned beat = 0; beat < MaxBeats; beat++) begin
        for (int unsigned slot = 0; slot < Slots; slot++) begin
          if (row_table[beat][slot].valid && row_table[beat][slot].offset == candidate.offset
              && row_table[beat][slot].col == candidate.col
              && row_table[beat][slot].shift_x == candidate.shift_x
              && row_table[beat][slot].shift_y == candidate.shift_y) begin
            table_duplicate = 1'b1;
          end
        end
      end
    end

    // Compare against both entries of the word ahead
    always_comb begin
      ahead_seen = '0;
      ahead_duplicate = 1'b0;
      ahead_conflict = 1'b0;
      for (int unsigned other = 0; other < 2; other++) begin
        if (forward && place_entry_q[other].valid) begin
          if (place_entry_q[other].slot == candidate.slot
              && place_entry_q[other].offset == candidate.offset
              && place_entry_q[other].col == candidate.col) begin
            ahead_seen[place_beat_q] = 1'b1;
          end
          if (place_entry_q[other].offset == candidate.offset
              && place_entry_q[other].col == candidate.col
              && place_entry_q[other].shift_x == candidate.shift_x
              && place_entry_q[other].shift_y == candidate.shift_y) begin
            ahead_duplicate = 1'b1;
          end
          if (place_beat_q == check_beat_q && place_entry_q[other].slot == candidate.slot) begin
            ahead_conflict = 1'b1;
          end
        end
      end
    end

    assign pair_seen[position] = table_seen | ahead_seen;
    assign duplicate[position] = table_duplicate || ahead_duplicate;

    if (position == 0) begin : g_low
      assign conflict[position] = row_table[check_beat_q][candidate.slot].valid || ahead_conflict;
    end else begin : g_high
      assign conflict[position] = row_table[check_beat_q][candidate.slot].valid || ahead_conflict
          || (check_entry_q[0].valid && check_entry_q[0].slot == candidate.slot);
    end
  end

  // Register the comparisons
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_valid_q <= 1'b0;
      place_index_q <= '0;
      place_error_q <= CfgOk;
      place_base_q <= 1'b0;
      place_last_q <= 1'b0;
      place_basis_q <= BasisX;
      place_row_q <= '0;
      place_beat_q <= '0;
      place_entry_q <= '0;
      place_conflict_q <= '0;
      place_duplicate_q <= '0;
      place_seen_q <= '0;
    end else begin
      place_valid_q <= check_valid_q && !start_i;
      if (!start_i && check_valid_q) begin
        place_index_q <= check_index_q;
        place_error_q <= check_error_q;
        place_base_q <= check_base_q;
        place_last_q <= check_last_q;
        place_basis_q <= check_basis_q;
        place_row_q <= check_row_q;
        place_beat_q <= check_beat_q;
        place_entry_q <= check_entry_q;
        place_conflict_q <= conflict;
        place_duplicate_q <= duplicate;
        place_seen_q <= pair_seen;
      end
    end
  end

  // Rank the checks of each entry
  for (genvar position = 0; position < 2; position++) begin : g_rank
    logic placement;
    logic too_many;
    logic [EntryCountW:0] count;

    // Repeats of a column must sit in consecutive beats of one slot
    always_comb begin
      placement = 1'b0;
      for (int unsigned beat = 0; beat + 2 < MaxBeats; beat++) begin
        if (BeatW'(beat + 2) <= place_beat_q && place_seen_q[position][beat]) begin
          placement = 1'b1;
        end
      end
      if (place_beat_q != '0 && place_seen_q[position][place_beat_q-1'b1]) begin
        placement = 1'b0;
      end
    end

    if (position == 0) begin : g_low
      assign count = entry_count_q[place_basis_q];
    end else begin : g_high
      assign count = entry_count_q[place_basis_q] + (EntryCountW + 1)'(place_entry_q[0].valid);
    end
    assign too_many = count >= (EntryCountW + 1)'(MaxRoundEntries);

    always_comb begin
      if (!place_entry_q[position].valid) begin
        entry_error[position] = CfgOk;
      end else if (place_entry_q[position].error != CfgOk) begin
        entry_error[position] = place_entry_q[position].error;
      end else if (place_conflict_q[position]) begin
        entry_error[position] = CfgErrConflict;
      end else if (place_duplicate_q[position]) begin
        entry_error[position] = CfgErrDuplicate;
      end else if (placement) begin
        entry_error[position] = CfgErrPlacement;
      end else if (too_many) begin
        entry_error[position] = CfgErrEntries;
      end else begin
        entry_error[position] = CfgOk;
      end
    end
  end

  // Take the first error in stream order
  always_comb begin
    check_error = place_error_q;
    if (place_error_q == CfgOk && place_base_q) begin
      check_error = (entry_error[0] != CfgOk) ? entry_error[0] : entry_error[1];
    end
  end

  // Place entries, mark merges, count entries
  assign place = fetch_i && place_valid_q && place_base_q && check_error == CfgOk;

  // Route the entries of the word to their slots
  // The two entries of a word never share a slot, so each slot takes its data from one
  // of them, and every table entry of that slot can share it.
  logic   [Slots-1:0] slot_write;
  logic   [Slots-1:0] slot_merge;
  entry_t [Slots-1:0] slot_entry;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      slot_write[slot] = 1'b0;
      slot_merge[slot] = 1'b0;
      slot_entry[slot] = '0;
      for (int unsigned position = 0; position < 2; position++) begin
        if (place_entry_q[position].valid && place_entry_q[position].slot == SlotW'(slot)) begin
          slot_write[slot] = 1'b1;
          slot_merge[slot] = place_beat_q != '0 && place_seen_q[position][place_beat_q-1'b1];
          slot_entry[slot] = '{
              valid: 1'b1,
              offset: place_entry_q[position].offset,
              col: place_entry_q[position].col,
              shift_x: place_entry_q[position].shift_x,
              shift_y: place_entry_q[position].shift_y,
              merge_next: 1'b0
          };
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '0;
    end else if (start_i) begin
      table_q <= '0;
    end else if (place) begin
      for (int unsigned basis = 0; basis < Bases; basis++) begin
        for (int unsigned row = 0; row < Rows; row++) begin
          for (int unsigned beat = 0; beat < MaxBeats; beat++) begin
            for (int unsigned slot = 0; slot < Slots; slot++) begin
              if (basis_e'(basis) == place_basis_q && RowW'(row) == place_row_q) begin
                if (BeatW'(beat) == place_beat_q && slot_write[slot]) begin
                  table_q[basis][row][beat][slot] <= slot_entry[slot];
                end
                if (BeatW'(beat + 1) == place_beat_q && slot_merge[slot]) begin
                  table_q[basis][row][beat][slot].merge_next <= 1'b1;
                end
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_count_q <= '0;
    end else if (start_i) begin
      entry_count_q <= '0;
    end else if (place) begin
      entry_count_q[place_basis_q] <= entry_count_q[place_basis_q]
          + (EntryCountW + 1)'(place_entry_q[0].valid) + (EntryCountW + 1)'(place_entry_q[1].valid);
    end
  end

  assign verdict_valid_o = place_valid_q;
  assign verdict_error_o = check_error;
  assign verdict_last_o = place_last_q;
  assign verdict_index_o = place_index_q;
  assign table_o = table_q;
  assign table_write_o = place;

  `KAO_ASSERT(CountInRangeX, entry_count_q[BasisX] <= (EntryCountW + 1)'(MaxRoundEntries))
  `KAO_ASSERT(CountInRangeZ, entry_count_q[BasisZ] <= (EntryCountW + 1)'(MaxRoundEntries))
  `KAO_ASSERT(PlaceOnlyBase, place |-> place_base_q)
  `KAO_ASSERT(
      PlacedSlotFree,
      place && place_entry_q[0].valid |-> !table_q[place_basis_q][place_row_q][place_beat_q][place_entry_q[0].slot].valid)
  `KAO_ASSERT_NEVER(
      TwoInOneSlot,
      place && place_entry_q[0].valid && place_entry_q[1].valid && place_entry_q[0].slot == place_entry_q[1].slot)
  `KAO_ASSERT(WordsInOrder,
              place_valid_q && check_valid_q |-> check_index_q == place_index_q + 1'b1)

endmodule
