// ASAP7 DFFLQx4 model for Verilator

module DFFLQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  always_ff @(negedge CLK) begin
    Q <= D;
  end

endmodule
