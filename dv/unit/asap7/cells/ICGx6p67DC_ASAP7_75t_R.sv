// ASAP7 ICGx6p67DC model for Verilator

module ICGx6p67DC_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);

  kao_cell_icg u_core (.GCLK(GCLK), .ENA(ENA), .SE(SE), .CLK(CLK));

endmodule
