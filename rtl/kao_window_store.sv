// Window buffers and their ownership

`include "kao_assert.svh"

module kao_window_store
  import kao_pkg::*;
#(
    localparam int unsigned Buffers = 2,
    localparam int unsigned LoadW   = WinRoundW + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic run_i,

    // FIFO grant and the checked word two cycles later
    input logic                 grant_i,
    input logic                 grant_buffer_i,
    input logic                 write_i,
    input logic                 write_buffer_i,
    input logic [WinRoundW-1:0] write_position_i,
    input logic [     DetW-1:0] write_data_i,
    input logic                 write_err_i,

    // Boundary patch and residual forward
    input logic                       apply_valid_i,
    input logic                       apply_target_i,
    input logic [Rows-1:0][Lanes-1:0] apply_data_i,

    // Release and return
    input logic release_i,
    input logic release_buffer_i,
    input logic return_enable_i,

    // Buffer held by the offered or decoding window
    input logic busy_i,
    input logic busy_buffer_i,

    // Buffer state and patched rounds
    output logic [Buffers-1:0][  WindowW-1:0]           window_o,
    output logic [Buffers-1:0]                          assigned_o,
    output logic [Buffers-1:0][    LoadW-1:0]           loaded_o,
    output logic [Buffers-1:0][   RoundW-1:0]           next_round_o,
    output logic [Buffers-1:0]                          store_err_o,
    output logic                                        return_pending_o,
    output logic                                        return_buffer_o,
    output logic [Buffers-1:0][WinRounds-1:0][DetW-1:0] word_o
);

  logic [Buffers-1:0][WinRounds-1:0][DetW-1:0] buffer_q;
  logic [Buffers-1:0][Rows-1:0][Lanes-1:0] patch_q;
  logic [Buffers-1:0][WindowW-1:0] window_q;
  logic [Buffers-1:0] assigned_q;
  logic [Buffers-1:0][LoadW-1:0] loaded_q;
  logic [Buffers-1:0][RoundW-1:0] next_round_q;
  logic [Buffers-1:0] store_err_q;
  logic return_pending_q;
  logic return_buffer_q;
  logic return_now;

  assign return_now = return_pending_q && return_enable_i;

  // Track the window, load count and patch of each buffer
  // Reset leaves the buffers as RUN does. Nothing loads before RUN, because no
  // round arrives, and the ownership invariants then hold from reset.
  // next_round_q keeps window * 4 + loaded in a register, so the FIFO request
  // compares start from a flop instead of an adder.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q[0] <= WindowW'(0);
      window_q[1] <= WindowW'(1);
      assigned_q <= '1;
      loaded_q <= '0;
      next_round_q[0] <= RoundW'(0);
      next_round_q[1] <= RoundW'(CommitRounds);
      patch_q <= '0;
      store_err_q <= '0;
      return_pending_q <= 1'b0;
      return_buffer_q <= 1'b0;
    end else if (run_i) begin
      window_q[0] <= WindowW'(0);
      window_q[1] <= WindowW'(1);
      assigned_q <= '1;
      loaded_q <= '0;
      next_round_q[0] <= RoundW'(0);
      next_round_q[1] <= RoundW'(CommitRounds);
      patch_q <= '0;
      store_err_q <= '0;
      return_pending_q <= 1'b0;
    end else begin
      if (grant_i) begin
        loaded_q[grant_buffer_i] <= loaded_q[grant_buffer_i] + LoadW'(1);
        next_round_q[grant_buffer_i] <= next_round_q[grant_buffer_i] + RoundW'(1);
      end
      if (apply_valid_i) begin
        patch_q[apply_target_i] <= patch_q[apply_target_i] ^ apply_data_i;
      end
      if (write_i && write_err_i) begin
        store_err_q[write_buffer_i] <= 1'b1;
      end
      if (release_i) begin
        assigned_q[release_buffer_i] <= 1'b0;
        return_pending_q <= 1'b1;
        return_buffer_q <= release_buffer_i;
      end else if (return_now) begin
        return_pending_q <= 1'b0;
        assigned_q[return_buffer_q] <= 1'b1;
        window_q[return_buffer_q] <= window_q[return_buffer_q] + WindowW'(Buffers);
        loaded_q[return_buffer_q] <= '0;
        next_round_q[return_buffer_q] <= {window_q[return_buffer_q] + WindowW'(Buffers), 2'b00};
        patch_q[return_buffer_q] <= '0;
        store_err_q[return_buffer_q] <= 1'b0;
      end
    end
  end

  // Write rounds from the FIFO
  always_ff @(posedge clk_i) begin
    if (write_i) begin
      buffer_q[write_buffer_i][write_position_i] <= write_data_i;
    end
  end

  // Apply the patch to round 0 of each buffer
  always_comb begin
    word_o = buffer_q;
    for (int unsigned buffer = 0; buffer < Buffers; buffer++) begin
      word_o[buffer][0] = buffer_q[buffer][0] ^ patch_q[buffer];
    end
  end

  assign window_o = window_q;
  assign assigned_o = assigned_q;
  assign loaded_o = loaded_q;
  assign next_round_o = next_round_q;
  assign store_err_o = store_err_q;
  assign return_pending_o = return_pending_q;
  assign return_buffer_o = return_buffer_q;

  // Check that a window buffer is never written while it decodes
  `KAO_ASSERT_NEVER(LoadWhileDecoding, write_i && busy_i && write_buffer_i == busy_buffer_i)
  `KAO_ASSERT_NEVER(PatchWhileDecoding, apply_valid_i && busy_i && apply_target_i == busy_buffer_i)
  `KAO_ASSERT_NEVER(ReturnWhileDecoding, return_now && busy_i && return_buffer_q == busy_buffer_i)

  // Check the buffer bookkeeping
  `KAO_ASSERT(ReleaseAfterReturn, release_i |-> !return_pending_q && assigned_q[release_buffer_i])
  `KAO_ASSERT(
      GrantAssigned,
      grant_i |-> assigned_q[grant_buffer_i] && loaded_q[grant_buffer_i] < LoadW'(WinRounds))
  for (genvar buffer = 0; buffer < Buffers; buffer++) begin : g_check
    `KAO_ASSERT(NextRoundMatches,
                next_round_q[buffer] == {window_q[buffer], 2'b00} + RoundW'(loaded_q[buffer]))
    `KAO_ASSERT(LoadedAtMostWindow, loaded_q[buffer] <= LoadW'(WinRounds))
  end
  `KAO_ASSERT(ErrorOnlyWithLoad,
              (store_err_q & ~$past(store_err_q)) != '0 |-> $past(write_i && write_err_i))
  `KAO_ASSERT_INIT(TwoBuffers, Buffers == 2 && CommitRounds == 4)

endmodule
