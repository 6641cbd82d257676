// Restart legs and solution selection

`include "kao_assert.svh"

module kao_relay
  import kao_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input geom_t      [Bases-1:0] geom_i,
    input cfg_write_t             cfg_write_i,

    // Issue, stage 0
    input beat_t                beat_i,
    input logic  [Contexts-1:0] win_start_i,
    input logic  [Contexts-1:0] win_skip_i,

    // Injection operands, stage 1
    output logic [   PriorWordW-1:0] inj_prior_o,
    output logic [   PriorWordW-1:0] inj_prior1_o,
    output logic [StrengthWordW-1:0] inj_strength_o,

    // Hard decisions of pass beats, stage 2
    input  hard_beat_t hard_i,
    output logic       solve_done_o,
    output ctx_t       solve_done_ctx_o,

    // Committed hard decision read port
    input  logic                            rd_i,
    input  ctx_t                            rd_ctx_i,
    input  logic [     ColW-1:0]            rd_col_i,
    output logic [WinRounds-1:0][Lanes-1:0] rd_data_o,
    output logic                            rd_err_o,

    // Correlated exchange and phase-2 injection operands, stage 1
    input  logic [Contexts-1:0]                xchg_req_i,
    input  logic [Contexts-1:0]                xchg_token_i,
    input  logic [Contexts-1:0][WinRounds-1:0] xchg_shared_i,
    output logic [Contexts-1:0]                xchg_done_o,
    output logic [Contexts-1:0]                xchg_copy_o,
    input  logic [Contexts-1:0]                cond_held_i,
    output logic [Slots-1:0][Lanes-1:0]        inj_cond_o,
    output logic                               solve_corr_o,

    // Store checks
    output ecc_report_t                ecc_o,
    output logic        [Contexts-1:0] store_err_o,

    // Activity per block
    output logic [Blocks-1:0][3:0] sram_access_o
);

  localparam int unsigned PriorAddrW = 1 + ColW;
  localparam int unsigned StrengthAddrW = 1 + SetW + ColW;
  localparam int unsigned PriorDepth = 2 ** PriorAddrW;
  localparam int unsigned StrengthDepth = 2 ** StrengthAddrW;
  localparam int unsigned StoreAddrW = $clog2(Cols);
  localparam int unsigned Stores = 2;
  localparam int unsigned SolutionAddrW = 1 + StoreAddrW;
  localparam int unsigned SolutionDepth = 2 ** SolutionAddrW;
  localparam int unsigned PriorRamW = PriorPairWordW +
      secded_check_width(PriorPairWordW, EccSegmentW);
  localparam int unsigned StrengthRamW = StrengthWordW +
      secded_check_width(StrengthWordW, EccSegmentW);
  localparam int unsigned HardCheckW = secded_check_width(HardWordW, EccSegmentW);
  localparam int unsigned HardRamW = HardWordW + HardCheckW;
  localparam int unsigned CorrChecks = 1 + Contexts;

  // Prior and strength tables, one image for every block
  logic prior_req;
  logic prior_we;
  logic [PriorAddrW-1:0] prior_addr;
  logic [PriorRamW-1:0] prior_wdata;
  logic [PriorRamW-1:0] prior_rdata;
  logic strength_req;
  logic strength_we;
  logic [StrengthAddrW-1:0] strength_addr;
  logic [StrengthRamW-1:0] strength_wdata;
  logic [StrengthRamW-1:0] strength_rdata;
  logic [PriorPairWordW-1:0] prior_word;
  logic [StrengthWordW-1:0] strength_word;
  logic prior_read;
  logic prior_bad;
  logic prior_fixed;
  ctx_t prior_ctx;
  logic [EccAddrW-1:0] prior_check_addr;
  logic strength_read;
  logic strength_bad;
  logic strength_fixed;
  ctx_t strength_ctx;
  logic [EccAddrW-1:0] strength_check_addr;

  kao_relay_table u_table (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_write_i          (cfg_write_i),
      .beat_i               (beat_i),
      .prior_req_o          (prior_req),
      .prior_we_o           (prior_we),
      .prior_addr_o         (prior_addr),
      .prior_wdata_o        (prior_wdata),
      .prior_rdata_i        (prior_rdata),
      .strength_req_o       (strength_req),
      .strength_we_o        (strength_we),
      .strength_addr_o      (strength_addr),
      .strength_wdata_o     (strength_wdata),
      .strength_rdata_i     (strength_rdata),
      .prior_word_o         (prior_word),
      .strength_word_o      (strength_word),
      .prior_read_o         (prior_read),
      .prior_bad_o          (prior_bad),
      .prior_fixed_o        (prior_fixed),
      .prior_ctx_o          (prior_ctx),
      .prior_check_addr_o   (prior_check_addr),
      .strength_read_o      (strength_read),
      .strength_bad_o       (strength_bad),
      .strength_fixed_o     (strength_fixed),
      .strength_ctx_o       (strength_ctx),
      .strength_check_addr_o(strength_check_addr)
  );

  kao_ram_1rw #(
      .Depth(PriorDepth),
      .Width(PriorRamW)
  ) u_prior (
      .clk_i  (clk_i),
      .req_i  (prior_req),
      .we_i   (prior_we),
      .addr_i (prior_addr),
      .wdata_i(prior_wdata),
      .rdata_o(prior_rdata)
  );

  kao_ram_1rw #(
      .Depth(StrengthDepth),
      .Width(StrengthRamW)
  ) u_strength (
      .clk_i  (clk_i),
      .req_i  (strength_req),
      .we_i   (strength_we),
      .addr_i (strength_addr),
      .wdata_i(strength_wdata),
      .rdata_o(strength_rdata)
  );

  assign inj_prior_o = prior_word[PriorWordW-1:0];
  assign inj_prior1_o = prior_word[PriorPairWordW-1:PriorWordW];
  assign inj_strength_o = strength_word;

  // Keep two candidate stores per context, with roles swapped by the best pointer
  // Both stores of a context share one RAM, addressed by store and column. Each
  // context has a RAM of its own, because a pass of one context, the commit read
  // of a second and the copies of others can all meet in one cycle. Within one
  // context the write, the commit read and the copy or D1 read never meet.
  // Store 0 is the best after reset, but no pass writes it before the first
  // selection of the context, so written_q marks a best store that holds a pass.
  logic [Contexts-1:0] best_ptr_q, best_ptr_d;
  logic [Contexts-1:0] has_best_q, has_best_d;
  logic [Contexts-1:0] committed_q, committed_d;
  logic [Contexts-1:0] zero_q, zero_d;
  logic [Contexts-1:0] written_q, written_d;
  logic [Contexts-1:0][WeightW-1:0] best_weight_q, best_weight_d;
  logic [Contexts-1:0] store_req;
  logic [Contexts-1:0] store_we;
  logic [Contexts-1:0][SolutionAddrW-1:0] store_addr;
  logic [HardCheckW-1:0] hard_check;
  logic [Contexts-1:0][HardRamW-1:0] store_rdata;

  // Look up the column bank in stage 1
  // The rotation select of every round is registered from the beat two
  // cycles ahead of its hard decisions, so the geometry lookup, the rotation
  // and the encoder each get a cycle of their own.
  logic [ColW-1:0] bank_col_s1_q;
  basis_e bank_basis_s1_q;
  logic [WinRounds-1:0][SlotW-1:0] round_slot_d, round_slot_q;

  always_comb begin
    logic [SlotW-1:0] bank;
    bank = geom_i[bank_basis_s1_q].col_bank[bank_col_s1_q];
    for (int unsigned q = 0; q < WinRounds; q++) begin
      round_slot_d[q] = SlotW'(q) + bank;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_col_s1_q <= '0;
      bank_basis_s1_q <= BasisX;
      round_slot_q <= '0;
    end else begin
      bank_col_s1_q <= beat_i.col;
      bank_basis_s1_q <= ctx_basis(beat_i.ctx);
      round_slot_q <= round_slot_d;
    end
  end

  // Rotate slot order into round order in stage 2
  // Round q of column j comes from slot (q + bank_j) mod 8.
  logic [HardWordW-1:0] hard_word;
  logic [Contexts-1:0][Stores-1:0] write_store;

  always_comb begin
    for (int unsigned q = 0; q < WinRounds; q++) begin
      hard_word[q*Lanes+:Lanes] = hard_i.bits[round_slot_q[q]];
    end
    for (int unsigned c = 0; c < Contexts; c++) begin
      for (int unsigned k = 0; k < Stores; k++) begin
        write_store[c][k] = hard_i.valid && hard_i.ctx == ctx_t'(c) && best_ptr_q[c] != k[0];
      end
    end
  end

  // Register the candidate write
  logic [Contexts-1:0][Stores-1:0] write_store_q;
  logic [StoreAddrW-1:0] write_col_q;
  logic [HardWordW-1:0] write_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_store_q <= '0;
      write_col_q   <= '0;
      write_word_q  <= '0;
    end else begin
      write_store_q <= write_store;
      if (hard_i.valid) begin
        write_col_q  <= StoreAddrW'(hard_i.col);
        write_word_q <= hard_word;
      end
    end
  end

  // Encode and write in stage 3
  kao_secded_enc #(
      .DataWidth(HardWordW)
  ) u_store_enc (
      .data_i (write_word_q),
      .check_o(hard_check)
  );

  // Read the best store also for the correlated copy and phase-2 injection
  logic [Contexts-1:0] corr_best_rd;
  logic [Contexts-1:0][StoreAddrW-1:0] corr_best_col;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      logic committed_read;
      committed_read = rd_i && rd_ctx_i == ctx_t'(c);
      store_we[c] = |write_store_q[c];
      store_req[c] = store_we[c] || committed_read || corr_best_rd[c];
      store_addr[c] = {best_ptr_q[c], StoreAddrW'(rd_col_i)};
      if (corr_best_rd[c]) begin
        store_addr[c] = {best_ptr_q[c], corr_best_col[c]};
      end
      if (store_we[c]) begin
        store_addr[c] = {write_store_q[c][1], write_col_q};
      end
    end
  end

  for (genvar c = 0; c < Contexts; c++) begin : g_context
    kao_ram_1rw #(
        .Depth(SolutionDepth),
        .Width(HardRamW)
    ) u_store (
        .clk_i  (clk_i),
        .req_i  (store_req[c]),
        .we_i   (store_we[c]),
        .addr_i (store_addr[c]),
        .wdata_i({hard_check, write_word_q}),
        .rdata_o(store_rdata[c])
    );
  end

  // Conditioning stores, the copy and the phase-2 reads
  logic [Slots-1:0][Lanes-1:0] inj_d1;
  logic [CorrChecks-1:0] corr_read;
  logic [CorrChecks-1:0] corr_bad;
  logic [CorrChecks-1:0] corr_fixed;
  store_e [CorrChecks-1:0] corr_store;
  ctx_t [CorrChecks-1:0] corr_ctx;
  logic [CorrChecks-1:0][EccAddrW-1:0] corr_addr;
  logic [Contexts-1:0] corr_store_err;
  logic [Blocks-1:0][1:0] corr_access;

  kao_relay_corr u_corr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .geom_i        (geom_i),
      .beat_i        (beat_i),
      .hard_i        (hard_i),
      .hard_word_i   (hard_word),
      .best_ptr_i    (best_ptr_q),
      .xchg_req_i    (xchg_req_i),
      .xchg_token_i  (xchg_token_i),
      .xchg_shared_i (xchg_shared_i),
      .xchg_done_o   (xchg_done_o),
      .xchg_copy_o   (xchg_copy_o),
      .cond_held_i   (cond_held_i),
      .best_rd_o     (corr_best_rd),
      .best_rd_col_o (corr_best_col),
      .store_rdata_i (store_rdata),
      .inj_cond_o    (inj_cond_o),
      .inj_d1_o      (inj_d1),
      .check_read_o  (corr_read),
      .check_bad_o   (corr_bad),
      .check_fixed_o (corr_fixed),
      .check_store_o (corr_store),
      .check_ctx_o   (corr_ctx),
      .check_addr_o  (corr_addr),
      .store_err_o   (corr_store_err),
      .sram_access_o (corr_access)
  );

  // Weigh the solution passes
  logic select_valid;
  ctx_t select_ctx;
  logic select_capture;
  logic select_fallback;
  logic select_corr;
  logic [WeightW-1:0] select_weight;
  logic [Contexts-1:0][WeightW-1:0] w1_weight;

  kao_relay_pass u_pass (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .beat_i           (beat_i),
      .prior_word_i     (prior_word),
      .cond_i           (inj_cond_o),
      .d1_i             (inj_d1),
      .hard_i           (hard_i),
      .select_valid_o   (select_valid),
      .select_ctx_o     (select_ctx),
      .select_capture_o (select_capture),
      .select_fallback_o(select_fallback),
      .select_corr_o    (select_corr),
      .select_weight_o  (select_weight),
      .w1_weight_o      (w1_weight)
  );

  // Select in stage 6, then report the pass done
  logic [Contexts-1:0] select_swap;
  logic solve_done_q;
  ctx_t solve_done_ctx_q;
  logic solve_corr_q;

  always_comb begin
    best_ptr_d = best_ptr_q;
    has_best_d = has_best_q;
    committed_d = committed_q;
    zero_d = zero_q;
    written_d = written_q;
    best_weight_d = best_weight_q;
    select_swap = '0;

    for (int unsigned c = 0; c < Contexts; c++) begin
      if (select_valid && select_ctx == ctx_t'(c)) begin
        // Take a fallback without a weight. It never meets a solution, because
        // kao_sched stops capturing fallbacks once the window has one.
        if (select_capture || select_fallback) begin
          select_swap[c] = 1'b1;
          committed_d[c] = 1'b1;
        end else if (!has_best_q[c] || select_weight < best_weight_q[c]) begin
          select_swap[c] = 1'b1;
          has_best_d[c] = 1'b1;
          committed_d[c] = 1'b1;
          best_weight_d[c] = select_weight;
        end
      end

      // Commit phase 2 over a phase 1 without a solution or when W2 < W1', keeping the best
      if (select_valid && select_ctx == ctx_t'(c) && select_corr) begin
        select_swap[c] = !has_best_q[c] || select_weight < w1_weight[c];
        has_best_d[c] = has_best_q[c];
        committed_d[c] = committed_q[c];
        best_weight_d[c] = best_weight_q[c];
      end

      if (select_swap[c]) begin
        best_ptr_d[c] = !best_ptr_q[c];
        written_d[c] = 1'b1;
      end

      // Forget the best at a new window, and commit zeros for a skipped one
      if (win_start_i[c]) begin
        has_best_d[c] = 1'b0;
        committed_d[c] = win_skip_i[c];
        zero_d[c] = win_skip_i[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_ptr_q <= '0;
      has_best_q <= '0;
      committed_q <= '0;
      zero_q <= '0;
      written_q <= '0;
      best_weight_q <= '0;
      solve_done_q <= 1'b0;
      solve_done_ctx_q <= '0;
      solve_corr_q <= 1'b0;
    end else begin
      best_ptr_q <= best_ptr_d;
      has_best_q <= has_best_d;
      committed_q <= committed_d;
      zero_q <= zero_d;
      written_q <= written_d;
      best_weight_q <= best_weight_d;
      solve_done_q <= select_valid;
      solve_done_ctx_q <= select_ctx;
      solve_corr_q <= select_valid && select_corr && select_swap[select_ctx];
    end
  end

  assign solve_done_o = solve_done_q;
  assign solve_done_ctx_o = solve_done_ctx_q;
  assign solve_corr_o = solve_corr_q;

  // Serve the committed read and report the store checks
  kao_relay_check #(
      .CorrChecks(CorrChecks)
  ) u_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rd_i            (rd_i),
      .rd_ctx_i        (rd_ctx_i),
      .rd_col_i        (rd_col_i),
      .rd_data_o       (rd_data_o),
      .rd_err_o        (rd_err_o),
      .best_ptr_i      (best_ptr_q),
      .zero_i          (zero_q),
      .written_i       (written_q),
      .store_rdata_i   (store_rdata),
      .prior_read_i    (prior_read),
      .prior_bad_i     (prior_bad),
      .prior_fixed_i   (prior_fixed),
      .prior_ctx_i     (prior_ctx),
      .prior_addr_i    (prior_check_addr),
      .strength_read_i (strength_read),
      .strength_bad_i  (strength_bad),
      .strength_fixed_i(strength_fixed),
      .strength_ctx_i  (strength_ctx),
      .strength_addr_i (strength_check_addr),
      .corr_read_i     (corr_read),
      .corr_bad_i      (corr_bad),
      .corr_fixed_i    (corr_fixed),
      .corr_store_i    (corr_store),
      .corr_ctx_i      (corr_ctx),
      .corr_addr_i     (corr_addr),
      .corr_store_err_i(corr_store_err),
      .ecc_o           (ecc_o),
      .store_err_o     (store_err_o)
  );

  // Count RAM enables per block, registered for the counter
  // A table read counts for the block of the beat that made it. Table writes
  // from the loader belong to no block and are counted in block 0, as the
  // 1-block build always counted them.
  logic [Blocks-1:0][3:0] access_d, access_q;
  block_t table_block;

  assign table_block = beat_i.valid ? ctx_block(beat_i.ctx) : '0;

  always_comb begin
    access_d = '0;
    access_d[table_block] = 4'(prior_req && !prior_we) + 4'(strength_req && !strength_we);
    access_d[0] = access_d[0] + 4'(prior_we) + 4'(strength_we);
    for (int unsigned b = 0; b < Blocks; b++) begin
      access_d[b] = access_d[b] + 4'(corr_access[b]);
    end
    for (int unsigned c = 0; c < Contexts; c++) begin
      access_d[ctx_block(ctx_t'(c))] = access_d[ctx_block(ctx_t'(c))] + 4'(store_req[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= '0;
    end else begin
      access_q <= access_d;
    end
  end

  assign sram_access_o = access_q;

  // Mark the unused geometry and beat fields
  logic unused_inputs;
  assign unused_inputs = ^{
    geom_i[0].z,
    geom_i[0].l,
    geom_i[0].m,
    geom_i[0].row_beats,
    geom_i[0].first_row_mask,
    geom_i[0].final_col_mask,
    geom_i[0].lane_col,
    geom_i[0].lane_mask,
    geom_i[1].z,
    geom_i[1].l,
    geom_i[1].m,
    geom_i[1].row_beats,
    geom_i[1].first_row_mask,
    geom_i[1].final_col_mask,
    geom_i[1].lane_col,
    geom_i[1].lane_mask,
    beat_i.layer,
    beat_i.beat,
    beat_i.first,
    beat_i.last,
    beat_i.iter_first,
    beat_i.iter_last,
    beat_i.iter_tag,
    beat_i.zero_msg,
    beat_i.restart,
    beat_i.set,
    beat_i.fallback,
    beat_i.corr,
    beat_i.slot
  };

  // Assertions

  `KAO_ASSERT_INIT(ContextsPerBlock, Contexts == Bases * Blocks)

  `KAO_ASSERT_KNOWN(SolveDoneKnown, solve_done_o)
  `KAO_ASSERT_KNOWN(HardValidKnown, hard_i.valid)
  `KAO_ASSERT_KNOWN(AccessKnown, sram_access_o)

  // Check that a pass arrives as twelve hard-decision beats in column order
  logic hard_ordered;
  assign hard_ordered = hard_i.kind inside {BeatSolve, BeatCapture};

  `KAO_ASSERT(PassColumnsInOrder,
              hard_i.valid && hard_ordered && !hard_i.last |=> hard_i.valid && hard_i.ctx == $past
              (hard_i.ctx) && hard_i.col == $past(hard_i.col) + 1'b1)
  `KAO_ASSERT(PassEndsAtLastColumn,
              hard_i.valid && hard_ordered |-> hard_i.last == (hard_i.col == ColW'(Cols - 1)))
  `KAO_ASSERT(HardOnlyForPasses,
              hard_i.valid |-> hard_i.kind inside {BeatSolve, BeatCapture, BeatInject})

  // Check that the rotation select belongs to the beat of the hard decisions
  `KAO_ASSERT(RotationAligned,
              hard_i.valid |-> round_slot_q[0] == geom_i[ctx_basis(hard_i.ctx)].col_bank[hard_i.col])

`ifndef KAO_ASSERTIONS_OFF
  // Check that a fallback pass covers every column once, in consecutive beats
  logic [Cols-1:0] fallback_cols_q;
  logic [Cols-1:0] fallback_cols;
  logic fallback_beat;

  assign fallback_beat = hard_i.valid && hard_i.kind == BeatInject;
  assign fallback_cols = fallback_cols_q | (Cols'(1) << hard_i.col);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fallback_cols_q <= '0;
    end else if (fallback_beat) begin
      fallback_cols_q <= hard_i.last ? '0 : fallback_cols;
    end
  end

  `KAO_ASSERT_NEVER(FallbackColumnTwice, fallback_beat && fallback_cols_q[hard_i.col])
  `KAO_ASSERT(FallbackCoversColumns, fallback_beat && hard_i.last |-> &fallback_cols)
  `KAO_ASSERT(
      FallbackBeatsConsecutive,
      fallback_beat && !hard_i.last |=> hard_i.valid && hard_i.kind == BeatInject && hard_i.ctx == $past
      (hard_i.ctx))
`endif

  for (genvar c = 0; c < Contexts; c++) begin : g_checks
    // Check that the best pointer moves only at a selection, never during a pass
    `KAO_ASSERT(SwapOnlyAtSelection,
                best_ptr_q[c] != $past(
                    best_ptr_q[c]
                ) |-> $past(
                    select_valid
                ) && $past(
                    select_ctx
                ) == ctx_t'(c))
    `KAO_ASSERT_NEVER(FallbackAfterSolution,
                      select_valid && select_fallback && select_ctx == ctx_t'(c) && has_best_q[c])
    `KAO_ASSERT_NEVER(SwapDuringPass, select_swap[c] && hard_i.valid && hard_i.ctx == ctx_t'(c))
    `KAO_ASSERT_NEVER(CandidateIsBest, write_store_q[c][best_ptr_q[c]])

    // Check that the write of stage 3 lands before a swap or read of the context
    `KAO_ASSERT_NEVER(SwapDuringWrite, select_swap[c] && |write_store_q[c])
    `KAO_ASSERT_NEVER(ReadDuringWrite, rd_i && rd_ctx_i == ctx_t'(c) && |write_store_q[c])
    `KAO_ASSERT_NEVER(CorrReadDuringWrite, corr_best_rd[c] && |write_store_q[c])
    `KAO_ASSERT_NEVER(CorrReadMeetsCommit, corr_best_rd[c] && rd_i && rd_ctx_i == ctx_t'(c))

    // Check that kao_commit reads a context only once its committed set exists
    `KAO_ASSERT(ReadCommitted, rd_i && rd_ctx_i == ctx_t'(c) |-> committed_q[c])
    `KAO_ASSERT_NEVER(ReadDuringPass,
                      rd_i && rd_ctx_i == ctx_t'(c) && hard_i.valid && hard_i.ctx == ctx_t'(c))
    `KAO_ASSERT(SkipWithStart, win_skip_i[c] |-> win_start_i[c])

    // Check that only a skipped window reads a best store that no pass has written
    `KAO_ASSERT(ReadWritten, rd_i && rd_ctx_i == ctx_t'(c) && !zero_q[c] |-> written_q[c])
    `KAO_ASSERT(CorrReadWritten, corr_best_rd[c] |-> written_q[c])

    // Check that the solution stores of a context serve only that context
    // A write comes from a pass of the context, a read from its commit read, its
    // own copy or a phase-2 injection beat of the context.
    `KAO_ASSERT(StoreWriteOwnContext,
                store_req[c] && store_we[c] |-> $past(hard_i.valid && hard_i.ctx == ctx_t'(c)))
    `KAO_ASSERT(StoreReadOwnContext,
                store_req[c] && !store_we[c] |->
                (rd_i && rd_ctx_i == ctx_t'(c)) || xchg_req_i[c] ||
                (beat_i.valid && beat_i.corr && beat_i.kind == BeatInject &&
                 beat_i.ctx == ctx_t'(c)))
  end

endmodule
