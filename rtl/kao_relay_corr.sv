// Conditioning stores and the correlated copy

`include "kao_assert.svh"

module kao_relay_corr
  import kao_pkg::*;
#(
    localparam int unsigned StoreAddrW = $clog2(Cols),
    localparam int unsigned HardCheckW = secded_check_width(HardWordW, EccSegmentW),
    localparam int unsigned HardRamW   = HardWordW + HardCheckW,
    localparam int unsigned CorrChecks = 1 + Contexts
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input geom_t [Bases-1:0] geom_i,

    // Pass beats in stage 0, hard decisions in stage 2
    input beat_t                      beat_i,
    input hard_beat_t                 hard_i,
    input logic       [HardWordW-1:0] hard_word_i,
    input logic       [ Contexts-1:0] best_ptr_i,

    // Exchange with kao_sched
    input  logic [Contexts-1:0]                xchg_req_i,
    input  logic [Contexts-1:0]                xchg_token_i,
    input  logic [Contexts-1:0][WinRounds-1:0] xchg_shared_i,
    output logic [Contexts-1:0]                xchg_done_o,
    output logic [Contexts-1:0]                xchg_copy_o,
    input  logic [Contexts-1:0]                cond_held_i,

    // Reads of the best solution store, with the solution RAM word of each context
    output logic [Contexts-1:0]                 best_rd_o,
    output logic [Contexts-1:0][StoreAddrW-1:0] best_rd_col_o,
    input  logic [Contexts-1:0][  HardRamW-1:0] store_rdata_i,

    // Phase-2 injection operands, stage 1
    output logic [Slots-1:0][Lanes-1:0] inj_cond_o,
    output logic [Slots-1:0][Lanes-1:0] inj_d1_o,

    // Read checks, in the cycle after each read
    output logic   [CorrChecks-1:0]               check_read_o,
    output logic   [CorrChecks-1:0]               check_bad_o,
    output logic   [CorrChecks-1:0]               check_fixed_o,
    output store_e [CorrChecks-1:0]               check_store_o,
    output ctx_t   [CorrChecks-1:0]               check_ctx_o,
    output logic   [CorrChecks-1:0][EccAddrW-1:0] check_addr_o,
    output logic   [  Contexts-1:0]               store_err_o,

    // Activity per block
    output logic [Blocks-1:0][1:0] sram_access_o
);

  localparam int unsigned CheckCond = 0;
  localparam int unsigned CheckBest = 1;
  localparam int unsigned HardSegments = (HardWordW + EccSegmentW - 1) / EccSegmentW;

  typedef enum logic [1:0] {
    CopyIdle,
    CopyRead,
    CopyDrain,
    CopyFinish
  } copy_e;

  // Rotate a round-order word into slot order, round q of column j in slot (q + bank_j) mod 8
  function automatic logic [Slots-1:0][Lanes-1:0] slot_order(logic [HardWordW-1:0] word,
                                                             logic [SlotW-1:0] bank);
    logic [Slots-1:0][Lanes-1:0] slots;
    for (int unsigned q = 0; q < WinRounds; q++) begin
      slots[SlotW'(q)+bank] = word[q*Lanes+:Lanes];
    end
    return slots;
  endfunction

  // Keep per store and round whether a paired column has a set bit
  logic [Contexts-1:0][1:0][WinRounds-1:0] paired_q;
  logic [Contexts-1:0][WinRounds-1:0] paired_acc_q;
  logic [WinRounds-1:0] hard_paired;

  always_comb begin
    for (int unsigned q = 0; q < WinRounds; q++) begin
      hard_paired[q] = geom_i[ctx_basis(hard_i.ctx)].partner[hard_i.col].paired &&
          |hard_word_i[q*Lanes+:Lanes];
    end
  end

  // Collect a pass as it writes the candidate store
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      paired_q <= '0;
      paired_acc_q <= '0;
    end else if (hard_i.valid) begin
      if (hard_i.last) begin
        paired_q[hard_i.ctx][!best_ptr_i[hard_i.ctx]] <= paired_acc_q[hard_i.ctx] | hard_paired;
        paired_acc_q[hard_i.ctx] <= '0;
      end else begin
        paired_acc_q[hard_i.ctx] <= paired_acc_q[hard_i.ctx] | hard_paired;
      end
    end
  end

  // Decode the best-store word of each context in the cycle after its read
  logic [Contexts-1:0] best_read_q;
  logic [Contexts-1:0][StoreAddrW-1:0] best_col_q;
  logic [Contexts-1:0] best_ptr_q;
  logic [Contexts-1:0][HardRamW-1:0] best_rdata;
  logic [Contexts-1:0][HardWordW-1:0] best_word;
  logic [Contexts-1:0][HardSegments-1:0] best_corrected;
  logic [Contexts-1:0][HardSegments-1:0] best_uncorrectable;

  for (genvar c = 0; c < Contexts; c++) begin : g_best_dec
    assign best_rdata[c] = store_rdata_i[c];

    kao_secded_dec #(
        .DataWidth(HardWordW)
    ) u_dec (
        .data_i         (best_rdata[c][HardWordW-1:0]),
        .check_i        (best_rdata[c][HardRamW-1:HardWordW]),
        .data_o         (best_word[c]),
        .corrected_o    (best_corrected[c]),
        .uncorrectable_o(best_uncorrectable[c])
    );
  end

  // Copy the sender's D1 into the receiver's store, one receiver column per cycle
  // The receiver is always the other context of the sender's block.
  copy_e [Contexts-1:0] copy_q, copy_d;
  logic [Contexts-1:0][StoreAddrW-1:0] copy_col_q, copy_col_d;
  logic [Contexts-1:0] copy_send_q, copy_send_d;
  logic [Contexts-1:0] copy_err_q, copy_err_d;
  logic [Contexts-1:0] copy_rd;
  logic [Contexts-1:0][StoreAddrW-1:0] copy_rd_col;

  // Stage 1 holds the read, stage 2 the masked word for the write
  logic [Contexts-1:0] read_valid_q;
  logic [Contexts-1:0] read_done_q;
  logic [Contexts-1:0][StoreAddrW-1:0] read_col_q;
  logic [Contexts-1:0] write_valid_q;
  logic [Contexts-1:0][StoreAddrW-1:0] write_col_q;
  logic [Contexts-1:0][HardWordW-1:0] write_word_q;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      basis_e receiver;
      logic has_paired;
      receiver = ctx_basis(ctx_partner(ctx_t'(c)));
      has_paired = |(paired_q[c][best_ptr_i[c]] & xchg_shared_i[c]);

      copy_d[c] = copy_q[c];
      copy_col_d[c] = copy_col_q[c];
      copy_send_d[c] = copy_send_q[c];
      copy_err_d[c] = copy_err_q[c] || (read_valid_q[c] && read_done_q[c] &&
                                        |best_uncorrectable[c]);
      copy_rd[c] = 1'b0;
      copy_rd_col[c] = StoreAddrW'(geom_i[receiver].partner[copy_col_q[c]].col);
      xchg_done_o[c] = 1'b0;
      xchg_copy_o[c] = copy_send_q[c] && !copy_err_q[c];

      unique case (copy_q[c])
        // Decide copy or token from the flags, before any read
        CopyIdle: begin
          if (xchg_req_i[c]) begin
            copy_send_d[c] = !xchg_token_i[c] && has_paired;
            copy_err_d[c] = 1'b0;
            copy_col_d[c] = '0;
            copy_d[c] = copy_send_d[c] ? CopyRead : CopyFinish;
          end
        end

        // Read only the paired columns, the others are written as zero
        CopyRead: begin
          copy_rd[c] = geom_i[receiver].partner[copy_col_q[c]].paired;
          copy_col_d[c] = copy_col_q[c] + 1'b1;
          if (copy_col_q[c] == StoreAddrW'(Cols - 1)) begin
            copy_d[c] = CopyDrain;
          end
        end

        CopyDrain: begin
          if (!read_valid_q[c] && !write_valid_q[c]) begin
            copy_d[c] = CopyFinish;
          end
        end

        CopyFinish: begin
          xchg_done_o[c] = 1'b1;
          copy_d[c] = CopyIdle;
        end

        default: begin
          copy_d[c] = CopyIdle;
        end
      endcase

      // Drop the copy when kao_sched withdraws the request
      if (!xchg_req_i[c]) begin
        copy_d[c] = CopyIdle;
        copy_rd[c] = 1'b0;
        xchg_done_o[c] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= {Contexts{CopyIdle}};
      copy_col_q <= '0;
      copy_send_q <= '0;
      copy_err_q <= '0;
      read_valid_q <= '0;
      read_done_q <= '0;
      read_col_q <= '0;
      write_valid_q <= '0;
      write_col_q <= '0;
      write_word_q <= '0;
    end else begin
      copy_q <= copy_d;
      copy_col_q <= copy_col_d;
      copy_send_q <= copy_send_d;
      copy_err_q <= copy_err_d;
      for (int unsigned c = 0; c < Contexts; c++) begin
        read_valid_q[c] <= copy_q[c] == CopyRead && xchg_req_i[c];
        read_done_q[c] <= copy_rd[c];
        read_col_q[c] <= copy_col_q[c];
        write_valid_q[c] <= read_valid_q[c] && xchg_req_i[c];
        write_col_q[c] <= read_col_q[c];
        // Mask the rounds that the receiving window does not share
        for (int unsigned q = 0; q < WinRounds; q++) begin
          write_word_q[c][q*Lanes+:Lanes] <= read_done_q[c] && xchg_shared_i[c][q] ?
              best_word[c][q*Lanes+:Lanes] : '0;
        end
      end
    end
  end

  // Read D1 and the conditioning word for phase-2 passes in stage 0
  logic corr_pass;
  logic d1_read;

  assign corr_pass = beat_i.valid && beat_i.corr && beat_i.kind != BeatLayer;
  assign d1_read   = corr_pass && beat_i.kind == BeatInject;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      best_rd_o[c] = copy_rd[c] || (d1_read && beat_i.ctx == ctx_t'(c));
      best_rd_col_o[c] = copy_rd[c] ? copy_rd_col[c] : StoreAddrW'(beat_i.col);
    end
  end

  // Conditioning store of each context, written by the copy from the other context
  logic [Contexts-1:0] cond_req;
  logic [Contexts-1:0] cond_we;
  logic [Contexts-1:0][StoreAddrW-1:0] cond_addr;
  logic [Contexts-1:0][HardRamW-1:0] cond_wdata;
  logic [Contexts-1:0][HardRamW-1:0] cond_rdata;

  for (genvar c = 0; c < Contexts; c++) begin : g_cond
    localparam ctx_t Sender = ctx_partner(ctx_t'(c));
    logic [HardCheckW-1:0] check;

    kao_secded_enc #(
        .DataWidth(HardWordW)
    ) u_enc (
        .data_i (write_word_q[Sender]),
        .check_o(check)
    );

    assign cond_we[c] = write_valid_q[Sender] && xchg_req_i[Sender];
    assign cond_req[c] = cond_we[c] || (corr_pass && beat_i.ctx == ctx_t'(c));
    assign cond_addr[c] = cond_we[c] ? write_col_q[Sender] : StoreAddrW'(beat_i.col);
    assign cond_wdata[c] = {check, write_word_q[Sender]};

    kao_ram_1rw #(
        .Depth(Cols),
        .Width(HardRamW)
    ) u_store (
        .clk_i  (clk_i),
        .req_i  (cond_req[c]),
        .we_i   (cond_we[c]),
        .addr_i (cond_addr[c]),
        .wdata_i(cond_wdata[c]),
        .rdata_o(cond_rdata[c])
    );
  end

  // Decode the conditioning word in stage 1 and turn it into slot order
  logic pass_s1_q;
  logic d1_s1_q;
  ctx_t ctx_s1_q;
  logic [ColW-1:0] col_s1_q;
  logic [SlotW-1:0] bank_s1;
  logic [HardWordW-1:0] cond_word;
  logic [HardSegments-1:0] cond_corrected;
  logic [HardSegments-1:0] cond_uncorrectable;
  logic [HardRamW-1:0] cond_selected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_s1_q <= 1'b0;
      d1_s1_q   <= 1'b0;
      ctx_s1_q  <= '0;
      col_s1_q  <= '0;
    end else begin
      pass_s1_q <= corr_pass;
      d1_s1_q   <= d1_read;
      if (corr_pass) begin
        ctx_s1_q <= beat_i.ctx;
        col_s1_q <= beat_i.col;
      end
    end
  end

  assign cond_selected = cond_rdata[ctx_s1_q];
  assign bank_s1 = geom_i[ctx_basis(ctx_s1_q)].col_bank[col_s1_q];

  kao_secded_dec #(
      .DataWidth(HardWordW)
  ) u_cond_dec (
      .data_i         (cond_selected[HardWordW-1:0]),
      .check_i        (cond_selected[HardRamW-1:HardWordW]),
      .data_o         (cond_word),
      .corrected_o    (cond_corrected),
      .uncorrectable_o(cond_uncorrectable)
  );

  assign inj_cond_o = pass_s1_q ? slot_order(cond_word, bank_s1) : '0;
  assign inj_d1_o   = d1_s1_q ? slot_order(best_word[ctx_s1_q], bank_s1) : '0;

  // Report the checks of every read made in the cycle before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_read_q <= '0;
      best_col_q  <= '0;
      best_ptr_q  <= '0;
    end else begin
      best_read_q <= best_rd_o;
      for (int unsigned c = 0; c < Contexts; c++) begin
        if (best_rd_o[c]) begin
          best_col_q[c] <= best_rd_col_o[c];
          best_ptr_q[c] <= best_ptr_i[c];
        end
      end
    end
  end

  always_comb begin
    check_read_o[CheckCond] = pass_s1_q;
    check_bad_o[CheckCond] = pass_s1_q && |cond_uncorrectable;
    check_fixed_o[CheckCond] = pass_s1_q && |cond_corrected && !check_bad_o[CheckCond];
    check_store_o[CheckCond] = StoreCond;
    check_ctx_o[CheckCond] = ctx_s1_q;
    check_addr_o[CheckCond] = EccAddrW'({ctx_s1_q, col_s1_q});
    store_err_o = '0;
    if (check_bad_o[CheckCond]) begin
      store_err_o[ctx_s1_q] = 1'b1;
    end
    for (int unsigned c = 0; c < Contexts; c++) begin
      check_read_o[CheckBest+c] = best_read_q[c];
      check_bad_o[CheckBest+c] = best_read_q[c] && |best_uncorrectable[c];
      check_fixed_o[CheckBest+c] = best_read_q[c] && |best_corrected[c] &&
          !check_bad_o[CheckBest+c];
      check_store_o[CheckBest+c] = StoreBest;
      check_ctx_o[CheckBest+c] = ctx_t'(c);
      check_addr_o[CheckBest+c] = EccAddrW'({ctx_t'(c), best_ptr_q[c], ColW'(best_col_q[c])});
      if (check_bad_o[CheckBest+c]) begin
        store_err_o[c] = 1'b1;
      end
    end
  end

  // Count the enables of the conditioning stores of each block
  for (genvar b = 0; b < Blocks; b++) begin : g_access
    assign sram_access_o[b] = 2'(cond_req[2*b]) + 2'(cond_req[2*b+1]);
  end

  // Mark the beat and hard-decision fields used elsewhere
  logic unused_inputs;
  assign unused_inputs = ^{beat_i.layer, beat_i.beat, beat_i.first, beat_i.last, beat_i.iter_first,
                           beat_i.iter_last, beat_i.iter_tag, beat_i.zero_msg, beat_i.restart,
                           beat_i.set, beat_i.fallback, beat_i.slot, hard_i.kind, hard_i.bits};

  // Assertions

  `KAO_ASSERT_KNOWN(DoneKnown, xchg_done_o)
  `KAO_ASSERT_INIT(ContextsPerBlock, Contexts == Bases * Blocks)

  for (genvar c = 0; c < Contexts; c++) begin : g_checks
    // Check that a store is never written while its window still needs it
    `KAO_ASSERT_NEVER(WriteHeldStore, cond_we[c] && cond_held_i[c])
    `KAO_ASSERT_NEVER(WriteMeetsRead, cond_we[c] && corr_pass && beat_i.ctx == ctx_t'(c))
    `KAO_ASSERT(DoneWithReq, xchg_done_o[c] |-> xchg_req_i[c])
    `KAO_ASSERT_NEVER(CopyMeetsPass, copy_rd[c] && beat_i.valid && beat_i.ctx == ctx_t'(c))

    // Check that a store is written only by the copy of the other context of its
    // block and read only by a phase-2 pass of its own context
    `KAO_ASSERT(CondWriteFromPartner, cond_we[c] |-> xchg_req_i[ctx_partner(ctx_t'(c))])
    `KAO_ASSERT(CondReadOwnContext,
                cond_req[c] && !cond_we[c] |-> corr_pass && beat_i.ctx == ctx_t'(c))
    `KAO_ASSERT(BestReadOwnContext,
                best_rd_o[c] |-> xchg_req_i[c] || (d1_read && beat_i.ctx == ctx_t'(c)))
  end

`ifdef FORMAL
  // Single-expression forms for a later proof
  for (genvar c = 0; c < Contexts; c++) begin : g_formal
    WriteHeldStoreFormal :
    assert property (@(posedge clk_i) !rst_ni || !(cond_we[c] && cond_held_i[c]));
  end
`endif

endmodule
