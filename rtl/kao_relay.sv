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
    output logic       solve_done_ctx_o,

    // Committed hard decision read port
    input  logic                            rd_i,
    input  logic                            rd_ctx_i,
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

    // Activity
    output logic [3:0] sram_access_o
);

  // Address the tables by concatenated fields
  // The beat then reaches the macro address pins without an adder. Columns 12
  // to 15 of every block are left unused.
  localparam int unsigned PriorAddrW = 1 + ColW;
  localparam int unsigned StrengthAddrW = 1 + SetW + ColW;
  localparam int unsigned PriorDepth = 2 ** PriorAddrW;
  localparam int unsigned StrengthDepth = 2 ** StrengthAddrW;
  localparam int unsigned StoreAddrW = $clog2(Cols);
  localparam int unsigned Stores = 2;
  localparam int unsigned LanesPerPriorWord = ImageWordW / PriorByteW;
  localparam int unsigned PriorHalfWords = PriorWordsPerCol / 2;
  localparam int unsigned LanesPerStrengthWord = ImageWordW / StrengthW;
  localparam int unsigned PriorCheckW = secded_check_width(PriorPairWordW, EccSegmentW);
  localparam int unsigned StrengthCheckW = secded_check_width(StrengthWordW, EccSegmentW);
  localparam int unsigned HardCheckW = secded_check_width(HardWordW, EccSegmentW);
  localparam int unsigned PriorSegments = (PriorPairWordW + EccSegmentW - 1) / EccSegmentW;
  localparam int unsigned StrengthSegments = (StrengthWordW + EccSegmentW - 1) / EccSegmentW;
  localparam int unsigned HardSegments = (HardWordW + EccSegmentW - 1) / EccSegmentW;
  localparam int unsigned PriorRamW = PriorPairWordW + PriorCheckW;
  localparam int unsigned StrengthRamW = StrengthWordW + StrengthCheckW;
  localparam int unsigned HardRamW = HardWordW + HardCheckW;

  // Assemble each table line before writing it
  logic [PriorPairWordW-1:0] prior_line_q, prior_line_d;
  logic [StrengthWordW-1:0] strength_line_q, strength_line_d;
  logic prior_write_d, prior_write_q;
  logic strength_write_d, strength_write_q;
  logic [PriorAddrW-1:0] prior_write_addr_d, prior_write_addr_q;
  logic [StrengthAddrW-1:0] strength_write_addr_d, strength_write_addr_q;

  always_comb begin
    prior_line_d = prior_line_q;
    strength_line_d = strength_line_q;
    prior_write_d = 1'b0;
    strength_write_d = 1'b0;
    prior_write_addr_d = {cfg_write_i.basis, cfg_write_i.col};
    strength_write_addr_d = {cfg_write_i.basis, cfg_write_i.set, cfg_write_i.col};

    // Keep only the lanes that exist, because a reduced-lane build still loads a 64-lane image
    if (cfg_write_i.valid && cfg_write_i.table_id == TablePrior) begin
      // Take lane 8w + b of Lambda from word w and of Lambda1 from word 8 + w
      for (int unsigned half = 0; half < 2; half++) begin
        for (int unsigned word = 0; word < PriorHalfWords; word++) begin
          for (int unsigned b = 0; b < LanesPerPriorWord; b++) begin
            if (cfg_write_i.word == 4'(half * PriorHalfWords + word) &&
                word * LanesPerPriorWord + b < Lanes) begin
              prior_line_d[half*PriorWordW+(word*LanesPerPriorWord+b)*PriorW+:PriorW] =
                  cfg_write_i.data[b*PriorByteW+:PriorW];
            end
          end
        end
      end
      prior_write_d = cfg_write_i.last;
    end

    if (cfg_write_i.valid && cfg_write_i.table_id == TableStrength) begin
      // Take lane 16w + b from nibble b of word w
      for (int unsigned word = 0; word < StrengthWordsPerCol; word++) begin
        for (int unsigned b = 0; b < LanesPerStrengthWord; b++) begin
          if (cfg_write_i.word == 4'(word) && word * LanesPerStrengthWord + b < Lanes) begin
            strength_line_d[(word*LanesPerStrengthWord+b)*StrengthW+:StrengthW] =
                cfg_write_i.data[b*StrengthW+:StrengthW];
          end
        end
      end
      strength_write_d = cfg_write_i.last;
    end
  end

  // Write a completed line in the cycle after its last word
  // The table address and write enable then come from flops, and the loader
  // outputs, which fan out across the block, stay off the macro pins.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prior_line_q <= '0;
      strength_line_q <= '0;
      prior_write_q <= 1'b0;
      strength_write_q <= 1'b0;
      prior_write_addr_q <= '0;
      strength_write_addr_q <= '0;
    end else begin
      prior_line_q <= prior_line_d;
      strength_line_q <= strength_line_d;
      prior_write_q <= prior_write_d;
      strength_write_q <= strength_write_d;
      prior_write_addr_q <= prior_write_addr_d;
      strength_write_addr_q <= strength_write_addr_d;
    end
  end

  // Encode the table lines
  logic [PriorCheckW-1:0] prior_check;
  logic [StrengthCheckW-1:0] strength_check;

  kao_secded_enc #(
      .DataWidth(PriorPairWordW)
  ) u_prior_enc (
      .data_i (prior_line_q),
      .check_o(prior_check)
  );

  kao_secded_enc #(
      .DataWidth(StrengthWordW)
  ) u_strength_enc (
      .data_i (strength_line_q),
      .check_o(strength_check)
  );

  // Read priors and strengths for pass beats in stage 0
  logic pass_beat;
  logic prior_req;
  logic strength_read;
  logic strength_req;
  logic [PriorAddrW-1:0] prior_addr;
  logic [StrengthAddrW-1:0] strength_addr;
  logic [PriorRamW-1:0] prior_rdata;
  logic [StrengthRamW-1:0] strength_rdata;

  assign pass_beat = beat_i.valid && beat_i.kind != BeatLayer;
  assign strength_read = pass_beat && beat_i.kind == BeatInject && beat_i.restart;
  assign prior_req = prior_write_q || pass_beat;
  assign strength_req = strength_write_q || strength_read;
  assign prior_addr = prior_write_q ? prior_write_addr_q : {beat_i.ctx, beat_i.col};
  assign strength_addr = strength_write_q ? strength_write_addr_q :
      {beat_i.ctx, beat_i.set, beat_i.col};

  kao_ram_1rw #(
      .Depth(PriorDepth),
      .Width(PriorRamW)
  ) u_prior (
      .clk_i  (clk_i),
      .req_i  (prior_req),
      .we_i   (prior_write_q),
      .addr_i (prior_addr),
      .wdata_i({prior_check, prior_line_q}),
      .rdata_o(prior_rdata)
  );

  kao_ram_1rw #(
      .Depth(StrengthDepth),
      .Width(StrengthRamW)
  ) u_strength (
      .clk_i  (clk_i),
      .req_i  (strength_req),
      .we_i   (strength_write_q),
      .addr_i (strength_addr),
      .wdata_i({strength_check, strength_line_q}),
      .rdata_o(strength_rdata)
  );

  // Correct the table words in stage 1
  // The decoder sits between the macro output and the injection operand
  // registers of kao_post. Injection takes the words in stage 1, so a stage
  // of its own here would lengthen every beat.
  logic [PriorPairWordW-1:0] prior_word;
  logic [StrengthWordW-1:0] strength_word;
  logic [PriorSegments-1:0] prior_corrected;
  logic [PriorSegments-1:0] prior_uncorrectable;
  logic [StrengthSegments-1:0] strength_corrected;
  logic [StrengthSegments-1:0] strength_uncorrectable;

  kao_secded_dec #(
      .DataWidth(PriorPairWordW)
  ) u_prior_dec (
      .data_i         (prior_rdata[PriorPairWordW-1:0]),
      .check_i        (prior_rdata[PriorRamW-1:PriorPairWordW]),
      .data_o         (prior_word),
      .corrected_o    (prior_corrected),
      .uncorrectable_o(prior_uncorrectable)
  );

  kao_secded_dec #(
      .DataWidth(StrengthWordW)
  ) u_strength_dec (
      .data_i         (strength_rdata[StrengthWordW-1:0]),
      .check_i        (strength_rdata[StrengthRamW-1:StrengthWordW]),
      .data_o         (strength_word),
      .corrected_o    (strength_corrected),
      .uncorrectable_o(strength_uncorrectable)
  );

  assign inj_prior_o = prior_word[PriorWordW-1:0];
  assign inj_prior1_o = prior_word[PriorPairWordW-1:PriorWordW];
  assign inj_strength_o = strength_word;

  // Keep the priors of solution and capture beats for stage 2
  logic hard_pass_s1_q;
  logic [PriorWordW-1:0] prior_s2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hard_pass_s1_q <= 1'b0;
      prior_s2_q <= '0;
    end else begin
      hard_pass_s1_q <= pass_beat && beat_i.kind != BeatInject;
      if (hard_pass_s1_q) begin
        prior_s2_q <= prior_word[PriorWordW-1:0];
      end
    end
  end

  // Keep two candidate stores per context, with roles swapped by the best pointer
  logic [Contexts-1:0] best_ptr_q, best_ptr_d;
  logic [Contexts-1:0] has_best_q, has_best_d;
  logic [Contexts-1:0] committed_q, committed_d;
  logic [Contexts-1:0] zero_q, zero_d;
  logic [Contexts-1:0][WeightW-1:0] best_weight_q, best_weight_d;
  logic [Contexts-1:0][Stores-1:0] store_req;
  logic [Contexts-1:0][Stores-1:0][StoreAddrW-1:0] store_addr;
  logic [HardCheckW-1:0] hard_check;
  logic [Contexts-1:0][Stores-1:0][HardRamW-1:0] store_rdata;

  // Look up the column bank in stage 1
  // The rotation select of every round is registered from the beat two
  // cycles ahead of its hard decisions, so the geometry lookup, the rotation
  // and the encoder each get a cycle of their own.
  logic [ColW-1:0] bank_col_s1_q;
  logic bank_ctx_s1_q;
  logic [WinRounds-1:0][SlotW-1:0] round_slot_d, round_slot_q;

  always_comb begin
    logic [SlotW-1:0] bank;
    bank = geom_i[bank_ctx_s1_q].col_bank[bank_col_s1_q];
    for (int unsigned q = 0; q < WinRounds; q++) begin
      round_slot_d[q] = SlotW'(q) + bank;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_col_s1_q <= '0;
      bank_ctx_s1_q <= 1'b0;
      round_slot_q  <= '0;
    end else begin
      bank_col_s1_q <= beat_i.col;
      bank_ctx_s1_q <= beat_i.ctx;
      round_slot_q  <= round_slot_d;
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
        write_store[c][k] = hard_i.valid && hard_i.ctx == c[0] && best_ptr_q[c] != k[0];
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
      for (int unsigned k = 0; k < Stores; k++) begin
        logic committed_read;
        logic corr_read;
        committed_read   = rd_i && rd_ctx_i == c[0] && best_ptr_q[c] == k[0];
        corr_read        = corr_best_rd[c] && best_ptr_q[c] == k[0];
        store_req[c][k]  = write_store_q[c][k] || committed_read || corr_read;
        store_addr[c][k] = write_store_q[c][k] ? write_col_q : StoreAddrW'(rd_col_i);
        if (corr_read) begin
          store_addr[c][k] = corr_best_col[c];
        end
      end
    end
  end

  for (genvar c = 0; c < Contexts; c++) begin : g_context
    for (genvar k = 0; k < Stores; k++) begin : g_store
      kao_ram_1rw #(
          .Depth(Cols),
          .Width(HardRamW)
      ) u_store (
          .clk_i  (clk_i),
          .req_i  (store_req[c][k]),
          .we_i   (write_store_q[c][k]),
          .addr_i (store_addr[c][k]),
          .wdata_i({hard_check, write_word_q}),
          .rdata_o(store_rdata[c][k])
      );
    end
  end

  // Conditioning stores, the copy and the phase-2 reads
  logic [Slots-1:0][Lanes-1:0] inj_d1;
  localparam int unsigned CorrChecks = 1 + Contexts;
  logic [CorrChecks-1:0] corr_read;
  logic [CorrChecks-1:0] corr_bad;
  logic [CorrChecks-1:0] corr_fixed;
  store_e [CorrChecks-1:0] corr_store;
  logic [CorrChecks-1:0][EccAddrW-1:0] corr_addr;
  logic [Contexts-1:0] corr_store_err;
  logic [1:0] corr_access;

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
      .check_addr_o  (corr_addr),
      .store_err_o   (corr_store_err),
      .sram_access_o (corr_access)
  );

  // Carry the pass tag along the weight pipeline
  typedef struct packed {
    logic valid;
    logic ctx;
    logic capture;
    logic fallback;
    logic corr;
    logic w1;
    logic last;
  } weight_tag_t;

  weight_tag_t tag_s3_q, tag_s4_q, tag_s5_q;

  // Mark the hard decisions of phase-2 passes, which arrive in stage 2
  logic corr_s1_q, corr_s2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_s1_q <= 1'b0;
      corr_s2_q <= 1'b0;
    end else begin
      corr_s1_q <= pass_beat && beat_i.corr;
      corr_s2_q <= corr_s1_q;
    end
  end

  // Weigh D1 under Lambda' in the phase-2 injection pass
  // Its beats send no hard decisions, so D1 from the best store takes their place in
  // stage 2, and the pass sum is kept as W1' instead of reaching a selection.
  logic w1_s1_q, w1_s2_q;
  logic w1_last_s1_q, w1_last_s2_q;
  logic w1_ctx_s1_q, w1_ctx_s2_q;
  logic [PriorWordW-1:0] prior_corr_s2_q;
  logic [PriorWordW-1:0] prior1_s2_q;
  logic [Slots-1:0][Lanes-1:0] cond_s2_q;
  logic [Slots-1:0][Lanes-1:0] d1_s2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w1_s1_q <= 1'b0;
      w1_s2_q <= 1'b0;
      w1_last_s1_q <= 1'b0;
      w1_last_s2_q <= 1'b0;
      w1_ctx_s1_q <= 1'b0;
      w1_ctx_s2_q <= 1'b0;
      prior_corr_s2_q <= '0;
      prior1_s2_q <= '0;
      cond_s2_q <= '0;
      d1_s2_q <= '0;
    end else begin
      w1_s1_q <= pass_beat && beat_i.corr && beat_i.kind == BeatInject;
      w1_s2_q <= w1_s1_q;
      w1_last_s1_q <= beat_i.last;
      w1_last_s2_q <= w1_last_s1_q;
      w1_ctx_s1_q <= beat_i.ctx;
      w1_ctx_s2_q <= w1_ctx_s1_q;
      cond_s2_q <= corr_s1_q ? inj_cond_o : '0;
      d1_s2_q <= w1_s1_q ? inj_d1 : '0;
      if (corr_s1_q) begin
        prior_corr_s2_q <= prior_word[PriorWordW-1:0];
        prior1_s2_q <= prior_word[PriorPairWordW-1:PriorWordW];
      end
    end
  end

  // Split the bits of a beat by their conditioning bit, Lambda1 where it is set
  logic weight_valid;
  logic [Slots-1:0][Lanes-1:0] weight_bits;
  logic [Slots-1:0][Lanes-1:0] weight_bits_lambda;
  logic [Slots-1:0][Lanes-1:0] weight_bits_lambda1;
  logic [PriorWordW-1:0] weight_prior;

  assign weight_valid = hard_i.valid || w1_s2_q;
  assign weight_bits = w1_s2_q ? d1_s2_q : hard_i.bits;
  assign weight_bits_lambda = weight_bits & ~cond_s2_q;
  assign weight_bits_lambda1 = weight_bits & cond_s2_q;
  assign weight_prior = w1_s2_q ? prior_corr_s2_q : prior_s2_q;

  logic [WeightW-1:0] beat_weight;
  logic [WeightW-1:0] beat_weight1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_s3_q <= '0;
      tag_s4_q <= '0;
      tag_s5_q <= '0;
    end else begin
      tag_s3_q.valid <= weight_valid;
      tag_s3_q.ctx <= w1_s2_q ? w1_ctx_s2_q : hard_i.ctx;
      tag_s3_q.capture <= hard_i.valid && hard_i.kind == BeatCapture;
      tag_s3_q.fallback <= hard_i.valid && hard_i.kind == BeatInject;
      tag_s3_q.corr <= corr_s2_q;
      tag_s3_q.w1 <= w1_s2_q;
      tag_s3_q.last <= w1_s2_q ? w1_last_s2_q : hard_i.last;
      tag_s4_q <= tag_s3_q;
      tag_s5_q <= tag_s4_q;
    end
  end

  // Weigh each beat in stages 2 to 4
  kao_relay_weight u_weight (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (weight_valid),
      .bits_i  (weight_bits_lambda),
      .prior_i (weight_prior),
      .weight_o(beat_weight)
  );

  kao_relay_weight u_weight1 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (weight_valid),
      .bits_i  (weight_bits_lambda1),
      .prior_i (prior1_s2_q),
      .weight_o(beat_weight1)
  );

  // Accumulate over the pass in stage 5
  logic [WeightW-1:0] weight_acc_q;
  logic [WeightW-1:0] pass_weight;
  weight_tag_t select_q;
  logic [WeightW-1:0] select_weight_q;
  logic [Contexts-1:0][WeightW-1:0] w1_weight_q;

  assign pass_weight = weight_acc_q + beat_weight + beat_weight1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_acc_q <= '0;
      select_q <= '0;
      select_weight_q <= '0;
      w1_weight_q <= '0;
    end else begin
      select_q <= '0;
      if (tag_s5_q.valid) begin
        weight_acc_q <= tag_s5_q.last ? '0 : pass_weight;
        if (tag_s5_q.last && !tag_s5_q.w1) begin
          select_q <= tag_s5_q;
          select_weight_q <= pass_weight;
        end
        if (tag_s5_q.last && tag_s5_q.w1) begin
          w1_weight_q[tag_s5_q.ctx] <= pass_weight;
        end
      end
    end
  end

  // Select in stage 6, then report the pass done
  logic [Contexts-1:0] select_swap;
  logic solve_done_q;
  logic solve_done_ctx_q;
  logic solve_corr_q;

  always_comb begin
    best_ptr_d = best_ptr_q;
    has_best_d = has_best_q;
    committed_d = committed_q;
    zero_d = zero_q;
    best_weight_d = best_weight_q;
    select_swap = '0;

    for (int unsigned c = 0; c < Contexts; c++) begin
      if (select_q.valid && select_q.ctx == c[0]) begin
        // Take a fallback without a weight. It never meets a solution, because
        // kao_sched stops capturing fallbacks once the window has one.
        if (select_q.capture || select_q.fallback) begin
          select_swap[c] = 1'b1;
          committed_d[c] = 1'b1;
        end else if (!has_best_q[c] || select_weight_q < best_weight_q[c]) begin
          select_swap[c] = 1'b1;
          has_best_d[c] = 1'b1;
          committed_d[c] = 1'b1;
          best_weight_d[c] = select_weight_q;
        end
      end

      // Commit phase 2 over a phase 1 without a solution or when W2 < W1', keeping the best
      if (select_q.valid && select_q.ctx == c[0] && select_q.corr) begin
        select_swap[c] = !has_best_q[c] || select_weight_q < w1_weight_q[c];
        has_best_d[c] = has_best_q[c];
        committed_d[c] = committed_q[c];
        best_weight_d[c] = best_weight_q[c];
      end

      if (select_swap[c]) begin
        best_ptr_d[c] = !best_ptr_q[c];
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
      best_weight_q <= '0;
      solve_done_q <= 1'b0;
      solve_done_ctx_q <= 1'b0;
      solve_corr_q <= 1'b0;
    end else begin
      best_ptr_q <= best_ptr_d;
      has_best_q <= has_best_d;
      committed_q <= committed_d;
      zero_q <= zero_d;
      best_weight_q <= best_weight_d;
      solve_done_q <= select_q.valid;
      solve_done_ctx_q <= select_q.ctx;
      solve_corr_q <= select_q.valid && select_q.corr && select_swap[select_q.ctx];
    end
  end

  assign solve_done_o = solve_done_q;
  assign solve_done_ctx_o = solve_done_ctx_q;
  assign solve_corr_o = solve_corr_q;

  // Serve the committed read port
  logic read_valid_q;
  logic read_ctx_q;
  logic read_ptr_q;
  logic read_zero_q;
  logic [StoreAddrW-1:0] read_col_q;
  logic [HardRamW-1:0] read_rdata;
  logic [HardWordW-1:0] read_word;
  logic [HardSegments-1:0] read_corrected;
  logic [HardSegments-1:0] read_uncorrectable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_ctx_q   <= 1'b0;
      read_ptr_q   <= 1'b0;
      read_zero_q  <= 1'b0;
      read_col_q   <= '0;
    end else begin
      read_valid_q <= rd_i;
      if (rd_i) begin
        read_ctx_q  <= rd_ctx_i;
        read_ptr_q  <= best_ptr_q[rd_ctx_i];
        read_zero_q <= zero_q[rd_ctx_i];
        read_col_q  <= StoreAddrW'(rd_col_i);
      end
    end
  end

  // Correct the committed word after the store select
  // The one decoder sits in the existing read cycle, so kao_commit sees the
  // corrected word with the same one-cycle latency as before.
  assign read_rdata = store_rdata[read_ctx_q][read_ptr_q];

  kao_secded_dec #(
      .DataWidth(HardWordW)
  ) u_store_dec (
      .data_i         (read_rdata[HardWordW-1:0]),
      .check_i        (read_rdata[HardRamW-1:HardWordW]),
      .data_o         (read_word),
      .corrected_o    (read_corrected),
      .uncorrectable_o(read_uncorrectable)
  );

  assign rd_data_o = read_zero_q ? '0 : read_word;
  assign rd_err_o  = read_valid_q && !read_zero_q && |read_uncorrectable;

  // Classify the words checked in this cycle
  // A skipped window reads its store but commits zeros, so its read is
  // counted and never raises rd_err_o.
  logic prior_check_q;
  logic strength_check_q;
  logic prior_ctx_q;
  logic strength_ctx_q;
  logic [PriorAddrW-1:0] prior_check_addr_q;
  logic [StrengthAddrW-1:0] strength_check_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prior_check_q <= 1'b0;
      strength_check_q <= 1'b0;
      prior_ctx_q <= 1'b0;
      strength_ctx_q <= 1'b0;
      prior_check_addr_q <= '0;
      strength_check_addr_q <= '0;
    end else begin
      prior_check_q <= pass_beat;
      strength_check_q <= strength_read;
      if (pass_beat) begin
        prior_ctx_q <= beat_i.ctx;
        prior_check_addr_q <= prior_addr;
      end
      if (strength_read) begin
        strength_ctx_q <= beat_i.ctx;
        strength_check_addr_q <= strength_addr;
      end
    end
  end

  typedef enum logic [2:0] {
    CheckPrior,
    CheckStrength,
    CheckStore
  } check_e;
  localparam int unsigned BaseChecks = 3;
  localparam int unsigned Checks = BaseChecks + CorrChecks;

  logic [Checks-1:0] word_read;
  logic [Checks-1:0] word_bad;
  logic [Checks-1:0] word_fixed;
  logic [Checks-1:0][EccAddrW-1:0] word_addr;
  store_e [Checks-1:0] word_store;

  always_comb begin
    word_read[CheckPrior] = prior_check_q;
    word_read[CheckStrength] = strength_check_q;
    word_read[CheckStore] = read_valid_q;
    word_bad[CheckPrior] = |prior_uncorrectable;
    word_bad[CheckStrength] = |strength_uncorrectable;
    word_bad[CheckStore] = |read_uncorrectable;
    word_fixed[CheckPrior] = |prior_corrected;
    word_fixed[CheckStrength] = |strength_corrected;
    word_fixed[CheckStore] = |read_corrected;
    word_addr[CheckPrior] = EccAddrW'(prior_check_addr_q);
    word_addr[CheckStrength] = EccAddrW'(strength_check_addr_q);
    word_addr[CheckStore] = EccAddrW'({read_ctx_q, read_ptr_q, read_col_q});
    word_store[CheckPrior] = StorePrior;
    word_store[CheckStrength] = StoreStrength;
    word_store[CheckStore] = StoreBest;
    for (int unsigned index = 0; index < CorrChecks; index++) begin
      word_read[BaseChecks+index] = corr_read[index];
      word_bad[BaseChecks+index] = corr_bad[index];
      word_fixed[BaseChecks+index] = corr_fixed[index];
      word_addr[BaseChecks+index] = corr_addr[index];
      word_store[BaseChecks+index] = corr_store[index];
    end
    word_bad &= word_read;
    word_fixed &= word_read & ~word_bad;
  end

  // Register the report, naming an uncorrectable word before a corrected one
  ecc_report_t ecc_d, ecc_q;
  logic [Contexts-1:0] store_err_d, store_err_q;

  always_comb begin
    ecc_d = '0;
    for (int unsigned index = 0; index < Checks; index++) begin
      ecc_d.corrected = ecc_d.corrected + EccCountW'(word_fixed[index]);
      ecc_d.uncorrectable = ecc_d.uncorrectable + EccCountW'(word_bad[index]);
    end
    for (int index = Checks - 1; index >= 0; index--) begin
      if (word_fixed[index] && word_bad == '0) begin
        ecc_d.store = word_store[index];
        ecc_d.addr  = word_addr[index];
      end
    end
    for (int index = Checks - 1; index >= 0; index--) begin
      if (word_bad[index]) begin
        ecc_d.store = word_store[index];
        ecc_d.addr  = word_addr[index];
      end
    end

    store_err_d = '0;
    for (int unsigned c = 0; c < Contexts; c++) begin
      store_err_d[c] = (word_bad[CheckPrior] && prior_ctx_q == c[0]) ||
          (word_bad[CheckStrength] && strength_ctx_q == c[0]) || corr_store_err[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_q <= '0;
      store_err_q <= '0;
    end else begin
      ecc_q <= ecc_d;
      store_err_q <= store_err_d;
    end
  end

  assign ecc_o = ecc_q;
  assign store_err_o = store_err_q;

  // Count enables of the six RAM instances, registered for the counter
  logic [3:0] access_d, access_q;

  always_comb begin
    access_d = 4'(prior_req) + 4'(strength_req) + 4'(corr_access);
    for (int unsigned c = 0; c < Contexts; c++) begin
      for (int unsigned k = 0; k < Stores; k++) begin
        access_d = access_d + 4'(store_req[c][k]);
      end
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
    select_q.last,
    select_q.w1,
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
    beat_i.fallback,
    beat_i.corr,
    beat_i.slot
  };

  // Assertions

  `KAO_ASSERT_INIT(TableFieldsFit, Bases == 2 && StrengthSets == 2 ** SetW && Cols <= 2 ** ColW)

  `KAO_ASSERT_INIT(StoreAddrFits, 2 + StoreAddrW <= EccAddrW && StrengthAddrW <= EccAddrW)

  `KAO_ASSERT_KNOWN(SolveDoneKnown, solve_done_o)
  `KAO_ASSERT_KNOWN(EccKnown, ecc_o)
  `KAO_ASSERT_KNOWN(StoreErrKnown, store_err_o)

  // Check that every error flag comes with its report
  `KAO_ASSERT(RdErrOnlyWithRead, rd_err_o |-> read_valid_q && !read_zero_q)
  `KAO_ASSERT(StoreErrReported, |store_err_o |-> ecc_o.uncorrectable != '0)
  `KAO_ASSERT(RdErrReported, rd_err_o |=> ecc_o.uncorrectable != '0)
  `KAO_ASSERT(ReportNamesFailure,
              ecc_o.corrected == '0 && ecc_o.uncorrectable == '0 |-> ecc_o == '0)
  `KAO_ASSERT_KNOWN(HardValidKnown, hard_i.valid)

  // Check that table lines complete in word order and never meet a pass read
  `KAO_ASSERT_NEVER(PriorWriteMeetsRead, prior_write_q && pass_beat)
  `KAO_ASSERT_NEVER(StrengthWriteMeetsRead, strength_write_q && strength_read)
`ifndef KAO_ASSERTIONS_OFF
  logic prior_last;
  logic strength_last;
  assign prior_last = cfg_write_i.valid && cfg_write_i.table_id == TablePrior && cfg_write_i.last;
  assign strength_last = cfg_write_i.valid && cfg_write_i.table_id == TableStrength &&
      cfg_write_i.last;

  `KAO_ASSERT(PriorLineComplete, prior_last |-> cfg_write_i.word == 4'(PriorWordsPerCol - 1))
  `KAO_ASSERT(StrengthLineComplete,
              strength_last |-> cfg_write_i.word == 4'(StrengthWordsPerCol - 1))
`endif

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
              hard_i.valid |-> round_slot_q[0] == geom_i[hard_i.ctx].col_bank[hard_i.col])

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
                    select_q.valid
                ) && $past(
                    select_q.ctx
                ) == 1'(c))
    `KAO_ASSERT_NEVER(FallbackAfterSolution,
                      select_q.valid && select_q.fallback && select_q.ctx == 1'(c) && has_best_q[c])
    `KAO_ASSERT_NEVER(SwapDuringPass, select_swap[c] && hard_i.valid && hard_i.ctx == 1'(c))
    `KAO_ASSERT_NEVER(CandidateIsBest, write_store_q[c][best_ptr_q[c]])

    // Check that the write of stage 3 lands before a swap or read of the context
    `KAO_ASSERT_NEVER(SwapDuringWrite, select_swap[c] && |write_store_q[c])
    `KAO_ASSERT_NEVER(ReadDuringWrite, rd_i && rd_ctx_i == 1'(c) && |write_store_q[c])
    `KAO_ASSERT_NEVER(CorrReadDuringWrite, corr_best_rd[c] && |write_store_q[c])
    `KAO_ASSERT_NEVER(CorrReadMeetsCommit, corr_best_rd[c] && rd_i && rd_ctx_i == 1'(c))

    // Check that kao_commit reads a context only once its committed set exists
    `KAO_ASSERT(ReadCommitted, rd_i && rd_ctx_i == 1'(c) |-> committed_q[c])
    `KAO_ASSERT_NEVER(ReadDuringPass,
                      rd_i && rd_ctx_i == 1'(c) && hard_i.valid && hard_i.ctx == 1'(c))
    `KAO_ASSERT(SkipWithStart, win_skip_i[c] |-> win_start_i[c])
  end

endmodule
