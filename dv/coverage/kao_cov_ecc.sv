// Store check cover points

`include "kao_assert.svh"

module kao_cov_ecc
  import kao_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input ecc_report_t [EccUnits-1:0] ecc_i
);

  localparam int unsigned Stores = 10;

  // Fold the unit reports into one flag per store and kind
  logic [Stores-1:0] corrected;
  logic [Stores-1:0] detected;

  always_comb begin
    corrected = '0;
    detected  = '0;
    for (int unsigned unit = 0; unit < EccUnits; unit++) begin
      if (ecc_i[unit].uncorrectable != '0) begin
        detected[ecc_i[unit].store] = 1'b1;
      end else if (ecc_i[unit].corrected != '0) begin
        corrected[ecc_i[unit].store] = 1'b1;
      end
    end
  end

  `KAO_COVER(FifoCorrected, corrected[StoreFifo])
  `KAO_COVER(BestCorrected, corrected[StoreBest])
  `KAO_COVER(PriorCorrected, corrected[StorePrior])
  `KAO_COVER(StrengthCorrected, corrected[StoreStrength])
  `KAO_COVER(ObsCorrected, corrected[StoreObs])
  `KAO_COVER(FifoDetected, detected[StoreFifo])
  `KAO_COVER(BestDetected, detected[StoreBest])
  `KAO_COVER(PriorDetected, detected[StorePrior])
  `KAO_COVER(StrengthDetected, detected[StoreStrength])
  `KAO_COVER(ObsDetected, detected[StoreObs])
  `KAO_COVER(PostDetected, detected[StorePost])
  `KAO_COVER(LinePostDetected, detected[StoreLinePost])
  `KAO_COVER(LineMsgDetected, detected[StoreLineMsg])
  `KAO_COVER(MsgDetected, detected[StoreMsg])

endmodule

bind kao_top kao_cov_ecc u_cov_ecc (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .ecc_i (ecc_report)
);
