// ASAP7 DLLx1 model for Verilator

module DLLx1_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  kao_cell_dll u_core (.Q(Q), .D(D), .CLK(CLK));

endmodule
