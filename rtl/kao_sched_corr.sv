// Correlated exchange control

`include "kao_assert.svh"

module kao_sched_corr
  import kao_pkg::*;
(
    input logic clk_i,
    input logic              rst_ni,
    input logic [Blocks-1:0] run_i,

    // Windows of every context
    input window_t [Contexts-1:0] window_i,
    input logic    [Contexts-1:0] deliver_i,
    input logic    [Contexts-1:0] token_i,
    input logic    [Contexts-1:0] commit_i,

    // End of stream of every context
    input logic [Contexts-1:0]             last_valid_i,
    input logic [Contexts-1:0]             last_empty_i,
    input logic [Contexts-1:0][RoundW-1:0] last_round_i,

    // Partner state seen by each context
    output logic [Contexts-1:0] partner_exists_o,
    output logic [Contexts-1:0] partner_done_o,
    output logic [Contexts-1:0] partner_copy_o,
    output logic [Contexts-1:0] partner_token_o,
    output logic [Contexts-1:0] cond_held_o,

    // Exchange requests to kao_relay
    output logic [Contexts-1:0]                xchg_req_o,
    output logic [Contexts-1:0]                xchg_token_o,
    output logic [Contexts-1:0][WinRounds-1:0] xchg_shared_o,
    input  logic [Contexts-1:0]                xchg_done_i,
    input  logic [Contexts-1:0]                xchg_copy_i
);

  localparam logic [WindowW-1:0] WindowHalf = WindowW'(1) << (WindowW - 1);

  typedef struct packed {
    logic valid;
    logic copy;
    logic [WindowW-1:0] index;
  } slot_t;

  typedef struct packed {
    logic valid;
    logic [WindowW-1:0] index;
  } mark_t;

  // Delivery slot of each receiving context, and its last committed window
  slot_t [Contexts-1:0] slot_q, slot_d;
  mark_t [Contexts-1:0] committed_q, committed_d;

  // Find the partner window and the rounds both windows hold
  logic [Contexts-1:0] partner_exists;
  logic [Contexts-1:0] partner_done;
  logic [Contexts-1:0] partner_copy;
  logic [Contexts-1:0] partner_token;
  logic [Contexts-1:0][WinRoundW:0] partner_rounds;
  logic [Contexts-1:0][WinRoundW:0] shared_rounds;
  logic [Contexts-1:0][WinRounds-1:0] shared;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      int unsigned other;
      logic [WindowW-1:0] last_window;
      logic [WindowW-1:0] ahead;
      other = c ^ 1;
      last_window = last_round_i[other][RoundW-1:2];
      ahead = last_window - window_i[c].index;

      partner_exists[c] = !last_valid_i[other] || (!last_empty_i[other] && ahead < WindowHalf);
      partner_done[c] = committed_q[other].valid &&
          committed_q[other].index - window_i[c].index < WindowHalf;
      partner_copy[c] = slot_q[c].valid && slot_q[c].copy && slot_q[c].index == window_i[c].index;
      partner_token[c] = slot_q[c].valid && !slot_q[c].copy && slot_q[c].index == window_i[c].index;
      cond_held_o[c] = slot_q[c].valid && slot_q[c].copy;

      // Count the rounds of the partner window while its last round is not yet known as 8
      partner_rounds[c] = (WinRoundW + 1)'(WinRounds);
      if (last_valid_i[other] && !last_empty_i[other]) begin
        if (ahead == '0) begin
          partner_rounds[c] = (WinRoundW + 1)'(last_round_i[other][1:0]) + 1'b1;
        end else if (ahead == WindowW'(1)) begin
          partner_rounds[c] = (WinRoundW + 1)'(last_round_i[other][1:0]) + 3'd5;
        end
      end
      shared_rounds[c] = partner_rounds[c] < window_i[c].rounds ? partner_rounds[c] :
          window_i[c].rounds;

      // Leave out round 0 of window 0, which has no detectors in the non-memory basis
      for (int unsigned q = 0; q < WinRounds; q++) begin
        shared[c][q] = (WinRoundW + 1)'(q) < shared_rounds[c] &&
            !(q == 0 && window_i[c].first_window);
      end
    end
  end

  // Track deliveries and commits
  always_comb begin
    slot_d = slot_q;
    committed_d = committed_q;
    for (int unsigned c = 0; c < Contexts; c++) begin
      int unsigned other;
      logic gone;
      other = c ^ 1;
      gone  = commit_i[c] && window_i[c].index == window_i[other].index;
      if (commit_i[c]) begin
        committed_d[c].valid = 1'b1;
        committed_d[c].index = window_i[c].index;
        if (slot_q[c].index == window_i[c].index) begin
          slot_d[c].valid = 1'b0;
        end
      end

      // Drop a delivery to a window that commits in the same cycle
      if (xchg_done_i[other] && !partner_done[other] && !gone) begin
        slot_d[c].valid = 1'b1;
        slot_d[c].copy  = xchg_copy_i[other];
        slot_d[c].index = window_i[other].index;
      end
    end
    // Clear the exchange of a block at its RUN
    for (int unsigned c = 0; c < Contexts; c++) begin
      if (run_i[c/Bases]) begin
        slot_d[c] = '0;
        committed_d[c] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      committed_q <= '0;
    end else begin
      slot_q <= slot_d;
      committed_q <= committed_d;
    end
  end

  // Register the partner state for the context state machines
  // The window index compares stay off the next-state logic of kao_sched,
  // which already holds the path from the last round to the leg cap.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partner_exists_o <= '0;
      partner_done_o   <= '0;
      partner_copy_o   <= '0;
      partner_token_o  <= '0;
    end else begin
      partner_exists_o <= partner_exists;
      partner_done_o   <= partner_done;
      partner_copy_o   <= partner_copy;
      partner_token_o  <= partner_token;
    end
  end

  // Request a delivery once the receiving slot is free
  logic [Contexts-1:0] req_q, req_d;
  logic [Contexts-1:0] token_q;
  logic [Contexts-1:0][WinRounds-1:0] shared_q;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      req_d[c] = deliver_i[c] && partner_exists[c] && !partner_done[c] &&
          !slot_d[c^1].valid && !run_i[c/Bases];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
      token_q <= '0;
      shared_q <= '0;
    end else begin
      req_q <= req_d;
      for (int unsigned c = 0; c < Contexts; c++) begin
        if (!req_q[c]) begin
          token_q[c]  <= token_i[c];
          shared_q[c] <= shared[c];
        end
      end
    end
  end

  assign xchg_req_o = req_q;
  assign xchg_token_o = token_q;
  assign xchg_shared_o = shared_q;

  // Assertions

  `KAO_ASSERT_KNOWN(ReqKnown, xchg_req_o)
  `KAO_ASSERT_KNOWN(DoneKnown, xchg_done_i)

  for (genvar c = 0; c < Contexts; c++) begin : g_checks
    // Check the handshake and that a held store is never written
    `KAO_ASSERT(DoneWithReq, xchg_done_i[c] |-> xchg_req_o[c])
    `KAO_ASSERT_NEVER(ReqIntoHeldSlot, xchg_req_o[c] && slot_q[c^1].valid)
    `KAO_ASSERT(ReqStable,
                xchg_req_o[c] && $past(
                    xchg_req_o[c]
                ) |-> $stable(
                    xchg_shared_o[c]
                ) && $stable(
                    xchg_token_o[c]
                ))
  end

`ifdef FORMAL
  // Single-expression forms for a later proof
  for (genvar c = 0; c < Contexts; c++) begin : g_formal
    DoneWithReqFormal :
    assert property (@(posedge clk_i) !rst_ni || !xchg_done_i[c] || xchg_req_o[c]);
    ReqIntoHeldSlotFormal :
    assert property (@(posedge clk_i) !rst_ni || !(xchg_req_o[c] && slot_q[c^1].valid));
  end
`endif

endmodule
