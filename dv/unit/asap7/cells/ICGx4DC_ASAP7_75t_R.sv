// ASAP7 ICGx4DC model for Verilator

module ICGx4DC_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);

  kao_cell_icg u_core (.GCLK(GCLK), .ENA(ENA), .SE(SE), .CLK(CLK));

endmodule
