// Window boundary patch and residual forward walk

`include "kao_assert.svh"

module kao_window_patch
  import kao_pkg::*;
#(
    localparam int unsigned Buffers = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Control and configuration
    input logic                               run_i,
    input logic        [   ZW-1:0]            z_i,
    input logic        [   ZW-1:0]            m_i,
    input logic        [Lanes-1:0][LaneW-1:0] lane_col_i,
    input base_table_t                        table_i,

    // Committed words of the released window
    input logic                   hard_valid_i,
    input logic        [ColW-1:0] hard_col_i,
    input patch_word_t            hard_data_i,

    // Walk start at release, into the buffer of the next window
    input logic                          start_i,
    input logic                          start_target_i,
    input logic                          start_forward_i,
    input logic [   Rows-1:0]            start_round0_i,
    input logic [   Rows-1:0][Lanes-1:0] start_syndrome_i,
    input logic [Buffers-1:0]            assigned_i,

    // Patch word for the target buffer
    output logic                       apply_valid_o,
    output logic                       apply_target_o,
    output logic [Rows-1:0][Lanes-1:0] apply_data_o,
    output logic                       done_o
);

  localparam int unsigned Entries = Rows * MaxBeats * Slots;
  localparam int unsigned EntryW = $clog2(Entries);

  patch_word_t [Cols-1:0] hard_q;
  logic [Entries-1:0] mask_q;
  logic target_q;
  logic forward_q;
  logic [Rows-1:0] round0_q;
  logic [Rows-1:0][Lanes-1:0] syndrome_q;
  logic syndrome_pending_q;
  logic select_valid_q;
  logic shift_valid_q;
  logic apply_valid_q;

  // Mark the valid and the offset-1 entries
  logic [Entries-1:0] valid_mask;
  logic [Entries-1:0] offset_mask;

  for (genvar entry = 0; entry < Entries; entry++) begin : g_offset
    assign valid_mask[entry] =
        table_i[entry/(MaxBeats*Slots)][(entry/Slots)%MaxBeats][entry%Slots].valid;
    assign offset_mask[entry] = valid_mask[entry] &&
        table_i[entry/(MaxBeats*Slots)][(entry/Slots)%MaxBeats][entry%Slots].offset;
  end

  // Pick the lowest pending entry
  logic [EntryW-1:0] pick;

  always_comb begin
    pick = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (mask_q[entry]) begin
        pick = EntryW'(entry);
      end
    end
  end

  logic pick_row;
  logic [BeatW-1:0] pick_beat;
  logic [SlotW-1:0] pick_slot;
  logic pick_offset;
  logic [ColW-1:0] pick_col;
  logic [LaneW-1:0] pick_shift_x;
  logic [LaneW-1:0] pick_shift_y;
  logic go;
  logic syndrome_now;
  logic busy;

  assign pick_row = pick[EntryW-1];
  assign pick_beat = pick[SlotW+:BeatW];
  assign pick_slot = pick[SlotW-1:0];
  assign pick_offset = table_i[pick_row][pick_beat][pick_slot].offset;
  assign pick_col = table_i[pick_row][pick_beat][pick_slot].col;
  assign pick_shift_x = table_i[pick_row][pick_beat][pick_slot].shift_x;
  assign pick_shift_y = table_i[pick_row][pick_beat][pick_slot].shift_y;
  assign go = mask_q != '0 && assigned_i[target_q];
  assign busy = mask_q != '0 || syndrome_pending_q || select_valid_q || shift_valid_q ||
      apply_valid_q;

  // Slip the syndrome sum into a free apply slot
  assign syndrome_now = syndrome_pending_q && !shift_valid_q && assigned_i[target_q];

  // Shift by y, then by x
  logic [ColW-1:0] select_col_q;
  logic select_late_q;
  logic select_full_q;
  logic [LaneW-1:0] select_shift_x_q;
  logic [LaneW-1:0] select_shift_y_q;
  logic select_row_q;
  logic [Lanes-1:0] select_data;
  logic [Lanes-1:0] shift_y_data;
  logic [Lanes-1:0] shift_y_q;
  logic [LaneW-1:0] shift_x_amount_q;
  logic shift_row_q;
  logic [Lanes-1:0] shift_x_data;
  logic [Rows-1:0][Lanes-1:0] apply_data_q;

  assign select_data = select_late_q ? hard_q[select_col_q].late :
      select_full_q ? hard_q[select_col_q].full : hard_q[select_col_q].boundary;

  kao_shift #(
      .ElemWidth(1),
      .Lanes    (Lanes)
  ) u_shift_y (
      .data_i    (select_data),
      .axis_i    (1'b0),
      .amount_i  (select_shift_y_q),
      .z_i       (z_i),
      .m_i       (m_i),
      .lane_col_i(lane_col_i),
      .data_o    (shift_y_data)
  );

  kao_shift #(
      .ElemWidth(1),
      .Lanes    (Lanes)
  ) u_shift_x (
      .data_i    (shift_y_q),
      .axis_i    (1'b1),
      .amount_i  (shift_x_amount_q),
      .z_i       (z_i),
      .m_i       (m_i),
      .lane_col_i(lane_col_i),
      .data_o    (shift_x_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hard_q <= '0;
      mask_q <= '0;
      target_q <= 1'b0;
      forward_q <= 1'b0;
      round0_q <= '0;
      syndrome_q <= '0;
      syndrome_pending_q <= 1'b0;
      select_valid_q <= 1'b0;
      shift_valid_q <= 1'b0;
      apply_valid_q <= 1'b0;
      select_col_q <= '0;
      select_late_q <= 1'b0;
      select_full_q <= 1'b0;
      select_shift_x_q <= '0;
      select_shift_y_q <= '0;
      select_row_q <= 1'b0;
      shift_y_q <= '0;
      shift_x_amount_q <= '0;
      shift_row_q <= 1'b0;
      apply_data_q <= '0;
    end else if (run_i) begin
      mask_q <= '0;
      syndrome_pending_q <= 1'b0;
      select_valid_q <= 1'b0;
      shift_valid_q <= 1'b0;
      apply_valid_q <= 1'b0;
    end else begin
      // Keep the committed words
      if (hard_valid_i) begin
        hard_q[hard_col_i] <= hard_data_i;
      end

      // Start the walk at release
      // A forwarding window walks every valid entry and adds its syndrome sum,
      // otherwise only the offset-1 entries are walked.
      if (start_i) begin
        mask_q <= start_forward_i ? valid_mask : offset_mask;
        target_q <= start_target_i;
        forward_q <= start_forward_i;
        round0_q <= start_round0_i;
        syndrome_q <= start_syndrome_i;
        syndrome_pending_q <= start_forward_i;
      end else begin
        if (go) begin
          mask_q[pick] <= 1'b0;
        end
        if (syndrome_now) begin
          syndrome_pending_q <= 1'b0;
        end
      end

      // Select the operand word
      // A forwarding walk takes rounds 0 to 3, or rounds 1 to 3 for an offset-0
      // entry of a row without a round-0 layer. The patch alone takes round 3.
      select_valid_q <= go;
      if (go) begin
        select_col_q <= pick_col;
        select_late_q <= forward_q && !pick_offset && !round0_q[pick_row];
        select_full_q <= forward_q && (pick_offset || round0_q[pick_row]);
        select_shift_x_q <= pick_shift_x;
        select_shift_y_q <= pick_shift_y;
        select_row_q <= pick_row;
      end

      // Shift y
      shift_valid_q <= select_valid_q;
      if (select_valid_q) begin
        shift_y_q <= shift_y_data;
        shift_x_amount_q <= select_shift_x_q;
        shift_row_q <= select_row_q;
      end

      // Shift x and place the row
      apply_valid_q <= shift_valid_q || syndrome_now;
      if (shift_valid_q) begin
        for (int unsigned row = 0; row < Rows; row++) begin
          apply_data_q[row] <= shift_row_q == row[0] ? shift_x_data : '0;
        end
      end else if (syndrome_now) begin
        apply_data_q <= syndrome_q;
      end
    end
  end

  assign apply_valid_o = apply_valid_q;
  assign apply_target_o = target_q;
  assign apply_data_o = apply_data_q;
  assign done_o = !busy;

  // Check the walk against its inputs
  `KAO_ASSERT(HardHeldDuringWalk, hard_valid_i |-> done_o)
  `KAO_ASSERT(StartWhenDone, start_i |-> done_o)
  `KAO_ASSERT(ApplyFollowsSelect, apply_valid_q |-> $past(select_valid_q, 2) || $past(syndrome_now))
  `KAO_ASSERT_KNOWN(ApplyValidKnown, apply_valid_q)

endmodule
