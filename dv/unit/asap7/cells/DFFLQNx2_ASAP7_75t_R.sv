// ASAP7 DFFLQNx2 model for Verilator

module DFFLQNx2_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);

  kao_cell_dfflqn u_core (.QN(QN), .D(D), .CLK(CLK));

endmodule
