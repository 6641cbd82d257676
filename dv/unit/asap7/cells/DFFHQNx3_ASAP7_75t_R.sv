// ASAP7 DFFHQNx3 model for Verilator

module DFFHQNx3_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);

  kao_cell_dffhqn u_core (.QN(QN), .D(D), .CLK(CLK));

endmodule
