// Ingress cover points

`include "kao_assert.svh"

module kao_cov_ingress
  import kao_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic   [Bases-1:0] full_i,
    input logic               overflow_i,
    input logic               seq_fail_i,
    input logic               readout_seen_i,
    input logic               round_start_i,
    input logic               round_match_i,
    input basis_e             basis_i,
    input basis_e             mem_basis_i,
    input logic               final_i,
    input logic               last_i,
    input logic               run_i,
    input logic               accept_i,
    input logic               flag_i,
    input logic               flag_x_i,
    input logic               flag_seen_i,
    input logic   [Bases-1:0] flag_last_i,
    input logic   [Bases-1:0] last_valid_i,
    input logic   [Bases-1:0] last_empty_i
);

  // Classify the rejected beat by every rule it breaks
  logic after_readout;
  logic wrong_round;
  logic wrong_basis;
  logic wrong_last;
  logic wrong_final;

  always_comb begin
    after_readout = readout_seen_i;
    wrong_round   = !round_match_i;
    if (round_start_i && final_i) begin
      wrong_basis = basis_i != mem_basis_i;
      wrong_last  = !last_i;
      wrong_final = basis_i != mem_basis_i;
    end else if (round_start_i) begin
      wrong_basis = basis_i != BasisX;
      wrong_last  = last_i;
      wrong_final = 1'b0;
    end else begin
      wrong_basis = basis_i != BasisZ;
      wrong_last  = !last_i;
      wrong_final = final_i;
    end
  end

  // Cover a full FIFO and a dropped beat
  `KAO_COVER(FifoFull, |full_i)
  `KAO_COVER(Overflow, overflow_i)

  // Cover every kind of sequence error
  `KAO_COVER(SeqErrAfterReadout, seq_fail_i && after_readout)
  `KAO_COVER(SeqErrRound, seq_fail_i && !after_readout && wrong_round)
  `KAO_COVER(SeqErrBasis, seq_fail_i && !after_readout && wrong_basis)
  `KAO_COVER(SeqErrLast, seq_fail_i && !after_readout && wrong_last)
  `KAO_COVER(SeqErrFinal, seq_fail_i && !after_readout && wrong_final)

  // Cover the sequence errors of the last-round flag
  `KAO_COVER(SeqErrFlagOnReadout,
             seq_fail_i && !after_readout && round_start_i && final_i && flag_i)
  `KAO_COVER(SeqErrFlagMismatch,
             seq_fail_i && !after_readout && !round_start_i && flag_i != flag_x_i)
  `KAO_COVER(SeqErrAfterFlag,
             seq_fail_i && !after_readout && round_start_i && !final_i && flag_seen_i)

  // Track flagged beats and last-round updates since RUN
  logic flagged_q;
  logic [Bases-1:0] last_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flagged_q   <= 1'b0;
      last_seen_q <= '0;
    end else begin
      last_seen_q <= last_valid_i;
      if (run_i) begin
        flagged_q <= 1'b0;
      end else if (accept_i && flag_i) begin
        flagged_q <= 1'b1;
      end
    end
  end

  // Cover the other basis learning its last round from the flag, and a stream without it
  // A stream without the flag counts only once the other basis has a round, so that a STOP
  // before round 0 does not hit it.
  logic other_basis;
  logic other_set;
  assign other_basis = !mem_basis_i;
  assign other_set = last_valid_i[other_basis] && !last_seen_q[other_basis] &&
      !last_empty_i[other_basis];

  `KAO_COVER(LastFromFlag, |(flag_last_i & ~last_valid_i))
  `KAO_COVER(StreamWithoutFlag, other_set && !flagged_q)

endmodule

bind kao_ingress kao_cov_ingress u_cov (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .full_i        (full),
    .overflow_i    (overflow_fail),
    .seq_fail_i    (seq_fail),
    .readout_seen_i(readout_seen_q),
    .round_start_i (round_start),
    .round_match_i (beat_round == expect_round_q),
    .basis_i       (beat_basis),
    .mem_basis_i   (mem_basis_i),
    .final_i       (beat_final),
    .last_i        (syn_tlast_i),
    .run_i         (run_i),
    .accept_i      (accept),
    .flag_i        (beat_last),
    .flag_x_i      (flag_x_q),
    .flag_seen_i   (flag_seen_q),
    .flag_last_i   (flag_last),
    .last_valid_i  (last_valid_q),
    .last_empty_i  (last_empty_q)
);
