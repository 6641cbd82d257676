// ASAP7 DFFASRHQNx1 model for Verilator

module DFFASRHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic RESETN,
    input  logic SETN,
    input  logic CLK
);

  logic set_active;
  logic reset_active;

  // Set wins over reset, as in the library table. Reset is qualified with
  // SETN so that releasing SETN while RESETN is low loads the reset value.
  assign set_active   = ~SETN;
  assign reset_active = SETN & ~RESETN;

  always_ff @(posedge CLK or posedge set_active or posedge reset_active) begin
    if (set_active) begin
      QN <= 1'b0;
    end else if (reset_active) begin
      QN <= 1'b1;
    end else begin
      QN <= ~D;
    end
  end

endmodule
