// Correlated exchange proof harness

module kao_corr_props
  import kao_pkg::*;
#(
    localparam int unsigned HardRamW = HardWordW + secded_check_width(HardWordW, EccSegmentW)
) (
    input logic clk_i,

    input logic run_i,
    input geom_t [Bases-1:0] geom_i,

    // Context steps of kao_sched
    input window_t [Contexts-1:0] window_i,
    input logic    [Contexts-1:0] start_i,
    input logic    [Contexts-1:0] phase1_end_i,
    input logic    [Contexts-1:0] token_i,
    input logic    [Contexts-1:0] cut_i,
    input logic                   grant_i,
    input ctx_t                   grant_ctx_i,
    input logic    [    ColW-1:0] inject_beats_i,
    input logic    [Contexts-1:0] phase2_end_i,
    input logic                   commit_i,
    input ctx_t                   commit_ctx_i,

    // End of stream of both bases
    input logic [Bases-1:0]             last_set_i,
    input logic [Bases-1:0]             last_empty_i,
    input logic [Bases-1:0][RoundW-1:0] last_round_i,

    // Engine side of kao_relay
    input beat_t                                         beat_i,
    input hard_beat_t                                    hard_i,
    input logic       [HardWordW-1:0]                    hard_word_i,
    input logic       [ Contexts-1:0]                    best_ptr_i,
    input logic       [ Contexts-1:0][HardRamW-1:0] store_rdata_i
);

  localparam logic [WindowW-1:0] WindowHalf = WindowW'(1) << (WindowW - 1);

  // Windows of one basis lead the other by at most the detector FIFO
  localparam int unsigned WindowLead = FifoRounds / CommitRounds;

  // Longest wait of a due delivery for its xchg_done
  localparam int unsigned DeliveryBound = 16;

  typedef enum logic [2:0] {
    StepIdle,
    StepPhase1,
    StepDeliver,
    StepPartner,
    StepInject,
    StepPhase2,
    StepResult
  } step_e;

  // Release reset after the first cycle
  logic rst_ni;
  logic reset_done_q = 1'b0;

  always_ff @(posedge clk_i) begin
    reset_done_q <= 1'b1;
  end

  assign rst_ni = reset_done_q;

  // Hold the geometry from reset
  geom_t [Bases-1:0] geom_q;

  always_ff @(posedge clk_i) begin
    if (!reset_done_q) begin
      geom_q <= geom_i;
    end
  end

  // Set the last round of each basis once per run
  logic [Bases-1:0] last_valid_q;
  logic [Bases-1:0] last_empty_q;
  logic [Bases-1:0][RoundW-1:0] last_round_q;
  logic [Bases-1:0][WindowW-1:0] last_window;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= '0;
      last_empty_q <= '0;
      last_round_q <= '0;
    end else if (run_i) begin
      last_valid_q <= '0;
      last_empty_q <= '0;
      last_round_q <= '0;
    end else begin
      for (int unsigned basis = 0; basis < Bases; basis++) begin
        if (last_set_i[basis] && !last_valid_q[basis]) begin
          last_valid_q[basis] <= 1'b1;
          last_empty_q[basis] <= last_empty_i[basis];
          last_round_q[basis] <= last_round_i[basis];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned basis = 0; basis < Bases; basis++) begin
      last_window[basis] = last_round_q[basis][RoundW-1:2];
    end
  end

  // Step each context as kao_sched does around the exchange
  step_e [Contexts-1:0] step_q, step_d;
  window_t [Contexts-1:0] window_q, window_d;
  logic [Contexts-1:0] started_q, started_d;
  logic [Contexts-1:0] token_q, token_d;
  logic [Contexts-1:0] delivered_q, delivered_d;
  logic [Contexts-1:0][1:0] since_grant_q, since_grant_d;
  logic [Contexts-1:0][ColW-1:0] inject_left_q, inject_left_d;
  logic [Contexts-1:0] window_start;
  logic [Contexts-1:0][WindowW-1:0] next_index;
  logic [Contexts-1:0] commit;
  logic [Contexts-1:0] grant;

  logic [Contexts-1:0] partner_exists;
  logic [Contexts-1:0] partner_done;
  logic [Contexts-1:0] partner_copy;
  logic [Contexts-1:0] partner_token;
  logic [Contexts-1:0] cond_held;
  logic [Contexts-1:0] xchg_req;
  logic [Contexts-1:0] xchg_token;
  logic [Contexts-1:0][WinRounds-1:0] xchg_shared;
  logic [Contexts-1:0] xchg_done;
  logic [Contexts-1:0] xchg_copy;

  always_comb begin
    step_d = step_q;
    window_d = window_q;
    started_d = started_q;
    token_d = token_q;
    delivered_d = delivered_q;
    since_grant_d = since_grant_q;
    inject_left_d = inject_left_q;

    for (int unsigned c = 0; c < Contexts; c++) begin
      next_index[c] = started_q[c] ? window_q[c].index + WindowW'(1) : '0;
      window_start[c] = step_q[c] == StepIdle && start_i[c];
      commit[c] = commit_i && commit_ctx_i == ctx_t'(c) && step_q[c] == StepResult;
      grant[c] = grant_i && grant_ctx_i == ctx_t'(c) && step_q[c] == StepInject && inject_left_q == '0;

      if (since_grant_q[c] != 2'd3) begin
        since_grant_d[c] = since_grant_q[c] + 2'd1;
      end
      if (inject_left_q[c] != '0) begin
        inject_left_d[c] = inject_left_q[c] - ColW'(1);
      end

      unique case (step_q[c])
        StepIdle: begin
          if (window_start[c]) begin
            window_d[c] = window_i[c];
            window_d[c].index = next_index[c];
            started_d[c] = 1'b1;
            delivered_d[c] = 1'b0;
            step_d[c] = StepPhase1;
          end
        end

        // Choose a token at the end of phase 1, for a skipped window or a store error
        StepPhase1: begin
          if (phase1_end_i[c]) begin
            token_d[c] = token_i[c];
            step_d[c]  = StepDeliver;
          end
        end

        // Mirror the exits of PhaseDeliver in kao_sched
        StepDeliver: begin
          if (xchg_done[c]) begin
            delivered_d[c] = 1'b1;
          end
          if (!xchg_done[c] && !partner_exists[c]) begin
            step_d[c] = StepResult;
          end else if (!xchg_done[c] && partner_done[c]) begin
            step_d[c] = token_q[c] ? StepResult : StepPartner;
          end else if (cut_i[c]) begin
            step_d[c] = StepResult;
          end else if (xchg_done[c]) begin
            step_d[c] = token_q[c] ? StepResult : StepPartner;
          end
        end

        StepPartner: begin
          if (cut_i[c]) begin
            step_d[c] = StepResult;
          end else if (partner_copy[c]) begin
            step_d[c] = StepInject;
          end else if (partner_token[c] || partner_done[c] || !partner_exists[c]) begin
            step_d[c] = StepResult;
          end
        end

        // Issue the phase-2 injection pass, whose beats go on after the grant
        StepInject: begin
          if (grant[c]) begin
            since_grant_d[c] = 2'd0;
            inject_left_d[c] = inject_beats_i;
            step_d[c] = StepPhase2;
          end
        end

        // End phase 2 at a cut, once the last beat of its injection pass has reached kao_relay
        StepPhase2: begin
          if (phase2_end_i[c] && since_grant_q[c] >= 2'd1 && inject_left_q[c] == '0) begin
            step_d[c] = StepResult;
          end
        end

        StepResult: begin
          if (commit[c]) begin
            step_d[c] = StepIdle;
          end
        end

        default: begin
          step_d[c] = StepIdle;
        end
      endcase
    end

    if (run_i) begin
      started_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= {Contexts{StepIdle}};
      window_q <= '0;
      started_q <= '0;
      token_q <= '0;
      delivered_q <= '0;
      since_grant_q <= '0;
      inject_left_q <= '0;
    end else begin
      step_q <= step_d;
      window_q <= window_d;
      started_q <= started_d;
      token_q <= token_d;
      delivered_q <= delivered_d;
      since_grant_q <= since_grant_d;
      inject_left_q <= inject_left_d;
    end
  end

  // Put the injection beats ahead of any other beat
  beat_t beat;

  always_comb begin
    beat = beat_i;
    for (int unsigned c = 0; c < Contexts; c++) begin
      if (inject_left_q[c] != '0) begin
        beat.valid = 1'b1;
        beat.ctx   = ctx_t'(c);
        beat.kind  = BeatInject;
        beat.corr  = 1'b1;
      end
    end
  end

  logic [Contexts-1:0] deliver;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      deliver[c] = step_d[c] == StepDeliver;
    end
  end

  kao_sched_corr u_sched (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .run_i           (run_i),
      .window_i        (window_q),
      .deliver_i       (deliver),
      .token_i         (token_d),
      .commit_i        (commit),
      .last_valid_i    (last_valid_q),
      .last_empty_i    (last_empty_q),
      .last_round_i    (last_round_q),
      .partner_exists_o(partner_exists),
      .partner_done_o  (partner_done),
      .partner_copy_o  (partner_copy),
      .partner_token_o (partner_token),
      .cond_held_o     (cond_held),
      .xchg_req_o      (xchg_req),
      .xchg_token_o    (xchg_token),
      .xchg_shared_o   (xchg_shared),
      .xchg_done_i     (xchg_done),
      .xchg_copy_i     (xchg_copy)
  );

  logic [Contexts-1:0] best_rd;
  logic [Contexts-1:0][ColW-1:0] best_rd_col;
  logic [Slots-1:0][Lanes-1:0] inj_cond;
  logic [Slots-1:0][Lanes-1:0] inj_d1;
  localparam int unsigned CorrChecks = 1 + Contexts;
  logic [CorrChecks-1:0] check_read;
  logic [CorrChecks-1:0] check_bad;
  logic [CorrChecks-1:0] check_fixed;
  store_e [CorrChecks-1:0] check_store;
  ctx_t [CorrChecks-1:0] check_ctx;
  logic [CorrChecks-1:0][EccAddrW-1:0] check_addr;
  logic [Contexts-1:0] store_err;
  logic [Blocks-1:0][1:0] sram_access;

  kao_relay_corr u_relay (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .geom_i       (geom_q),
      .beat_i       (beat),
      .hard_i       (hard_i),
      .hard_word_i  (hard_word_i),
      .best_ptr_i   (best_ptr_i),
      .xchg_req_i   (xchg_req),
      .xchg_token_i (xchg_token),
      .xchg_shared_i(xchg_shared),
      .xchg_done_o  (xchg_done),
      .xchg_copy_o  (xchg_copy),
      .cond_held_i  (cond_held),
      .best_rd_o    (best_rd),
      .best_rd_col_o(best_rd_col),
      .store_rdata_i(store_rdata_i),
      .inj_cond_o   (inj_cond),
      .inj_d1_o     (inj_d1),
      .check_read_o (check_read),
      .check_bad_o  (check_bad),
      .check_fixed_o(check_fixed),
      .check_store_o(check_store),
      .check_ctx_o  (check_ctx),
      .check_addr_o (check_addr),
      .store_err_o  (store_err),
      .sram_access_o(sram_access)
  );

  // Keep the record of every delivery as the receiving context sees it
  logic [Contexts-1:0] held_q, held_d;
  logic [Contexts-1:0] held_copy_q, held_copy_d;
  logic [Contexts-1:0][WindowW-1:0] held_index_q, held_index_d;
  logic [Contexts-1:0] finished_q, finished_d;
  logic [Contexts-1:0][WindowW-1:0] finished_index_q, finished_index_d;
  logic [Contexts-1:0] receiver_finished;

  always_comb begin
    held_d = held_q;
    held_copy_d = held_copy_q;
    held_index_d = held_index_q;
    finished_d = finished_q;
    finished_index_d = finished_index_q;
    for (int unsigned c = 0; c < Contexts; c++) begin
      logic sender;
      sender = !c[0];

      // A window has finished once it or a later window of its basis has committed
      receiver_finished[c] = (finished_q[c] &&
                              finished_index_q[c] - window_q[sender].index < WindowHalf) ||
          (commit[c] && window_q[c].index == window_q[sender].index);

      if (commit[c]) begin
        finished_d[c] = 1'b1;
        finished_index_d[c] = window_q[c].index;
        if (held_index_q[c] == window_q[c].index) begin
          held_d[c] = 1'b0;
        end
      end
      if (xchg_done[sender] && !receiver_finished[c]) begin
        held_d[c] = 1'b1;
        held_copy_d[c] = xchg_copy[sender];
        held_index_d[c] = window_q[sender].index;
      end
    end
    if (run_i) begin
      held_d = '0;
      finished_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      held_copy_q <= '0;
      held_index_q <= '0;
      finished_q <= '0;
      finished_index_q <= '0;
    end else begin
      held_q <= held_d;
      held_copy_q <= held_copy_d;
      held_index_q <= held_index_d;
      finished_q <= finished_d;
      finished_index_q <= finished_index_d;
    end
  end

  // Constrain the steps to what kao_window, kao_sched and kao_commit allow
  logic [Contexts-1:0] idle;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      idle[c] = step_q[c] == StepIdle;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Start a run only with both contexts idle
      assume (!run_i || (&idle && !(|start_i)));
      assume (inject_beats_i != '0 && inject_beats_i <= ColW'(Cols));
      for (int unsigned c = 0; c < Contexts; c++) begin
        // Start only windows that exist, at most WindowLead ahead of the other basis
        assume (!window_start[c] || !last_valid_q[c] ||
                (!last_empty_q[c] && last_window[c] - next_index[c] < WindowHalf));
        assume (!window_start[c] || !started_q[!c[0]] ||
                next_index[c] - window_q[!c[0]].index <= WindowW'(WindowLead) ||
                window_q[!c[0]].index - next_index[c] < WindowHalf);
        assume (!window_start[c] || started_q[!c[0]] || next_index[c] < WindowW'(WindowLead));
        // Set a last round that covers every started window
        assume (!(last_set_i[c] && !last_valid_q[c]) ||
                (last_empty_i[c] ? !started_q[c] :
                 !started_q[c] || last_round_i[c][RoundW-1:2] - window_q[c].index < WindowHalf));
        // Issue passes only for a decoding context, and phase-2 passes only in phase 2
        assume (!(beat.valid && beat.ctx == ctx_t'(c)) ||
                step_q[c] inside {StepPhase1, StepPhase2} || inject_left_q[c] != '0);
        assume (!(beat.valid && beat.ctx == ctx_t'(c) && beat.corr) ||
                step_q[c] == StepPhase2 || inject_left_q[c] != '0);
        assume (!(hard_i.valid && hard_i.ctx == ctx_t'(c)) || step_q[c] inside {StepPhase1, StepPhase2});
      end
    end
  end

  // Check the conditioning stores
  // WriteHeldStore and WriteMeetsRead in kao_relay_corr check the same in simulation.
  for (genvar c = 0; c < Contexts; c++) begin : g_store
    logic write;
    logic read;
    logic needed;

    assign write  = u_relay.cond_we[c];
    assign read   = beat.valid && beat.ctx == ctx_t'(c) && beat.corr && beat.kind != BeatLayer;
    assign needed = held_q[c] && held_copy_q[c];

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        store_not_needed : assert (!(write && needed));
        // Phase2OnCopy in kao_sched checks the entry into phase 2
        own_copy :
        assert (!(step_q[c] inside {StepInject, StepPhase2}) ||
                           (needed && held_index_q[c] == window_q[c].index));
        // Check the reads in a proof of their own, because this check fails on the
        // RTL and would stop the proof of the rest at its counterexample
`ifdef KAO_CORR_READS
        store_not_read : assert (!(write && read));
`endif
      end
    end
  end

  // Count the cycles that a due delivery waits
  logic [Contexts-1:0][4:0] wait_q;
  logic [Contexts-1:0] due;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      logic other;
      other = !c[0];
      due[c] = step_q[c] == StepDeliver && !held_q[other] && !xchg_done[c] &&
          (!last_valid_q[other] ||
           (!last_empty_q[other] && last_window[other] - window_q[c].index < WindowHalf)) &&
          !(finished_q[other] && finished_index_q[other] - window_q[c].index < WindowHalf);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        if (!due[c]) begin
          wait_q[c] <= '0;
        end else if (wait_q[c] != '1) begin
          wait_q[c] <= wait_q[c] + 5'd1;
        end
      end
    end
  end

  // Check one delivery per window, and none only after a cut or without a partner
  // DeliverOnce in kao_sched checks the first in simulation. The bound has no
  // RTL counterpart.
  for (genvar c = 0; c < Contexts; c++) begin : g_deliver
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        deliver_once : assert (!xchg_done[c] || (step_q[c] == StepDeliver && !delivered_q[c]));
        deliver_bound : assert (!due[c] || wait_q[c] < 5'(DeliveryBound));
      end
    end
  end

  // Strengthen the induction with the slot state
  // These tie harness state to kao_sched_corr and have no RTL counterpart.
  for (genvar c = 0; c < Contexts; c++) begin : g_strengthen
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        slot_matches : assert (u_sched.slot_q[c].valid == held_q[c]);
        assert (!held_q[c] || (u_sched.slot_q[c].copy == held_copy_q[c] &&
                               u_sched.slot_q[c].index == held_index_q[c]));
        commit_matches : assert (u_sched.committed_q[c].valid == finished_q[c]);
        assert (!finished_q[c] || u_sched.committed_q[c].index == finished_index_q[c]);
        assert (!xchg_req[c] || step_q[c] == StepDeliver);
        assert (!(delivered_q[c] && step_q[c] inside {StepPhase1, StepDeliver}));
      end
    end
  end

  // Strengthen the induction with the progress of each copy
  // A due delivery raises its request in the first cycle of the wait. The copy
  // then takes one cycle to decide, one per column, up to three to drain and
  // one to finish.
  localparam logic [1:0] CopyIdle = 2'd0;
  localparam logic [1:0] CopyRead = 2'd1;
  localparam logic [1:0] CopyDrain = 2'd2;

  for (genvar c = 0; c < Contexts; c++) begin : g_progress
    logic [1:0] copy;
    logic [ColW-1:0] column;

    assign copy   = u_relay.copy_q[c];
    assign column = u_relay.copy_col_q[c];

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        assert (copy != CopyRead || column < ColW'(Cols));
        assert (!due[c] || xchg_req[c] || wait_q[c] == '0);
        if (due[c] && xchg_req[c]) begin
          assert (copy != CopyIdle || wait_q[c] == '0);
          assert (copy != CopyRead || wait_q[c] <= 5'd1 + 5'(column));
          assert (copy != CopyDrain || wait_q[c] <= 5'd15 - 5'(u_relay.read_valid_q[c]) -
                                                5'(u_relay.write_valid_q[c]));
        end
      end
    end
  end

endmodule
