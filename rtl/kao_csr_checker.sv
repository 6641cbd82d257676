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

    // Base table
    output base_table_t [Bases-1:0] table_o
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

  logic [Bases-1:0][EntryCountW:0] entry_count_q;
  base_table_t [Bases-1:0] table_q;

  entry_t [MaxBeats-1:0][Slots-1:0] row_table;
  cfg_err_e [1:0] entry_error;
  logic [1:0][MaxBeats-1:0] pair_seen;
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
  assign row_table = table_q[check_basis_q][check_row_q];

  for (genvar position = 0; position < 2; position++) begin : g_check
    img_entry_t candidate;
    logic conflict;
    logic duplicate;
    logic placement;
    logic too_many;
    logic [EntryCountW:0] count;

    assign candidate = check_entry_q[position];

    // Compare offset and column in every beat of this slot
    for (genvar beat = 0; beat < MaxBeats; beat++) begin : g_beat
      assign pair_seen[position][beat] = row_table[beat][candidate.slot].valid
          && row_table[beat][candidate.slot].offset == candidate.offset
          && row_table[beat][candidate.slot].col == candidate.col;
    end

    // Compare every field against every earlier entry of the row
    always_comb begin
      duplicate = 1'b0;
      for (int unsigned beat = 0; beat < MaxBeats; beat++) begin
        for (int unsigned slot = 0; slot < Slots; slot++) begin
          if (row_table[beat][slot].valid && row_table[beat][slot].offset == candidate.offset
              && row_table[beat][slot].col == candidate.col
              && row_table[beat][slot].shift_x == candidate.shift_x
              && row_table[beat][slot].shift_y == candidate.shift_y) begin
            duplicate = 1'b1;
          end
        end
      end
    end

    // Repeats of a column must sit in consecutive beats of one slot
    always_comb begin
      placement = 1'b0;
      for (int unsigned beat = 0; beat + 2 < MaxBeats; beat++) begin
        if (BeatW'(beat + 2) <= check_beat_q && pair_seen[position][beat]) begin
          placement = 1'b1;
        end
      end
      if (check_beat_q != '0 && pair_seen[position][check_beat_q-1'b1]) begin
        placement = 1'b0;
      end
    end

    if (position == 0) begin : g_low
      assign conflict = row_table[check_beat_q][candidate.slot].valid;
      assign count = entry_count_q[check_basis_q];
    end else begin : g_high
      assign conflict = row_table[check_beat_q][candidate.slot].valid
          || (check_entry_q[0].valid && check_entry_q[0].slot == candidate.slot);
      assign count = entry_count_q[check_basis_q] + (EntryCountW + 1)'(check_entry_q[0].valid);
    end
    assign too_many = count >= (EntryCountW + 1)'(MaxRoundEntries);

    // Rank the checks of one entry
    always_comb begin
      if (!candidate.valid) begin
        entry_error[position] = CfgOk;
      end else if (candidate.error != CfgOk) begin
        entry_error[position] = candidate.error;
      end else if (conflict) begin
        entry_error[position] = CfgErrConflict;
      end else if (duplicate) begin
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
    check_error = check_error_q;
    if (check_error_q == CfgOk && check_base_q) begin
      check_error = (entry_error[0] != CfgOk) ? entry_error[0] : entry_error[1];
    end
  end

  // Place entries, mark merges, count entries
  assign place = fetch_i && check_valid_q && check_base_q && check_error == CfgOk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '0;
      entry_count_q <= '0;
    end else if (start_i) begin
      table_q <= '0;
      entry_count_q <= '0;
    end else if (place) begin
      for (int unsigned position = 0; position < 2; position++) begin
        if (check_entry_q[position].valid) begin
          table_q[check_basis_q][check_row_q][check_beat_q][check_entry_q[position].slot] <= '{
              valid: 1'b1,
              offset: check_entry_q[position].offset,
              col: check_entry_q[position].col,
              shift_x: check_entry_q[position].shift_x,
              shift_y: check_entry_q[position].shift_y,
              merge_next: 1'b0
          };
          if (check_beat_q != '0 && pair_seen[position][check_beat_q-1'b1]) begin
            table_q[check_basis_q][check_row_q][check_beat_q-1'b1][check_entry_q[position].slot]
                .merge_next <= 1'b1;
          end
        end
      end
      entry_count_q[check_basis_q] <= entry_count_q[check_basis_q]
          + (EntryCountW + 1)'(check_entry_q[0].valid) + (EntryCountW + 1)'(check_entry_q[1].valid);
    end
  end

  assign verdict_valid_o = check_valid_q;
  assign verdict_error_o = check_error;
  assign verdict_last_o = check_last_q;
  assign verdict_index_o = check_index_q;
  assign table_o = table_q;

  `KAO_ASSERT(CountInRangeX, entry_count_q[BasisX] <= (EntryCountW + 1)'(MaxRoundEntries))
  `KAO_ASSERT(CountInRangeZ, entry_count_q[BasisZ] <= (EntryCountW + 1)'(MaxRoundEntries))
  `KAO_ASSERT(PlaceOnlyBase, place |-> check_base_q)
  `KAO_ASSERT(
      PlacedSlotsFree,
      place && check_entry_q[0].valid |-> !row_table[check_beat_q][check_entry_q[0].slot].valid)
  `KAO_ASSERT_NEVER(
      TwoInOneSlot,
      place && check_entry_q[0].valid && check_entry_q[1].valid && check_entry_q[0].slot == check_entry_q[1].slot)

endmodule
