// Correlated mode cover points

`include "kao_assert.svh"

// The cut points and the exchange depend on timing, so the reason for every phase-2 outcome is
// taken from the reference model, which reads it from the status beats of both bases.
module kao_cov_corr
  import kao_pkg::*;
  import kao_model_pkg::*;
  import kao_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  int unsigned seen_q[Bases];
  logic [Bases-1:0] valid_q;
  logic [Bases-1:0] zero_cut_q;
  no_phase2_e reason_q[Bases];
  phase2_e outcome_q[Bases];

  // Take the next window that the model has predicted or followed, one per basis and cycle
  always @(posedge clk_i) begin
    for (int basis = 0; basis < Bases; basis++) begin
      valid_q[basis] <= 1'b0;
      zero_cut_q[basis] <= 1'b0;
      if (sb != null && sb.model != null) begin
        if (sb.model.windows[basis].size() < seen_q[basis]) begin
          seen_q[basis] <= 0;
        end else if (sb.model.windows[basis].size() > seen_q[basis]) begin
          valid_q[basis]   <= 1'b1;
          reason_q[basis]  <= sb.model.windows[basis][seen_q[basis]].no_phase2;
          outcome_q[basis] <= sb.model.windows[basis][seen_q[basis]].phase2_outcome;
          zero_cut_q[basis] <= sb.model.windows[basis][seen_q[basis]].skipped &&
              sb.model.windows[basis][seen_q[basis]].status[28:27] != 2'b00;
          seen_q[basis]    <= seen_q[basis] + 1;
        end
      end
    end
  end

  // Fold both bases into one flag per outcome and reason
  logic [Phase2Cut:Phase2None] outcome;
  logic [NoPhase2BothCuts:NoPhase2None] reason;

  always_comb begin
    outcome = '0;
    reason  = '0;
    for (int basis = 0; basis < Bases; basis++) begin
      if (valid_q[basis]) begin
        outcome[outcome_q[basis]] = 1'b1;
        reason[reason_q[basis]]   = 1'b1;
      end
    end
  end

  // Cover every end of a phase 2
  `KAO_COVER(Phase2EndLower, outcome[Phase2Lower])
  `KAO_COVER(Phase2EndNotLower, outcome[Phase2NotLower])
  `KAO_COVER(Phase2EndRescue, outcome[Phase2Rescue])
  `KAO_COVER(Phase2EndCap, outcome[Phase2Cap])
  `KAO_COVER(Phase2EndCut, outcome[Phase2Cut])

  // Cover every reason for no phase 2
  `KAO_COVER(SkipModeClear, reason[NoPhase2ModeClear])
  `KAO_COVER(SkipAllZero, reason[NoPhase2AllZero])
  `KAO_COVER(SkipStoreErr, reason[NoPhase2StoreErr])
  `KAO_COVER(SkipTokenAllZero, reason[NoPhase2TokenAllZero])
  `KAO_COVER(SkipTokenNoPaired, reason[NoPhase2TokenNoPaired])
  `KAO_COVER(SkipTokenStoreErr, reason[NoPhase2TokenStoreErr])
  `KAO_COVER(SkipNoPartner, reason[NoPhase2NoPartner])
  `KAO_COVER(SkipPartnerCut, reason[NoPhase2PartnerCut])
  `KAO_COVER(SkipWatermark, reason[NoPhase2Watermark] || reason[NoPhase2BothCuts])
  `KAO_COVER(SkipDeadline, reason[NoPhase2Deadline] || reason[NoPhase2BothCuts])

  // Cover an all-zero window cut in its token wait
  `KAO_COVER(SkipAllZeroCut, |zero_cut_q)

endmodule

bind kao_top kao_cov_corr u_cov_corr (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
