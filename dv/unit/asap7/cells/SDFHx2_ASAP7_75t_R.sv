// ASAP7 SDFHx2 model for Verilator

module SDFHx2_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic SE,
    input  logic SI,
    input  logic CLK
);

  kao_cell_sdfh u_core (.QN(QN), .D(D), .SE(SE), .SI(SI), .CLK(CLK));

endmodule
