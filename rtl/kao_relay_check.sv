// Committed read and store checks

`include "kao_assert.svh"

module kao_relay_check
  import kao_pkg::*;
#(
    parameter int unsigned CorrChecks = 1 + Contexts,
    localparam int unsigned StoreAddrW = $clog2(Cols),
    localparam int unsigned HardRamW = HardWordW + secded_check_width(HardWordW, EccSegmentW)
) (
    input logic clk_i,
    input logic rst_ni,

    // Committed hard decision read port
    input  logic                            rd_i,
    input  ctx_t                            rd_ctx_i,
    input  logic [     ColW-1:0]            rd_col_i,
    output logic [WinRounds-1:0][Lanes-1:0] rd_data_o,
    output logic                            rd_err_o,

    // Selection state and the solution store words of every context
    input logic [Contexts-1:0]               best_ptr_i,
    input logic [Contexts-1:0]               zero_i,
    input logic [Contexts-1:0]               written_i,
    input logic [Contexts-1:0][HardRamW-1:0] store_rdata_i,

    // Table read checks
    input logic                prior_read_i,
    input logic                prior_bad_i,
    input logic                prior_fixed_i,
    input ctx_t                prior_ctx_i,
    input logic [EccAddrW-1:0] prior_addr_i,
    input logic                strength_read_i,
    input logic                strength_bad_i,
    input logic                strength_fixed_i,
    input ctx_t                strength_ctx_i,
    input logic [EccAddrW-1:0] strength_addr_i,

    // Conditioning and best-store checks of the correlated exchange
    input logic   [CorrChecks-1:0]               corr_read_i,
    input logic   [CorrChecks-1:0]               corr_bad_i,
    input logic   [CorrChecks-1:0]               corr_fixed_i,
    input store_e [CorrChecks-1:0]               corr_store_i,
    input ctx_t   [CorrChecks-1:0]               corr_ctx_i,
    input logic   [CorrChecks-1:0][EccAddrW-1:0] corr_addr_i,
    input logic   [  Contexts-1:0]               corr_store_err_i,

    // Report and window flags
    output ecc_report_t                ecc_o,
    output logic        [Contexts-1:0] store_err_o
);

  localparam int unsigned HardSegments = (HardWordW + EccSegmentW - 1) / EccSegmentW;

  // Register the committed read
  logic read_valid_q;
  ctx_t read_ctx_q;
  logic read_ptr_q;
  logic read_zero_q;
  logic read_blank_q;
  logic [StoreAddrW-1:0] read_col_q;
  logic [HardRamW-1:0] read_rdata;
  logic [HardWordW-1:0] read_word;
  logic [HardSegments-1:0] read_corrected;
  logic [HardSegments-1:0] read_uncorrectable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_ctx_q   <= '0;
      read_ptr_q   <= 1'b0;
      read_zero_q  <= 1'b0;
      read_blank_q <= 1'b0;
      read_col_q   <= '0;
    end else begin
      read_valid_q <= rd_i;
      if (rd_i) begin
        read_ctx_q   <= rd_ctx_i;
        read_ptr_q   <= best_ptr_i[rd_ctx_i];
        read_zero_q  <= zero_i[rd_ctx_i];
        read_blank_q <= zero_i[rd_ctx_i] && !written_i[rd_ctx_i];
        read_col_q   <= StoreAddrW'(rd_col_i);
      end
    end
  end

  // Correct the committed word after the context select
  // The one decoder sits in the existing read cycle, so kao_commit sees the
  // corrected word with the same one-cycle latency as before.
  assign read_rdata = store_rdata_i[read_ctx_q];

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
  // counted and never raises rd_err_o. Its read is not checked while no pass
  // has been written to the store since reset, because the RAM then holds its
  // power-up content.
  localparam int unsigned CheckPrior = 0;
  localparam int unsigned CheckStrength = 1;
  localparam int unsigned CheckStore = 2;
  localparam int unsigned BaseChecks = 3;
  localparam int unsigned Checks = BaseChecks + CorrChecks;

  logic [Checks-1:0] word_read;
  logic [Checks-1:0] word_bad;
  logic [Checks-1:0] word_fixed;
  logic [Checks-1:0][EccAddrW-1:0] word_addr;
  store_e [Checks-1:0] word_store;
  ctx_t [Checks-1:0] word_ctx;

  always_comb begin
    word_read[CheckPrior] = prior_read_i;
    word_read[CheckStrength] = strength_read_i;
    word_read[CheckStore] = read_valid_q && !read_blank_q;
    word_bad[CheckPrior] = prior_bad_i;
    word_bad[CheckStrength] = strength_bad_i;
    word_bad[CheckStore] = |read_uncorrectable;
    word_fixed[CheckPrior] = prior_fixed_i;
    word_fixed[CheckStrength] = strength_fixed_i;
    word_fixed[CheckStore] = |read_corrected;
    word_addr[CheckPrior] = prior_addr_i;
    word_addr[CheckStrength] = strength_addr_i;
    word_addr[CheckStore] = EccAddrW'({read_ctx_q, read_ptr_q, read_col_q});
    word_store[CheckPrior] = StorePrior;
    word_store[CheckStrength] = StoreStrength;
    word_store[CheckStore] = StoreBest;
    word_ctx[CheckPrior] = prior_ctx_i;
    word_ctx[CheckStrength] = strength_ctx_i;
    word_ctx[CheckStore] = read_ctx_q;
    for (int unsigned index = 0; index < CorrChecks; index++) begin
      word_read[BaseChecks+index] = corr_read_i[index];
      word_bad[BaseChecks+index] = corr_bad_i[index];
      word_fixed[BaseChecks+index] = corr_fixed_i[index];
      word_addr[BaseChecks+index] = corr_addr_i[index];
      word_store[BaseChecks+index] = corr_store_i[index];
      word_ctx[BaseChecks+index] = corr_ctx_i[index];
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
        ecc_d.ctx   = CtxFieldW'(word_ctx[index]);
        ecc_d.addr  = word_addr[index];
      end
    end
    for (int index = Checks - 1; index >= 0; index--) begin
      if (word_bad[index]) begin
        ecc_d.store = word_store[index];
        ecc_d.ctx   = CtxFieldW'(word_ctx[index]);
        ecc_d.addr  = word_addr[index];
      end
    end

    // Flag the window of the context that read a bad table word
    store_err_d = corr_store_err_i;
    for (int unsigned c = 0; c < Contexts; c++) begin
      if ((word_bad[CheckPrior] && prior_ctx_i == ctx_t'(c)) ||
          (word_bad[CheckStrength] && strength_ctx_i == ctx_t'(c))) begin
        store_err_d[c] = 1'b1;
      end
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

  // Assertions

  `KAO_ASSERT_INIT(StoreAddrFits, CtxW + 1 + StoreAddrW <= EccAddrW && CtxW <= CtxFieldW)

  `KAO_ASSERT_KNOWN(EccKnown, ecc_o)
  `KAO_ASSERT_KNOWN(StoreErrKnown, store_err_o)

  // Check that every error flag comes with its report
  `KAO_ASSERT_CLK(ReadFlagsClearInReset, !rst_ni |-> !read_valid_q && !read_zero_q && !read_blank_q,
                 clk_i, 1'b1)
  `KAO_ASSERT(RdErrOnlyWithRead, rd_err_o |-> read_valid_q && !read_zero_q)
  `KAO_ASSERT(StoreErrReported, |store_err_o |-> ecc_o.uncorrectable != '0)
  `KAO_ASSERT(RdErrReported, rd_err_o |=> ecc_o.uncorrectable != '0)
  `KAO_ASSERT(ReportNamesFailure,
              ecc_o.corrected == '0 && ecc_o.uncorrectable == '0 |-> ecc_o == '0)

  // Check that a flagged context is the one the report names when it is alone
  `KAO_ASSERT(StoreErrNamesContext,
              $onehot(store_err_o) && ecc_o.uncorrectable == EccCountW'(1) |->
              store_err_o[ecc_o.ctx[CtxW-1:0]])

endmodule
