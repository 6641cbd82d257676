// ASAP7 DHLx3 model for Verilator

module DHLx3_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  kao_cell_dhl u_core (.Q(Q), .D(D), .CLK(CLK));

endmodule
