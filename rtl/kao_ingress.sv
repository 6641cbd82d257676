// Syndrome ingress and detector FIFOs

`include "kao_assert.svh"

module kao_ingress
  import kao_pkg::*;
#(
    parameter block_t Block = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Syndrome stream
    input  logic                syn_tvalid_i,
    output logic                syn_tready_o,
    input  logic [SynDataW-1:0] syn_tdata_i,
    input  logic [SynUserW-1:0] syn_tuser_i,
    input  logic                syn_tlast_i,

    // Control and configuration
    input logic               run_i,
    input logic               stop_i,
    input logic               running_i,
    input logic               nostall_i,
    input basis_e             mem_basis_i,
    input geom_t  [Bases-1:0] geom_i,

    // Round arrivals
    output logic                arrive_valid_o,
    output basis_e              arrive_basis_o,
    output logic   [RoundW-1:0] arrive_round_o,

    // End of stream per basis
    output logic [Bases-1:0]             last_valid_o,
    output logic [Bases-1:0]             last_empty_o,
    output logic [Bases-1:0][RoundW-1:0] last_round_o,
    output logic                         readout_o,

    // FIFO read port
    input  logic                fifo_rd_req_i,
    input  basis_e              fifo_rd_basis_i,
    input  logic   [RoundW-1:0] fifo_rd_round_i,
    output logic                fifo_rd_gnt_o,
    output logic   [  DetW-1:0] fifo_rd_data_o,
    output logic                fifo_rd_err_o,
    input  logic   [ Bases-1:0] fifo_free_i,

    // Read checks
    output ecc_report_t ecc_o,

    // Status
    output logic [Bases-1:0][FifoLevelW-1:0] fifo_level_o,
    output logic                             backpressure_o,
    output logic                             overflow_o,
    output logic                             seq_err_o,
    output logic                             halted_o,
    output logic                             round_done_o,
    output logic [      3:0]                 sram_access_o
);

  localparam int unsigned FifoDepth = Bases * FifoRounds;
  localparam int unsigned StreamLanes = SynDataW / Rows;
  localparam int unsigned FifoAddrFullW = FifoAddrW + 1;
  localparam int unsigned FifoCheckW = secded_check_width(DetW, EccSegmentW);
  localparam int unsigned FifoSegments = (DetW + EccSegmentW - 1) / EccSegmentW;

  // Beat fields
  logic [RoundW-1:0] beat_round;
  basis_e beat_basis;
  logic beat_final;
  logic beat_last;

  assign beat_round = syn_tuser_i[RoundW-1:0];
  assign beat_basis = basis_e'(syn_tuser_i[RoundW]);
  assign beat_final = syn_tuser_i[RoundW+1];
  assign beat_last  = syn_tuser_i[RoundW+2];

  // Sequence state
  logic [RoundW-1:0] expect_round_q;
  basis_e expect_basis_q;
  logic first_round_q;
  logic readout_seen_q;
  logic flag_x_q;
  logic flag_seen_q;
  logic halted_q;
  logic overflow_q;
  logic seq_err_q;
  logic [Bases-1:0][DetW-1:0] previous_q;

  // FIFO counters, in rounds modulo 65,536
  logic [Bases-1:0][RoundW-1:0] accepted_q;
  logic [Bases-1:0][RoundW-1:0] stored_q;
  logic [Bases-1:0][RoundW-1:0] freed_q;
  logic [Bases-1:0] any_round_q;
  logic [Bases-1:0][FifoLevelW-1:0] level;
  logic [Bases-1:0] full;

  // Write holding register
  logic hold_valid_q;
  basis_e hold_basis_q;
  logic [RoundW-1:0] hold_round_q;
  logic [DetW-1:0] hold_data_q;

  // End of stream
  logic [Bases-1:0] last_valid_q;
  logic [Bases-1:0] last_empty_q;
  logic [Bases-1:0][RoundW-1:0] last_round_q;
  logic readout_q;

  // Arrival pulse
  logic arrive_valid_q;
  basis_e arrive_basis_q;
  logic [RoundW-1:0] arrive_round_q;

  // Check the beat against the expected sequence
  logic round_start;
  logic seq_ok;
  logic offered;
  logic take;
  logic accept;
  logic seq_fail;
  logic overflow_fail;

  assign round_start = expect_basis_q == BasisX;

  always_comb begin
    seq_ok = !readout_seen_q && beat_round == expect_round_q;
    if (round_start && beat_final) begin
      seq_ok = seq_ok && beat_basis == mem_basis_i && syn_tlast_i && !beat_last;
    end else if (round_start) begin
      seq_ok = seq_ok && beat_basis == BasisX && !syn_tlast_i && !flag_seen_q;
    end else begin
      seq_ok = seq_ok && beat_basis == BasisZ && !beat_final && syn_tlast_i &&
          beat_last == flag_x_q;
    end
  end

  // Count FIFO levels
  // level_q follows accepted_q - freed_q in a register of its own, so TREADY
  // and the accept enables start from a 7-bit compare instead of a subtract.
  logic [Bases-1:0][FifoLevelW-1:0] level_q;
  logic [Bases-1:0] accept_basis;

  for (genvar basis = 0; basis < Bases; basis++) begin : g_level
    assign accept_basis[basis] = accept && beat_basis == basis_e'(basis);
    assign level[basis] = level_q[basis];
    assign full[basis] = level_q[basis] == FifoLevelW'(FifoRounds);
  end

  // Stall on the FIFO the next beat can go to
  // At the start of a round the beat may be the readout beat of the memory
  // basis, so both FIFOs are tested there to keep TREADY free of TUSER.
  logic stall;

  assign stall = round_start ? full[BasisX] | full[mem_basis_i] : full[BasisZ];

  assign syn_tready_o = running_i & (halted_q | nostall_i | !stall);

  assign offered = syn_tvalid_i & syn_tready_o;
  assign take = offered & !halted_q;
  assign seq_fail = take & !seq_ok;
  assign overflow_fail = take & seq_ok & full[beat_basis];
  assign accept = take & seq_ok & !full[beat_basis];

  // Form detectors
  logic [DetW-1:0] detectors;
  logic [DetW-1:0] measured;

  always_comb begin
    for (int unsigned row = 0; row < Rows; row++) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        logic live;
        logic bit_value;
        logic [$clog2(DetW)-1:0] index;
        logic [$clog2(SynDataW)-1:0] stream_index;
        index = $clog2(DetW)'(row * Lanes + lane);
        stream_index = $clog2(SynDataW)'(row * StreamLanes + lane);
        measured[index] = syn_tdata_i[stream_index];
        live = ZW'(lane) < geom_i[beat_basis].z && geom_i[beat_basis].row_beats[row] != '0;
        if (first_round_q) begin
          bit_value = beat_basis == mem_basis_i && geom_i[beat_basis].first_row_mask[row] &&
              measured[index];
        end else begin
          bit_value = measured[index] ^ previous_q[beat_basis][index];
        end
        detectors[index] = live & bit_value;
      end
    end
  end

  // Share the RAM between writes and reads
  // A held word is written when a new beat needs the register or no read
  // waits. Reads therefore wait only while beats arrive back to back, which
  // ends at the latest when the FIFOs fill.
  logic ram_write;
  logic ram_req;
  logic [FifoAddrFullW-1:0] ram_addr;

  assign ram_write = hold_valid_q & (take | !fifo_rd_req_i);
  assign fifo_rd_gnt_o = fifo_rd_req_i & !ram_write;
  assign ram_req = ram_write | fifo_rd_gnt_o;
  assign ram_addr = ram_write ? {hold_basis_q, hold_round_q[FifoAddrW-1:0]}
                              : {fifo_rd_basis_i, fifo_rd_round_i[FifoAddrW-1:0]};

  // Encode the held word on its way into the RAM
  logic [FifoCheckW-1:0] hold_check;
  logic [DetW+FifoCheckW-1:0] ram_rdata;

  kao_secded_enc #(
      .DataWidth(DetW)
  ) u_encode (
      .data_i (hold_data_q),
      .check_o(hold_check)
  );

  kao_ram_1rw #(
      .Depth(FifoDepth),
      .Width(DetW + FifoCheckW)
  ) u_fifo (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_write),
      .addr_i (ram_addr),
      .wdata_i({hold_check, hold_data_q}),
      .rdata_o(ram_rdata)
  );

  // Check and correct the word read in the cycle before
  logic read_valid_q;
  logic [FifoAddrFullW-1:0] read_addr_q;
  logic [DetW-1:0] read_data;
  logic [FifoSegments-1:0] read_corrected;
  logic [FifoSegments-1:0] read_uncorrectable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_addr_q  <= '0;
    end else begin
      read_valid_q <= fifo_rd_gnt_o;
      if (fifo_rd_gnt_o) begin
        read_addr_q <= ram_addr;
      end
    end
  end

  kao_secded_dec #(
      .DataWidth(DetW)
  ) u_decode (
      .data_i         (ram_rdata[DetW-1:0]),
      .check_i        (ram_rdata[DetW+:FifoCheckW]),
      .data_o         (read_data),
      .corrected_o    (read_corrected),
      .uncorrectable_o(read_uncorrectable)
  );

  // Register the corrected word and its report
  logic [DetW-1:0] checked_data_q;
  logic checked_err_q;
  ecc_report_t ecc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_data_q <= '0;
      checked_err_q <= 1'b0;
      ecc_q <= '0;
    end else begin
      if (read_valid_q) begin
        checked_data_q <= read_data;
      end
      checked_err_q <= read_valid_q && |read_uncorrectable;
      ecc_q <= '0;
      if (read_valid_q && |read_uncorrectable) begin
        ecc_q.uncorrectable <= EccCountW'(1);
      end else if (read_valid_q && |read_corrected) begin
        ecc_q.corrected <= EccCountW'(1);
      end
      if (read_valid_q && (|read_uncorrectable || |read_corrected)) begin
        ecc_q.store <= StoreFifo;
        ecc_q.ctx   <= CtxFieldW'({Block, read_addr_q[FifoAddrFullW-1]});
        ecc_q.addr  <= EccAddrW'(read_addr_q);
      end
    end
  end

  assign fifo_rd_data_o = checked_data_q;
  assign fifo_rd_err_o = checked_err_q;
  assign ecc_o = ecc_q;

  // Update the sequence, errors and holding register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_round_q <= '0;
      expect_basis_q <= BasisX;
      first_round_q <= 1'b1;
      readout_seen_q <= 1'b0;
      flag_x_q <= 1'b0;
      flag_seen_q <= 1'b0;
      halted_q <= 1'b0;
      overflow_q <= 1'b0;
      seq_err_q <= 1'b0;
      previous_q <= '0;
      hold_valid_q <= 1'b0;
      hold_basis_q <= BasisX;
      hold_round_q <= '0;
      hold_data_q <= '0;
    end else if (run_i) begin
      expect_round_q <= '0;
      expect_basis_q <= BasisX;
      first_round_q <= 1'b1;
      readout_seen_q <= 1'b0;
      flag_x_q <= 1'b0;
      flag_seen_q <= 1'b0;
      halted_q <= 1'b0;
      overflow_q <= 1'b0;
      seq_err_q <= 1'b0;
      previous_q <= '0;
      hold_valid_q <= 1'b0;
    end else begin
      // Advance the expected beat
      if (accept) begin
        previous_q[beat_basis] <= measured;
        if (syn_tlast_i) begin
          expect_round_q <= expect_round_q + RoundW'(1);
          expect_basis_q <= BasisX;
          first_round_q <= 1'b0;
          readout_seen_q <= beat_final;
          flag_seen_q <= beat_last;
        end else begin
          expect_basis_q <= BasisZ;
          flag_x_q <= beat_last;
        end
      end

      // Halt on the first error
      if (seq_fail) begin
        seq_err_q <= 1'b1;
        halted_q  <= 1'b1;
      end
      if (overflow_fail) begin
        overflow_q <= 1'b1;
        halted_q   <= 1'b1;
      end

      // Hold the detector word until the RAM is free
      if (accept) begin
        hold_valid_q <= 1'b1;
        hold_basis_q <= beat_basis;
        hold_round_q <= beat_round;
        hold_data_q  <= detectors;
      end else if (ram_write) begin
        hold_valid_q <= 1'b0;
      end
    end
  end

  // Count FIFO rounds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      stored_q <= '0;
      freed_q <= '0;
      any_round_q <= '0;
      level_q <= '0;
    end else if (run_i) begin
      accepted_q <= '0;
      stored_q <= '0;
      freed_q <= '0;
      any_round_q <= '0;
      level_q <= '0;
    end else begin
      for (int unsigned basis = 0; basis < Bases; basis++) begin
        level_q[basis] <= level_q[basis] + FifoLevelW'(accept_basis[basis])
            - FifoLevelW'(fifo_free_i[basis]);
        if (accept_basis[basis]) begin
          accepted_q[basis]  <= accepted_q[basis] + RoundW'(1);
          any_round_q[basis] <= 1'b1;
        end
        if (ram_write && hold_basis_q == basis_e'(basis)) begin
          stored_q[basis] <= stored_q[basis] + RoundW'(1);
        end
        if (fifo_free_i[basis]) begin
          freed_q[basis] <= freed_q[basis] + RoundW'(1);
        end
      end
    end
  end

  // Set the last rounds from the flag, the readout round or STOP
  // The flag counts only on the beat of the other basis, because the memory
  // basis still ends with the readout round.
  logic [Bases-1:0] flag_last;

  for (genvar basis = 0; basis < Bases; basis++) begin : g_flag
    assign flag_last[basis] = accept_basis[basis] && beat_last && basis_e'(basis) != mem_basis_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= '0;
      last_empty_q <= '0;
      last_round_q <= '0;
      readout_q <= 1'b0;
    end else if (run_i) begin
      last_valid_q <= '0;
      last_empty_q <= '0;
      last_round_q <= '0;
      readout_q <= 1'b0;
    end else begin
      if (accept && beat_final) begin
        readout_q <= 1'b1;
      end

      for (int unsigned basis = 0; basis < Bases; basis++) begin
        if (!last_valid_q[basis]) begin
          if (accept && beat_final) begin
            last_valid_q[basis] <= 1'b1;
            if (basis_e'(basis) == mem_basis_i) begin
              last_round_q[basis] <= beat_round;
            end else begin
              last_round_q[basis] <= beat_round - RoundW'(1);
              last_empty_q[basis] <= first_round_q;
            end
          end else if (flag_last[basis]) begin
            last_valid_q[basis] <= 1'b1;
            last_empty_q[basis] <= 1'b0;
            last_round_q[basis] <= beat_round;
          end else if (stop_i) begin
            // Count a beat accepted with STOP, because STOP is taken while still RUNNING
            last_valid_q[basis] <= 1'b1;
            last_empty_q[basis] <= !any_round_q[basis] && !accept_basis[basis];
            last_round_q[basis] <= accept_basis[basis] ? accepted_q[basis]
                                                       : accepted_q[basis] - RoundW'(1);
          end
        end
      end
    end
  end

  // Signal arrival once the word is in the RAM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_valid_q <= 1'b0;
      arrive_basis_q <= BasisX;
      arrive_round_q <= '0;
    end else begin
      arrive_valid_q <= ram_write & !run_i;
      if (ram_write) begin
        arrive_basis_q <= hold_basis_q;
        arrive_round_q <= hold_round_q;
      end
    end
  end

  // Register the activity counts for the counter adders
  logic round_done_q;
  logic ram_access_q;
  logic backpressure_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_done_q   <= 1'b0;
      ram_access_q   <= 1'b0;
      backpressure_q <= 1'b0;
    end else begin
      round_done_q   <= accept & syn_tlast_i;
      ram_access_q   <= ram_req & !run_i;
      backpressure_q <= syn_tvalid_i & !syn_tready_o & running_i & !halted_q;
    end
  end

  assign arrive_valid_o = arrive_valid_q;
  assign arrive_basis_o = arrive_basis_q;
  assign arrive_round_o = arrive_round_q;
  assign last_valid_o = last_valid_q;
  assign last_empty_o = last_empty_q;
  assign last_round_o = last_round_q;
  assign readout_o = readout_q;
  assign fifo_level_o = level;
  assign backpressure_o = backpressure_q;
  assign overflow_o = overflow_q;
  assign seq_err_o = seq_err_q;
  assign halted_o = halted_q;
  assign round_done_o = round_done_q;
  assign sram_access_o = 4'(ram_access_q);

  // Check FIFO invariants
  for (genvar basis = 0; basis < Bases; basis++) begin : g_check
    logic [RoundW-1:0] stored_level;
    logic [RoundW-1:0] read_offset;
    assign stored_level = stored_q[basis] - freed_q[basis];
    assign read_offset  = fifo_rd_round_i - freed_q[basis];

    `KAO_ASSERT(LevelMatches, level_q[basis] == FifoLevelW'(accepted_q[basis] - freed_q[basis]))
    `KAO_ASSERT(LevelInRange,
                level[basis] <= FifoLevelW'(FifoRounds) &&
        accepted_q[basis] - freed_q[basis] <= RoundW'(FifoRounds))
    `KAO_ASSERT_NEVER(WriteWhenFull, accept && beat_basis == basis_e'(basis) && full[basis])
    `KAO_ASSERT_NEVER(FreeWhenEmpty, fifo_free_i[basis] && stored_level == '0)
    `KAO_ASSERT(ReadStoredRound,
                fifo_rd_gnt_o && fifo_rd_basis_i == basis_e'(basis) |-> read_offset < stored_level)
    `KAO_ASSERT(MemoryLastNotFlagged,
                $rose(
                    last_valid_q[basis]
                ) && basis_e'(basis) == mem_basis_i |-> $past(
                    accept && beat_final || stop_i
                ))
  end

  `KAO_ASSERT_NEVER(StallOverflow, overflow_fail && !nostall_i)
  `KAO_ASSERT(GrantOnlyWithoutWrite, fifo_rd_gnt_o |-> fifo_rd_req_i && !ram_write)
  `KAO_ASSERT(HeldWordWritten, hold_valid_q && take |-> ram_write)
  `KAO_ASSERT(ReadyLowUnlessRunning, !running_i |-> !syn_tready_o)
  // RUN is taken in IDLE, so no beat is accepted or stalled while it clears the counts
  `KAO_ASSERT(RunOnlyWhenIdle, run_i |-> !running_i)
  `KAO_ASSERT(OnlyReadoutAfterFlag, flag_seen_q && accept |-> beat_final)
  `KAO_ASSERT(LastHeldUntilRun, ($past(last_valid_q) & ~last_valid_q) != '0 |-> $past(run_i))
  `KAO_ASSERT_KNOWN(ReadyKnown, syn_tready_o)
  `KAO_ASSERT(ResetValues,
              $rose(rst_ni)
              |-> !halted_q && !overflow_q && !seq_err_q && !hold_valid_q && last_valid_q == '0)
  `KAO_ASSERT(ReportOnlyAfterRead, ecc_q != '0 |-> $past(read_valid_q))
  `KAO_ASSERT(ErrorOnlyAfterRead, checked_err_q |-> $past(read_valid_q))
  `KAO_ASSERT(ErrorReported, checked_err_q == (ecc_q.uncorrectable != '0))
  `KAO_ASSERT_INIT(FifoShape, FifoRounds == 2 ** FifoAddrW)
  `KAO_ASSERT_INIT(AddressFitsReport, FifoAddrFullW <= EccAddrW)

endmodule
