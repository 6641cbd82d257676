// ASAP7 DFFLQNx1 model for Verilator

module DFFLQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);

  kao_cell_dfflqn u_core (.QN(QN), .D(D), .CLK(CLK));

endmodule
