// ASAP7 DHLx2 model for Verilator

module DHLx2_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  // Wake on the edges of D instead of describing a plain latch. Verilator
  // settles a plain latch before the flops sample, so a flop clocked on the
  // opening edge would take the new value instead of the held one.
  always_ff @(posedge CLK or posedge D or negedge D) begin
    if (CLK) begin
      Q <= D;
    end
  end

endmodule
