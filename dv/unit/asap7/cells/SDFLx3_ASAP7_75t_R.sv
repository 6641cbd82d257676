// ASAP7 SDFLx3 model for Verilator

module SDFLx3_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic SE,
    input  logic SI,
    input  logic CLK
);

  kao_cell_sdfl u_core (.QN(QN), .D(D), .SE(SE), .SI(SI), .CLK(CLK));

endmodule
