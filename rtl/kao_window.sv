// Window buffers, slide and commit control

`include "kao_assert.svh"

module kao_window
  import kao_pkg::*;
#(
    parameter block_t Block = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Control and configuration
    input logic                        run_i,
    input basis_e                      mem_basis_i,
    input geom_t       [    Bases-1:0] geom_i,
    input base_table_t [    Bases-1:0] table_i,
    input logic        [DeadlineW-1:0] deadline_i,
    input logic        [   BlockW:0]   running_blocks_i,
    input logic                        esc_enable_i,

    // Round arrivals and end of stream
    input logic                            arrive_valid_i,
    input basis_e                          arrive_basis_i,
    input logic   [RoundW-1:0]             arrive_round_i,
    input logic   [ Bases-1:0]             last_valid_i,
    input logic   [ Bases-1:0]             last_empty_i,
    input logic   [ Bases-1:0][RoundW-1:0] last_round_i,
    input logic                            readout_i,

    // FIFO read port
    output logic                fifo_rd_req_o,
    output basis_e              fifo_rd_basis_o,
    output logic   [RoundW-1:0] fifo_rd_round_o,
    input  logic                fifo_rd_gnt_i,
    input  logic   [  DetW-1:0] fifo_rd_data_i,
    input  logic                fifo_rd_err_i,
    output logic   [ Bases-1:0] fifo_free_o,

    // Window hand-over, one per basis of the block
    output logic    [Bases-1:0]                win_valid_o,
    output window_t [Bases-1:0]                win_o,
    input  logic    [Bases-1:0]                win_ready_i,
    output logic    [Bases-1:0][WinRounds-1:0] round_nonzero_o,
    output logic    [Bases-1:0]                deadline_hit_o,

    // Layer syndrome read port
    input  logic              syn_rd_i,
    input  logic              syn_rd_ctx_i,
    input  logic [LayerW-1:0] syn_rd_layer_i,
    output logic [ Lanes-1:0] syn_rd_data_o,

    // Boundary patch and buffer release
    input logic                   patch_valid_i,
    input logic                   patch_ctx_i,
    input logic        [ColW-1:0] patch_col_i,
    input patch_word_t            patch_data_i,
    input logic                   release_valid_i,
    input logic                   release_ctx_i,
    input logic                   release_escalate_i,
    input esc_header_t            release_header_i,
    input logic                   release_debug_i,

    // Escalation records
    output esc_beat_t esc_o,
    input  logic      esc_ready_i,

    // Status
    output logic             latency_valid_o,
    output logic [TimeW-1:0] latency_o,
    output logic             drained_o
);

  localparam int unsigned Buffers = 2;
  localparam int unsigned LoadW = WinRoundW + 1;
  localparam int unsigned TimeSlots = FifoRounds / CommitRounds;
  localparam int unsigned TimeSlotW = $clog2(TimeSlots);
  localparam logic [RoundW-1:0] RoundHalf = RoundW'(1) << (RoundW - 1);
  localparam logic [WindowW-1:0] WindowHalf = WindowW'(1) << (WindowW - 1);

  // Count cycles
  logic [TimeW-1:0] now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + TimeW'(1);
    end
  end

  // Buffer state per basis
  logic [Bases-1:0][Buffers-1:0][WinRounds-1:0][DetW-1:0] buffer_word;
  logic [Bases-1:0][Buffers-1:0][WindowW-1:0] buffer_window;
  logic [Bases-1:0][Buffers-1:0] assigned;
  logic [Bases-1:0][Buffers-1:0][LoadW-1:0] loaded;
  logic [Bases-1:0][Buffers-1:0][RoundW-1:0] next_round;
  logic [Bases-1:0][Buffers-1:0] store_err;
  logic [Bases-1:0] return_pending;
  logic [Bases-1:0] return_buffer;

  // Window state per basis
  logic [Bases-1:0][WindowW-1:0] window_q;
  logic [Bases-1:0] offer_q;
  logic [Bases-1:0] decoding_q;
  logic [Bases-1:0] first_window_q;
  logic [Bases-1:0] final_released_q;
  window_t [Bases-1:0] offer_window_q;

  logic [Bases-1:0] arrived_any_q;
  logic [Bases-1:0][RoundW-1:0] arrived_last_q;
  logic [Bases-1:0][RoundW-1:0] free_round_q;
  logic [Bases-1:0][TimeSlots-1:0][TimeW-1:0] arrival_time_q;
  logic [Bases-1:0] last_ready_q;
  logic [Bases-1:0][TimeW-1:0] last_time_q;

  // Load pipeline, the read in the cycle after the grant and the checked word a cycle later
  logic load_pending_q;
  basis_e load_basis_q;
  logic load_buffer_q;
  logic [WinRoundW-1:0] load_position_q;
  logic load_turn_q;
  logic write_pending_q;
  basis_e write_basis_q;
  logic write_buffer_q;
  logic [WinRoundW-1:0] write_position_q;

  // Patch walk
  logic release_forward;
  logic [Bases-1:0] walk_apply_valid;
  logic [Bases-1:0] walk_target;
  logic [Bases-1:0][Rows-1:0][Lanes-1:0] walk_data;
  logic [Bases-1:0] walk_done;

  // Escalation
  logic [Bases-1:0] esc_pending_q;
  esc_header_t [Bases-1:0] esc_header_q;
  logic [Bases-1:0][WinRoundW:0] esc_rounds_q;
  logic esc_active_q;
  basis_e esc_basis_q;
  logic [WinRoundW-1:0] esc_round_q;

  // Deadline pipeline
  logic [1:0][2:0][DeadlineW-1:0] allowance_table_q;
  logic [Bases-1:0] ahead_debug_q;
  logic [Bases-1:0][TimeW-1:0] reference_q;
  logic [Bases-1:0] reference_ok_q;
  logic [Bases-1:0][DeadlineW-1:0] allowance_q;
  logic [Bases-1:0][WindowW-1:0] reference_window_q;
  logic [Bases-1:0][TimeW-1:0] deadline_q;
  logic [Bases-1:0] deadline_ok_q;
  logic [Bases-1:0][WindowW-1:0] deadline_window_q;
  logic [Bases-1:0] deadline_hit_q;

  // Window bookkeeping per basis
  logic [Bases-1:0] last_known;
  logic [Bases-1:0][WindowW-1:0] last_window;
  logic [Bases-1:0][Buffers-1:0] want_load;
  logic [Bases-1:0][Buffers-1:0][RoundW-1:0] want_round;
  logic [Bases-1:0] basis_want;
  logic [Bases-1:0] basis_buffer;
  logic [Bases-1:0] offer_ready;
  window_t [Bases-1:0] offer_window;
  logic [Bases-1:0] can_free;
  logic [Bases-1:0] handover;
  logic [Bases-1:0] release_basis;
  logic [Bases-1:0] basis_done;

  for (genvar basis = 0; basis < Bases; basis++) begin : g_basis
    logic current_buffer;
    logic [RoundW-1:0] current_first;
    logic [RoundW-1:0] last_offset;
    logic window_exists;
    logic holds_last;
    logic readout_last;
    logic [WinRoundW:0] rounds;
    logic [WindowW-1:0] windows_after;
    logic [1:0] later_windows;
    logic load_into_current;

    assign last_window[basis] = last_round_i[basis][RoundW-1:2];

    // Place window k in buffer k mod 2
    assign current_buffer = window_q[basis][0];
    assign current_first = {window_q[basis], 2'b00};
    assign last_offset = last_round_i[basis] - current_first;
    assign windows_after = last_window[basis] - window_q[basis];
    assign window_exists = !last_valid_i[basis] ||
        (!last_empty_i[basis] && windows_after < WindowHalf);
    assign holds_last = last_known[basis] && last_offset < RoundW'(WinRounds);
    // Apply the final-round column mask to the readout round only
    assign readout_last = holds_last && readout_i && basis_e'(basis) == mem_basis_i;
    assign rounds = holds_last ? (WinRoundW + 1)'(last_offset) + (WinRoundW + 1)'(1)
                               : (WinRoundW + 1)'(WinRounds);
    assign later_windows = !last_known[basis] ? 2'd0
                         : windows_after > WindowW'(2) ? 2'd2 : 2'(windows_after);

    // Find the next round each buffer loads
    for (genvar index = 0; index < Buffers; index++) begin : g_want
      logic [RoundW-1:0] round;
      logic arrived;
      logic in_range;
      logic busy;
      assign round = next_round[basis][index];
      assign arrived = arrived_any_q[basis] && (arrived_last_q[basis] - round) < RoundHalf;
      assign in_range = !last_valid_i[basis] ||
          (!last_empty_i[basis] && (last_round_i[basis] - round) < RoundHalf);
      assign busy = (decoding_q[basis] || offer_q[basis]) && current_buffer == index;
      assign want_round[basis][index] = round;
      assign want_load[basis][index] = assigned[basis][index] && !busy &&
          loaded[basis][index] < LoadW'(WinRounds) && arrived && in_range;
    end

    // Load the older window first
    assign load_into_current   = want_load[basis][current_buffer];
    assign basis_want[basis]   = |want_load[basis];
    assign basis_buffer[basis] = load_into_current ? current_buffer : !current_buffer;

    // Offer once loaded and patched
    logic pending_here;
    assign pending_here =
        (load_pending_q && load_basis_q == basis_e'(basis) && load_buffer_q == current_buffer) ||
        (write_pending_q && write_basis_q == basis_e'(basis) && write_buffer_q == current_buffer);
    // Hold the next offer while the previous buffer waits to return, because a second
    // release of the basis would overwrite the pending return
    assign offer_ready[basis] = !offer_q[basis] && !decoding_q[basis] && window_exists &&
        assigned[basis][current_buffer] && loaded[basis][current_buffer] == rounds &&
        !pending_here && walk_done[basis] && !return_pending[basis];

    always_comb begin
      offer_window[basis] = '0;
      offer_window[basis].index = window_q[basis];
      offer_window[basis].first_round = current_first;
      offer_window[basis].rounds = rounds;
      offer_window[basis].first_window = first_window_q[basis];
      offer_window[basis].final_window = last_known[basis] && windows_after == '0;
      offer_window[basis].has_last_round = readout_last;
      offer_window[basis].last_round = readout_last ? WinRoundW'(last_offset) : '0;
      offer_window[basis].store_err = store_err[basis][current_buffer];
    end

    assign handover[basis] = offer_q[basis] & win_ready_i[basis];
    assign release_basis[basis] = release_valid_i && release_ctx_i == basis[0];
    assign basis_done[basis] = last_valid_i[basis] && (last_empty_i[basis] ||
        final_released_q[basis]);

    // Free a round once every window that holds it has loaded it
    logic [ RoundW-1:0] free_from_current;
    logic [Buffers-1:0] free_ok;
    assign free_from_current = free_round_q[basis] - current_first;
    for (genvar index = 0; index < Buffers; index++) begin : g_free
      logic [RoundW-1:0] position;
      assign position = free_round_q[basis] - {buffer_window[basis][index], 2'b00};
      assign free_ok[index] = assigned[basis][index] && (position >= RoundW'(WinRounds) ||
          position < RoundW'(loaded[basis][index]));
    end
    assign can_free[basis] = arrived_any_q[basis] &&
        (arrived_last_q[basis] - free_round_q[basis]) < RoundHalf && &free_ok &&
        (free_from_current < RoundW'(WinRounds) || free_from_current >= RoundHalf);

    // Advance the window state
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        window_q[basis] <= '0;
        offer_q[basis] <= 1'b0;
        offer_window_q[basis] <= '0;
        decoding_q[basis] <= 1'b0;
        first_window_q[basis] <= 1'b1;
        final_released_q[basis] <= 1'b0;
      end else if (run_i) begin
        window_q[basis] <= '0;
        offer_q[basis] <= 1'b0;
        offer_window_q[basis] <= '0;
        decoding_q[basis] <= 1'b0;
        first_window_q[basis] <= 1'b1;
        final_released_q[basis] <= 1'b0;
      end else begin
        if (offer_ready[basis]) begin
          offer_q[basis] <= 1'b1;
          offer_window_q[basis] <= offer_window[basis];
        end else if (handover[basis]) begin
          offer_q[basis] <= 1'b0;
          decoding_q[basis] <= 1'b1;
          first_window_q[basis] <= 1'b0;
        end
        if (release_basis[basis]) begin
          decoding_q[basis] <= 1'b0;
          window_q[basis]   <= window_q[basis] + WindowW'(1);
          if (last_known[basis] && windows_after == '0) begin
            final_released_q[basis] <= 1'b1;
          end
        end
      end
    end

    // Track arrivals, the last-round time and freeing
    logic last_arrived;
    logic last_time_load;
    assign last_arrived = last_known[basis] && ((arrived_any_q[basis] &&
        arrived_last_q[basis] == last_round_i[basis]) || (arrive_valid_i &&
        arrive_basis_i == basis_e'(basis) && arrive_round_i == last_round_i[basis]));
    assign last_time_load = !run_i && last_arrived && !last_ready_q[basis];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        arrived_any_q[basis] <= 1'b0;
        arrived_last_q[basis] <= '0;
        free_round_q[basis] <= '0;
        arrival_time_q[basis] <= '0;
        last_ready_q[basis] <= 1'b0;
        last_time_q[basis] <= '0;
      end else if (run_i) begin
        arrived_any_q[basis]  <= 1'b0;
        arrived_last_q[basis] <= '0;
        free_round_q[basis]   <= '0;
        last_ready_q[basis]   <= 1'b0;
      end else begin
        if (arrive_valid_i && arrive_basis_i == basis_e'(basis)) begin
          arrived_any_q[basis]  <= 1'b1;
          arrived_last_q[basis] <= arrive_round_i;
          if (arrive_round_i[1:0] == 2'd3) begin
            arrival_time_q[basis][arrive_round_i[2+:TimeSlotW]] <= now_q;
          end
        end
        if (last_time_load) begin
          last_ready_q[basis] <= 1'b1;
          last_time_q[basis]  <= now_q;
        end
        if (can_free[basis]) begin
          free_round_q[basis] <= free_round_q[basis] + RoundW'(1);
        end
      end
    end

    assign fifo_free_o[basis] = can_free[basis];

    // Latch the arrival time of round 4k + 7 of the current window
    // The time is copied out of the slot ring when the window becomes current,
    // because a ring slot is reused once 64 more rounds have arrived.
    logic [WindowW-1:0] next_window;
    logic [RoundW-1:0] next_end_round;
    logic [TimeSlotW-1:0] next_end_slot;
    logic next_end_arrived;
    logic [TimeW-1:0] end_time_q;
    logic end_ok_q;
    assign next_window = window_q[basis] + WindowW'(1);
    assign next_end_round = {next_window, 2'b00} + RoundW'(WinRounds - 1);
    assign next_end_slot = next_window[TimeSlotW-1:0] + TimeSlotW'(1);
    assign next_end_arrived = arrived_any_q[basis] &&
        (arrived_last_q[basis] - next_end_round) < RoundHalf;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        end_time_q <= '0;
        end_ok_q   <= 1'b0;
      end else if (run_i) begin
        end_ok_q <= 1'b0;
      end else if (arrive_valid_i && arrive_basis_i == basis_e'(basis) && arrive_round_i ==
                   (release_basis[basis] ? next_end_round : current_first + RoundW'(WinRounds - 1)))
      begin
        end_time_q <= now_q;
        end_ok_q   <= 1'b1;
      end else if (release_basis[basis]) begin
        end_time_q <= arrival_time_q[basis][next_end_slot];
        end_ok_q   <= next_end_arrived;
      end
    end

    // Compute the deadline in three register stages
    // The allowance is registered apart from the reference, so the reference
    // add does not follow the allowance select in one cycle.
    logic [TimeW-1:0] overdue;
    assign overdue = now_q - deadline_q[basis];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reference_q[basis] <= '0;
        reference_ok_q[basis] <= 1'b0;
        allowance_q[basis] <= '0;
        reference_window_q[basis] <= '0;
        deadline_q[basis] <= '0;
        deadline_ok_q[basis] <= 1'b0;
        deadline_window_q[basis] <= '0;
        deadline_hit_q[basis] <= 1'b0;
      end else begin
        // Take now_q in the cycle that stores the last-round time, because last_time_q
        // still holds the time of the previous run and a release can follow at once
        if (holds_last && last_time_load) begin
          reference_q[basis] <= now_q;
          reference_ok_q[basis] <= 1'b1;
        end else if (holds_last) begin
          reference_q[basis] <= last_time_q[basis];
          reference_ok_q[basis] <= last_ready_q[basis];
        end else begin
          reference_q[basis] <= end_time_q;
          reference_ok_q[basis] <= end_ok_q;
        end
        allowance_q[basis] <= allowance_table_q[ahead_debug_q[basis]][later_windows];
        reference_window_q[basis] <= window_q[basis];

        deadline_q[basis] <= reference_q[basis] + TimeW'(allowance_q[basis]);
        deadline_ok_q[basis] <= reference_ok_q[basis] && !run_i;
        deadline_window_q[basis] <= reference_window_q[basis];

        deadline_hit_q[basis] <= decoding_q[basis] && !release_basis[basis] && !run_i &&
            deadline_ok_q[basis] && deadline_window_q[basis] == window_q[basis] &&
            overdue < (TimeW'(1) << (TimeW - 1));
      end
    end

    assign win_valid_o[basis] = offer_q[basis];
    // Offer the live descriptor
    // Fields depending on L cannot change during an offer, because a window
    // holding the readout round is offered only after that round has loaded.
    assign win_o[basis] = offer_window[basis];
    assign deadline_hit_o[basis] = deadline_hit_q[basis];

    // Flag nonzero rounds of the offered or decoding window
    for (genvar position = 0; position < WinRounds; position++) begin : g_nonzero
      logic [DetW-1:0] word;
      assign word = buffer_word[basis][current_buffer][position];
      assign round_nonzero_o[basis][position] = (|word) &&
          position < int'(offer_window_q[basis].rounds) && (offer_q[basis] || decoding_q[basis]);
    end

    // Sum the patched rounds 0 to 3 of each row for the residual forward
    // Layers outside the iteration order are left out here, although the
    // ingress already clears their detectors.
    logic [Rows-1:0] row_active;
    logic [Rows-1:0] round0_layer;
    logic [Rows-1:0][Lanes-1:0] syndrome_sum;
    for (genvar row = 0; row < Rows; row++) begin : g_sum
      logic [Lanes-1:0] round0_word;
      logic [Lanes-1:0] late_word;
      assign row_active[row] = geom_i[basis].row_beats[row] != '0;
      assign round0_layer[row] = row_active[row] && (!offer_window_q[basis].first_window ||
          (basis_e'(basis) == mem_basis_i && geom_i[basis].first_row_mask[row]));
      assign round0_word = buffer_word[basis][current_buffer][0][row*Lanes+:Lanes];
      assign late_word = buffer_word[basis][current_buffer][1][row*Lanes+:Lanes] ^
          buffer_word[basis][current_buffer][2][row*Lanes+:Lanes] ^
          buffer_word[basis][current_buffer][3][row*Lanes+:Lanes];
      assign syndrome_sum[row] = row_active[row] ?
          ((round0_layer[row] ? round0_word : '0) ^ late_word) & geom_i[basis].lane_mask : '0;
    end

    // Walk the base entries into the buffer of the next window
    kao_window_patch u_patch (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .run_i           (run_i),
        .z_i             (geom_i[basis].z),
        .m_i             (geom_i[basis].m),
        .lane_col_i      (geom_i[basis].lane_col),
        .table_i         (table_i[basis]),
        .hard_valid_i    (patch_valid_i && patch_ctx_i == basis[0]),
        .hard_col_i      (patch_col_i),
        .hard_data_i     (patch_data_i),
        .start_i         (release_basis[basis]),
        .start_target_i  (!current_buffer),
        .start_forward_i (release_forward),
        .start_round0_i  (round0_layer),
        .start_syndrome_i(syndrome_sum),
        .assigned_i      (assigned[basis]),
        .apply_valid_o   (walk_apply_valid[basis]),
        .apply_target_o  (walk_target[basis]),
        .apply_data_o    (walk_data[basis]),
        .done_o          (walk_done[basis])
    );

    // Load, patch and return buffers
    logic return_enable;
    assign return_enable = !esc_pending_q[basis] && !(esc_active_q && esc_basis_q == basis_e'(basis));

    kao_window_store u_store (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .run_i           (run_i),
        .grant_i         (fifo_rd_gnt_i && fifo_rd_basis_o == basis_e'(basis)),
        .grant_buffer_i  (basis_buffer[basis]),
        .write_i         (write_pending_q && write_basis_q == basis_e'(basis)),
        .write_buffer_i  (write_buffer_q),
        .write_position_i(write_position_q),
        .write_data_i    (fifo_rd_data_i),
        .write_err_i     (fifo_rd_err_i),
        .apply_valid_i   (walk_apply_valid[basis]),
        .apply_target_i  (walk_target[basis]),
        .apply_data_i    (walk_data[basis]),
        .release_i       (release_basis[basis]),
        .release_buffer_i(current_buffer),
        .return_enable_i (return_enable),
        .busy_i          (decoding_q[basis] || offer_q[basis]),
        .busy_buffer_i   (current_buffer),
        .window_o        (buffer_window[basis]),
        .assigned_o      (assigned[basis]),
        .loaded_o        (loaded[basis]),
        .next_round_o    (next_round[basis]),
        .store_err_o     (store_err[basis]),
        .return_pending_o(return_pending[basis]),
        .return_buffer_o (return_buffer[basis]),
        .word_o          (buffer_word[basis])
    );

    // Check the window sequence
    `KAO_ASSERT_NEVER(ReleaseWithoutWindow, release_basis[basis] && !decoding_q[basis])
    `KAO_ASSERT(OfferStable,
                offer_q[basis] && !win_ready_i[basis] |=>
        offer_q[basis] && win_o[basis].index == offer_window_q[basis].index &&
        win_o[basis].rounds == offer_window_q[basis].rounds &&
        win_o[basis].final_window == offer_window_q[basis].final_window)
    `KAO_ASSERT(OfferInOrder,
                offer_q[basis] |->
        offer_window_q[basis].index == window_q[basis] &&
        buffer_window[basis][current_buffer] == window_q[basis])
    `KAO_ASSERT_NEVER(FreeAhead, can_free[basis] && !arrived_any_q[basis])

    // Check the buffer invariants that the ownership proof uses
    logic [WindowW-1:0] other_window;
    logic [ RoundW-1:0] free_limit;
    logic [ RoundW-1:0] return_limit;
    logic [ RoundW-1:0] free_behind;
    assign other_window = return_pending[basis] ? window_q[basis] - WindowW'(1)
                                                : window_q[basis] + WindowW'(1);
    assign free_limit = current_first + RoundW'(WinRounds);
    assign return_limit = {window_q[basis] + WindowW'(1), 2'b00};
    assign free_behind = arrived_last_q[basis] - free_round_q[basis] + RoundW'(1);

    `KAO_ASSERT_NEVER(OfferWhileDecoding, offer_q[basis] && decoding_q[basis])
    `KAO_ASSERT(CurrentBufferWindow, buffer_window[basis][current_buffer] == window_q[basis])
    `KAO_ASSERT(OtherBufferWindow, buffer_window[basis][!current_buffer] == other_window)
    `KAO_ASSERT(WalkIntoNextWindow,
                !walk_done[basis] |->
        walk_target[basis] == current_buffer && !offer_q[basis] && !decoding_q[basis])
    `KAO_ASSERT(ReturnOfOtherBuffer,
                return_pending[basis] |->
        return_buffer[basis] != current_buffer && !offer_q[basis] && !decoding_q[basis])
    `KAO_ASSERT(FreeInsideWindow, free_limit - free_round_q[basis] < RoundHalf)
    `KAO_ASSERT(FreeBeforeReturn,
                return_pending[basis] |-> return_limit - free_round_q[basis] < RoundHalf)
    `KAO_ASSERT(FreeNothingBeforeArrival, !arrived_any_q[basis] |-> free_round_q[basis] == '0)
    `KAO_ASSERT(FreeBehindArrival, arrived_any_q[basis] |-> free_behind <= RoundW'(FifoRounds))
    `KAO_ASSERT(OfferedWindowLoaded,
                offer_q[basis] || decoding_q[basis] |-> loaded[basis][current_buffer] != '0)
    `KAO_ASSERT(
        FreeNearWindow,
        free_round_q[basis] + RoundW'(FifoRounds + CommitRounds) - current_first < RoundHalf)
    `KAO_ASSERT(FreeCompareBelowHalf,
                arrived_any_q[basis] |-> arrived_last_q[basis] - free_round_q[basis] != RoundHalf)
    for (genvar index = 0; index < Buffers; index++) begin : g_buffer_check
      `KAO_ASSERT(
          AssignedUnlessReturning,
          assigned[basis][index] == !(return_pending[basis] && return_buffer[basis] == index))
      `KAO_ASSERT(FreeBehindLoad, next_round[basis][index] - free_round_q[basis] < RoundHalf)
      `KAO_ASSERT(LoadedArrived,
                  loaded[basis][index] != '0 |->
          arrived_any_q[basis] && free_behind + free_round_q[basis] - next_round[basis][index]
          < RoundHalf)
    end
  end

  assign last_known = last_valid_i & ~last_empty_i;

  // Forward the residual of an unconverged window that has a successor
  assign release_forward = release_header_i.flags.unconverged &&
      !release_header_i.flags.final_window;

  // Keep the DEBUG sample of the window ahead in each basis
  // It loads on the release edge, with the window index, so the allowance that
  // it selects always meets the reference of the same window.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_debug_q <= '0;
    end else if (run_i) begin
      ahead_debug_q <= '0;
    end else if (release_valid_i) begin
      ahead_debug_q[release_ctx_i] <= release_debug_i;
    end
  end

  for (genvar basis = 0; basis < Bases; basis++) begin : g_ahead_check
    `KAO_ASSERT(AheadDebugFirst, offer_q[basis] && first_window_q[basis] |-> !ahead_debug_q[basis])
  end

  // Charge each running block beyond the first
  // The other blocks' units and commit reads queue ahead of this block's last
  // iteration, final pass and commit read, so the whole budget shrinks with
  // the number of blocks running.
  logic [DeadlineW-1:0] block_share;
  logic [DeadlineW-1:0] budget;
  assign block_share = running_blocks_i > (BlockW + 1)'(1) ?
      DeadlineW'(ShareAllowance) * DeadlineW'(running_blocks_i - (BlockW + 1)'(1)) : '0;
  assign budget = deadline_i > block_share ? deadline_i - block_share : '0;

  // Tabulate the allowance for zero, one and two later windows
  // Each later window takes a quarter of the deadline and the forward allowance,
  // and after a debug window ahead the record allowance too. The result is
  // clipped at zero. The table is registered apart, because DEADLINE changes
  // only by a register write and the running block count only at a RUN or at
  // the end of a drain.
  logic [1:0][DeadlineW-1:0] share;
  logic [1:0][  DeadlineW:0] share_two;
  assign share[0] = (deadline_i >> 2) + DeadlineW'(ForwardAllowance);
  assign share[1] = (deadline_i >> 2) + DeadlineW'(ForwardAllowance + RecordAllowance);
  assign share_two[0] = {share[0], 1'b0};
  assign share_two[1] = {share[1], 1'b0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allowance_table_q <= '0;
    end else begin
      for (int debug = 0; debug < 2; debug++) begin
        allowance_table_q[debug][0] <= budget;
        allowance_table_q[debug][1] <= budget > share[debug] ? budget - share[debug] : '0;
        allowance_table_q[debug][2] <= (DeadlineW + 1)'(budget) > share_two[debug] ?
            budget - share_two[debug][DeadlineW-1:0] : '0;
      end
    end
  end

  // Share the FIFO read port between the bases
  logic load_basis;
  assign load_basis = basis_want[BasisZ] && (!basis_want[BasisX] || load_turn_q);
  assign fifo_rd_req_o = |basis_want;
  assign fifo_rd_basis_o = basis_e'(load_basis);
  assign fifo_rd_round_o = want_round[load_basis][basis_buffer[load_basis]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_pending_q <= 1'b0;
      load_basis_q <= BasisX;
      load_buffer_q <= 1'b0;
      load_position_q <= '0;
      load_turn_q <= 1'b0;
      write_pending_q <= 1'b0;
      write_basis_q <= BasisX;
      write_buffer_q <= 1'b0;
      write_position_q <= '0;
    end else begin
      load_pending_q <= fifo_rd_gnt_i && !run_i;
      if (fifo_rd_gnt_i) begin
        load_basis_q <= fifo_rd_basis_o;
        load_buffer_q <= basis_buffer[load_basis];
        load_position_q <= WinRoundW'(loaded[load_basis][basis_buffer[load_basis]]);
        load_turn_q <= !load_basis;
      end
      write_pending_q <= load_pending_q && !run_i;
      if (load_pending_q) begin
        write_basis_q <= load_basis_q;
        write_buffer_q <= load_buffer_q;
        write_position_q <= load_position_q;
      end
    end
  end

  // Push escalation records, one basis at a time
  // An armed record holds its first beat until kao_dma grants the block, and
  // the grant then stays up for the whole record.
  logic esc_start;
  logic esc_beat;
  basis_e esc_next;
  logic [DetW-1:0] esc_word;
  logic esc_buffer;
  assign esc_next   = esc_pending_q[BasisX] ? BasisX : BasisZ;
  assign esc_start  = !esc_active_q && esc_pending_q != '0;
  assign esc_beat   = esc_active_q && (esc_round_q != '0 || esc_ready_i);
  assign esc_buffer = return_buffer[esc_basis_q];
  assign esc_word   = buffer_word[esc_basis_q][esc_buffer][esc_round_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      esc_pending_q <= '0;
      esc_header_q  <= '0;
      esc_rounds_q  <= '0;
      esc_active_q  <= 1'b0;
      esc_basis_q   <= BasisX;
      esc_round_q   <= '0;
    end else if (run_i) begin
      esc_pending_q <= '0;
      esc_active_q  <= 1'b0;
    end else begin
      for (int unsigned basis = 0; basis < Bases; basis++) begin
        if (release_basis[basis] && release_escalate_i && esc_enable_i) begin
          esc_pending_q[basis] <= 1'b1;
          esc_header_q[basis]  <= release_header_i;
          esc_rounds_q[basis]  <= offer_window_q[basis].rounds;
        end
      end
      if (esc_start) begin
        esc_active_q <= 1'b1;
        esc_basis_q <= esc_next;
        esc_round_q <= '0;
        esc_pending_q[esc_next] <= 1'b0;
      end else if (esc_beat) begin
        esc_round_q <= esc_round_q + WinRoundW'(1);
        if (esc_round_q == WinRoundW'(WinRounds - 1)) begin
          esc_active_q <= 1'b0;
        end
      end
    end
  end

  // Send the released window rounds, zero past its last round
  always_comb begin
    esc_o = '0;
    esc_o.valid = esc_beat;
    esc_o.first = esc_beat && esc_round_q == '0;
    esc_o.last = esc_beat && esc_round_q == WinRoundW'(WinRounds - 1);
    esc_o.header = esc_header_q[esc_basis_q];
    esc_o.header.block = BlockFieldW'(Block);
    if (esc_beat && (WinRoundW + 1)'(esc_round_q) < esc_rounds_q[esc_basis_q]) begin
      esc_o.data = esc_word;
    end
  end

  // Read the syndrome of the decoding window
  // The word address is registered and the word is picked from the buffers in the
  // next cycle. This keeps the wide select off the address path from the beat
  // register of kao_sched. The word is the one present at the read, because the
  // decoding buffer is never written.
  localparam int unsigned ReadWords = Bases * Buffers * WinRounds * Rows;
  localparam int unsigned ReadWordW = $clog2(ReadWords);

  logic [ReadWordW-1:0] read_index;
  logic [ReadWordW-1:0] read_index_q;
  logic read_valid_q;
  logic [Lanes-1:0] read_data;
  logic [Lanes-1:0] read_hold_q;

  assign read_index = {
    syn_rd_ctx_i, window_q[syn_rd_ctx_i][0], syn_rd_layer_i[WinRoundW-1:0], syn_rd_layer_i[LayerW-1]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_index_q <= '0;
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= syn_rd_i;
      if (syn_rd_i) begin
        read_index_q <= read_index;
      end
    end
  end

  // Pick the addressed row word
  always_comb begin
    read_data = '0;
    for (int unsigned basis = 0; basis < Bases; basis++) begin
      for (int unsigned buffer = 0; buffer < Buffers; buffer++) begin
        for (int unsigned round = 0; round < WinRounds; round++) begin
          for (int unsigned row = 0; row < Rows; row++) begin
            logic [ReadWordW-1:0] word;
            word = ReadWordW'(((basis * Buffers + buffer) * WinRounds + round) * Rows + row);
            read_data |= {Lanes{read_index_q == word}} &
                buffer_word[basis][buffer][round][row*Lanes+:Lanes];
          end
        end
      end
    end
  end

  // Hold the word until the next read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_hold_q <= '0;
    end else if (read_valid_q) begin
      read_hold_q <= read_data;
    end
  end

  assign syn_rd_data_o = read_valid_q ? read_data : read_hold_q;

  // Report the latency of the released window
  logic latency_valid_q;
  logic [TimeW-1:0] latency_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latency_valid_q <= 1'b0;
      latency_q <= '0;
    end else begin
      latency_valid_q <= release_valid_i && !run_i;
      if (release_valid_i) begin
        latency_q <= now_q - reference_q[release_ctx_i];
      end
    end
  end

  `KAO_ASSERT(LatencyReferenceValid, release_valid_i && !run_i |-> reference_ok_q[release_ctx_i])

  assign latency_valid_o = latency_valid_q;
  assign latency_o = latency_q;
  assign drained_o = &basis_done && !esc_active_q && esc_pending_q == '0 && return_pending == '0;

  `KAO_ASSERT_NEVER(SyndromeReadIdle,
                    syn_rd_i && !decoding_q[syn_rd_ctx_i] && !handover[syn_rd_ctx_i])
`ifndef KAO_ASSERTIONS_OFF
  // Check that the word picked after the read is the word present at the read
  logic [Lanes-1:0] read_expected_q;
  logic [DetW-1:0] read_word;
  logic read_buffer;
  assign read_buffer = window_q[syn_rd_ctx_i][0];
  assign read_word   = buffer_word[syn_rd_ctx_i][read_buffer][syn_rd_layer_i[WinRoundW-1:0]];

  always_ff @(posedge clk_i) begin
    if (syn_rd_i) begin
      read_expected_q <= read_word[syn_rd_layer_i[LayerW-1]*Lanes+:Lanes];
    end
  end

  `KAO_ASSERT(SyndromeReadStable, read_valid_q |-> read_data == read_expected_q)
`endif
  `KAO_ASSERT(EscalationConsecutive, esc_o.valid && !esc_o.last |=> esc_o.valid && !esc_o.first)
  `KAO_ASSERT(EscalationHeader, esc_o.valid |-> esc_o.header.basis == esc_basis_q)
  `KAO_ASSERT(EscalationGrantHeld, esc_o.valid && !esc_o.last |=> esc_ready_i)
`ifndef KAO_ASSERTIONS_OFF
  // Count loads per FIFO round
  logic [Bases-1:0][FifoRounds-1:0][1:0] load_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_count_q <= '0;
    end else if (run_i) begin
      load_count_q <= '0;
    end else begin
      for (int unsigned basis = 0; basis < Bases; basis++) begin
        if (fifo_free_o[basis]) begin
          load_count_q[basis][free_round_q[basis][FifoAddrW-1:0]] <= '0;
        end
      end
      if (fifo_rd_gnt_i) begin
        load_count_q[fifo_rd_basis_o][fifo_rd_round_o[FifoAddrW-1:0]] <=
            load_count_q[fifo_rd_basis_o][fifo_rd_round_o[FifoAddrW-1:0]] + 2'd1;
      end
    end
  end

  `KAO_ASSERT(
      LoadAtMostTwice,
      fifo_rd_gnt_i |-> load_count_q[fifo_rd_basis_o][fifo_rd_round_o[FifoAddrW-1:0]] < 2'd2)
  for (genvar basis = 0; basis < Bases; basis++) begin : g_free_check
    `KAO_ASSERT(
        FreeAfterLoad,
        fifo_free_o[basis] |-> load_count_q[basis][free_round_q[basis][FifoAddrW-1:0]] != '0)
  end
`endif

  `KAO_ASSERT_INIT(TimeSlotsCoverFifo, TimeSlots * CommitRounds >= FifoRounds)

endmodule
