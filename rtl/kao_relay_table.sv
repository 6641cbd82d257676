// Prior and strength table access

`include "kao_assert.svh"

module kao_relay_table
  import kao_pkg::*;
#(
    // Address the tables by concatenated fields
    // The beat then reaches the macro address pins without an adder. Columns 12
    // to 15 of every basis are left unused.
    localparam int unsigned PriorAddrW = 1 + ColW,
    localparam int unsigned StrengthAddrW = 1 + SetW + ColW,
    localparam int unsigned PriorRamW = PriorPairWordW +
        secded_check_width(PriorPairWordW, EccSegmentW),
    localparam int unsigned StrengthRamW = StrengthWordW +
        secded_check_width(StrengthWordW, EccSegmentW)
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input cfg_write_t cfg_write_i,

    // Issue, stage 0
    input beat_t beat_i,

    // Prior table port
    output logic                  prior_req_o,
    output logic                  prior_we_o,
    output logic [PriorAddrW-1:0] prior_addr_o,
    output logic [ PriorRamW-1:0] prior_wdata_o,
    input  logic [ PriorRamW-1:0] prior_rdata_i,

    // Strength table port
    output logic                     strength_req_o,
    output logic                     strength_we_o,
    output logic [StrengthAddrW-1:0] strength_addr_o,
    output logic [ StrengthRamW-1:0] strength_wdata_o,
    input  logic [ StrengthRamW-1:0] strength_rdata_i,

    // Corrected words, stage 1
    output logic [PriorPairWordW-1:0] prior_word_o,
    output logic [ StrengthWordW-1:0] strength_word_o,

    // Read checks, stage 1
    output logic                prior_read_o,
    output logic                prior_bad_o,
    output logic                prior_fixed_o,
    output ctx_t                prior_ctx_o,
    output logic [EccAddrW-1:0] prior_check_addr_o,
    output logic                strength_read_o,
    output logic                strength_bad_o,
    output logic                strength_fixed_o,
    output ctx_t                strength_ctx_o,
    output logic [EccAddrW-1:0] strength_check_addr_o
);

  localparam int unsigned LanesPerPriorWord = ImageWordW / PriorByteW;
  localparam int unsigned PriorHalfWords = PriorWordsPerCol / 2;
  localparam int unsigned LanesPerStrengthWord = ImageWordW / StrengthW;
  localparam int unsigned PriorCheckW = PriorRamW - PriorPairWordW;
  localparam int unsigned StrengthCheckW = StrengthRamW - StrengthWordW;
  localparam int unsigned PriorSegments = (PriorPairWordW + EccSegmentW - 1) / EccSegmentW;
  localparam int unsigned StrengthSegments = (StrengthWordW + EccSegmentW - 1) / EccSegmentW;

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
  // Every block shares the one image, so the tables are addressed by the basis
  // of the beat's context.
  logic pass_beat;
  logic strength_read;
  basis_e beat_basis;

  assign pass_beat = beat_i.valid && beat_i.kind != BeatLayer;
  assign strength_read = pass_beat && beat_i.kind == BeatInject && beat_i.restart;
  assign beat_basis = ctx_basis(beat_i.ctx);

  assign prior_req_o = prior_write_q || pass_beat;
  assign prior_we_o = prior_write_q;
  assign prior_addr_o = prior_write_q ? prior_write_addr_q : {beat_basis, beat_i.col};
  assign prior_wdata_o = {prior_check, prior_line_q};

  assign strength_req_o = strength_write_q || strength_read;
  assign strength_we_o = strength_write_q;
  assign strength_addr_o = strength_write_q ? strength_write_addr_q :
      {beat_basis, beat_i.set, beat_i.col};
  assign strength_wdata_o = {strength_check, strength_line_q};

  // Correct the table words in stage 1
  // The decoder sits between the macro output and the injection operand
  // registers of kao_post. Injection takes the words in stage 1, so a stage
  // of its own here would lengthen every beat.
  logic [PriorSegments-1:0] prior_corrected;
  logic [PriorSegments-1:0] prior_uncorrectable;
  logic [StrengthSegments-1:0] strength_corrected;
  logic [StrengthSegments-1:0] strength_uncorrectable;

  kao_secded_dec #(
      .DataWidth(PriorPairWordW)
  ) u_prior_dec (
      .data_i         (prior_rdata_i[PriorPairWordW-1:0]),
      .check_i        (prior_rdata_i[PriorRamW-1:PriorPairWordW]),
      .data_o         (prior_word_o),
      .corrected_o    (prior_corrected),
      .uncorrectable_o(prior_uncorrectable)
  );

  kao_secded_dec #(
      .DataWidth(StrengthWordW)
  ) u_strength_dec (
      .data_i         (strength_rdata_i[StrengthWordW-1:0]),
      .check_i        (strength_rdata_i[StrengthRamW-1:StrengthWordW]),
      .data_o         (strength_word_o),
      .corrected_o    (strength_corrected),
      .uncorrectable_o(strength_uncorrectable)
  );

  // Keep the context and address of each table read for its check
  logic prior_read_q;
  logic strength_read_q;
  ctx_t prior_ctx_q;
  ctx_t strength_ctx_q;
  logic [PriorAddrW-1:0] prior_check_addr_q;
  logic [StrengthAddrW-1:0] strength_check_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prior_read_q <= 1'b0;
      strength_read_q <= 1'b0;
      prior_ctx_q <= '0;
      strength_ctx_q <= '0;
      prior_check_addr_q <= '0;
      strength_check_addr_q <= '0;
    end else begin
      prior_read_q <= pass_beat;
      strength_read_q <= strength_read;
      if (pass_beat) begin
        prior_ctx_q <= beat_i.ctx;
        prior_check_addr_q <= prior_addr_o;
      end
      if (strength_read) begin
        strength_ctx_q <= beat_i.ctx;
        strength_check_addr_q <= strength_addr_o;
      end
    end
  end

  assign prior_read_o = prior_read_q;
  assign prior_bad_o = prior_read_q && |prior_uncorrectable;
  assign prior_fixed_o = prior_read_q && |prior_corrected && !prior_bad_o;
  assign prior_ctx_o = prior_ctx_q;
  assign prior_check_addr_o = EccAddrW'(prior_check_addr_q);
  assign strength_read_o = strength_read_q;
  assign strength_bad_o = strength_read_q && |strength_uncorrectable;
  assign strength_fixed_o = strength_read_q && |strength_corrected && !strength_bad_o;
  assign strength_ctx_o = strength_ctx_q;
  assign strength_check_addr_o = EccAddrW'(strength_check_addr_q);

  // Mark the beat fields used elsewhere
  logic unused_inputs;
  assign unused_inputs = ^{beat_i.layer, beat_i.beat, beat_i.first, beat_i.last, beat_i.iter_first,
                           beat_i.iter_last, beat_i.iter_tag, beat_i.zero_msg, beat_i.fallback,
                           beat_i.corr, beat_i.slot};

  // Assertions

  `KAO_ASSERT_INIT(TableFieldsFit, Bases == 2 && StrengthSets == 2 ** SetW && Cols <= 2 ** ColW)
  `KAO_ASSERT_INIT(TableAddrFits, StrengthAddrW <= EccAddrW)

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

endmodule
