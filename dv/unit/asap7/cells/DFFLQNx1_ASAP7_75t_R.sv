// ASAP7 DFFLQNx1 model for Verilator

module DFFLQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);

  always_ff @(negedge CLK) begin
    QN <= ~D;
  end

endmodule
