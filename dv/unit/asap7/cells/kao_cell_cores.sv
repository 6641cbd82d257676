// Sequential cell cores

module kao_cell_dffhqn (
    output logic QN,
    input  logic D,
    input  logic CLK
);

  always_ff @(posedge CLK) begin
    QN <= ~D;
  end

endmodule

module kao_cell_dfflqn (
    output logic QN,
    input  logic D,
    input  logic CLK
);

  always_ff @(negedge CLK) begin
    QN <= ~D;
  end

endmodule

module kao_cell_sdfh (
    output logic QN,
    input  logic D,
    input  logic SE,
    input  logic SI,
    input  logic CLK
);

  always_ff @(posedge CLK) begin
    QN <= ~(SE ? SI : D);
  end

endmodule

module kao_cell_sdfl (
    output logic QN,
    input  logic D,
    input  logic SE,
    input  logic SI,
    input  logic CLK
);

  always_ff @(negedge CLK) begin
    QN <= ~(SE ? SI : D);
  end

endmodule

module kao_cell_dhl (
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

module kao_cell_dll (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  // Wake on the edges of D for the same reason as in kao_cell_dhl
  always_ff @(negedge CLK or posedge D or negedge D) begin
    if (!CLK) begin
      Q <= D;
    end
  end

endmodule

module kao_cell_icg (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);

  logic enable_q;

  // Latch the enable while the clock is low
  always_latch begin
    if (!CLK) begin
      enable_q = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_q;

endmodule
