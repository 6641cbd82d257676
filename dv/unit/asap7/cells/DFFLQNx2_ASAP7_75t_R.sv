// ASAP7 DFFLQNx2 model for Verilator

module DFFLQNx2_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);

  always_ff @(negedge CLK) begin
    QN <= ~D;
  end

endmodule
