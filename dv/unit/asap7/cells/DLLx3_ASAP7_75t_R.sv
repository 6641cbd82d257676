// ASAP7 DLLx3 model for Verilator

module DLLx3_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  kao_cell_dll u_core (.Q(Q), .D(D), .CLK(CLK));

endmodule
