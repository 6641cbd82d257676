// Sequential cell check

`timescale 1ns / 10ps

module kao_cell_check_tb;

  localparam integer Steps = 40000;

  logic clk;
  logic data;
  logic reset_n;
  logic set_n;
  logic enable;
  logic scan_enable;
  logic scan_in;
  logic [31:0] state = 32'h2545_f491;
  logic [3:0] pick;

  wire [7:0] rise_q;
  wire [7:0] fall_q;
  wire [5:0] latch_q;
  wire asr_qn;
  wire [9:0] gclk;
  wire free_q;
  wire gated_q;
  wire return_q;
  wire high_q;
  wire low_q;

  // Flops on the rising edge
  DFFHQNx1_ASAP7_75t_R u_dffhqnx1 (.QN(rise_q[7]), .D(data), .CLK(clk));
  DFFHQNx2_ASAP7_75t_R u_dffhqnx2 (.QN(rise_q[6]), .D(data), .CLK(clk));
  DFFHQNx3_ASAP7_75t_R u_dffhqnx3 (.QN(rise_q[5]), .D(data), .CLK(clk));
  DFFHQx4_ASAP7_75t_R u_dffhqx4 (.Q(rise_q[4]), .D(data), .CLK(clk));
  SDFHx1_ASAP7_75t_R u_sdfhx1 (.QN(rise_q[3]), .D(data), .SE(scan_enable), .SI(scan_in), .CLK(clk));
  SDFHx2_ASAP7_75t_R u_sdfhx2 (.QN(rise_q[2]), .D(data), .SE(scan_enable), .SI(scan_in), .CLK(clk));
  SDFHx3_ASAP7_75t_R u_sdfhx3 (.QN(rise_q[1]), .D(data), .SE(scan_enable), .SI(scan_in), .CLK(clk));
  SDFHx4_ASAP7_75t_R u_sdfhx4 (.QN(rise_q[0]), .D(data), .SE(scan_enable), .SI(scan_in), .CLK(clk));

  // Flops on the falling edge
  DFFLQNx1_ASAP7_75t_R u_dfflqnx1 (.QN(fall_q[7]), .D(data), .CLK(clk));
  DFFLQNx2_ASAP7_75t_R u_dfflqnx2 (.QN(fall_q[6]), .D(data), .CLK(clk));
  DFFLQNx3_ASAP7_75t_R u_dfflqnx3 (.QN(fall_q[5]), .D(data), .CLK(clk));
  DFFLQx4_ASAP7_75t_R u_dfflqx4 (.Q(fall_q[4]), .D(data), .CLK(clk));
  SDFLx1_ASAP7_75t_R u_sdflx1 (.QN(fall_q[3]), .D(data), .SE(scan_enable), .SI(scan_in), .CLK(clk));
  SDFLx2_ASAP7_75t_R u_sdflx2 (.QN(fall_q[2]), .D(data), .SE(scan_enable), .SI(scan_in), .CLK(clk));
  SDFLx3_ASAP7_75t_R u_sdflx3 (.QN(fall_q[1]), .D(data), .SE(scan_enable), .SI(scan_in), .CLK(clk));
  SDFLx4_ASAP7_75t_R u_sdflx4 (.QN(fall_q[0]), .D(data), .SE(scan_enable), .SI(scan_in), .CLK(clk));

  // Latches
  DHLx1_ASAP7_75t_R u_dhlx1 (.Q(latch_q[5]), .D(data), .CLK(clk));
  DHLx2_ASAP7_75t_R u_dhlx2 (.Q(latch_q[4]), .D(data), .CLK(clk));
  DHLx3_ASAP7_75t_R u_dhlx3 (.Q(latch_q[3]), .D(data), .CLK(clk));
  DLLx1_ASAP7_75t_R u_dllx1 (.Q(latch_q[2]), .D(data), .CLK(clk));
  DLLx2_ASAP7_75t_R u_dllx2 (.Q(latch_q[1]), .D(data), .CLK(clk));
  DLLx3_ASAP7_75t_R u_dllx3 (.Q(latch_q[0]), .D(data), .CLK(clk));

  // Flop with set and reset
  DFFASRHQNx1_ASAP7_75t_R u_dffasrhqnx1 (
      .QN    (asr_qn),
      .D     (data),
      .RESETN(reset_n),
      .SETN  (set_n),
      .CLK   (clk)
  );

  // Clock gates
  ICGx1_ASAP7_75t_R u_icgx1 (.GCLK(gclk[9]), .ENA(enable), .SE(scan_enable), .CLK(clk));
  ICGx2_ASAP7_75t_R u_icgx2 (.GCLK(gclk[8]), .ENA(enable), .SE(scan_enable), .CLK(clk));
  ICGx2p67DC_ASAP7_75t_R u_icgx2p67dc (.GCLK(gclk[7]), .ENA(enable), .SE(scan_enable), .CLK(clk));
  ICGx3_ASAP7_75t_R u_icgx3 (.GCLK(gclk[6]), .ENA(enable), .SE(scan_enable), .CLK(clk));
  ICGx4DC_ASAP7_75t_R u_icgx4dc (.GCLK(gclk[5]), .ENA(enable), .SE(scan_enable), .CLK(clk));
  ICGx4_ASAP7_75t_R u_icgx4 (.GCLK(gclk[4]), .ENA(enable), .SE(scan_enable), .CLK(clk));
  ICGx5_ASAP7_75t_R u_icgx5 (.GCLK(gclk[3]), .ENA(enable), .SE(scan_enable), .CLK(clk));
  ICGx5p33DC_ASAP7_75t_R u_icgx5p33dc (.GCLK(gclk[2]), .ENA(enable), .SE(scan_enable), .CLK(clk));
  ICGx6p67DC_ASAP7_75t_R u_icgx6p67dc (.GCLK(gclk[1]), .ENA(enable), .SE(scan_enable), .CLK(clk));
  ICGx8DC_ASAP7_75t_R u_icgx8dc (.GCLK(gclk[0]), .ENA(enable), .SE(scan_enable), .CLK(clk));

  // Cross the gated and the free clock both ways
  DFFHQx4_ASAP7_75t_R u_free (.Q(free_q), .D(data), .CLK(clk));
  DFFHQx4_ASAP7_75t_R u_gated (.Q(gated_q), .D(free_q), .CLK(gclk[9]));
  DFFHQx4_ASAP7_75t_R u_return (.Q(return_q), .D(gated_q), .CLK(clk));

  // Sample each latch with a flop on its opening edge
  DFFHQx4_ASAP7_75t_R u_high (.Q(high_q), .D(latch_q[5]), .CLK(clk));
  DFFLQx4_ASAP7_75t_R u_low (.Q(low_q), .D(latch_q[2]), .CLK(clk));

  initial begin
    // Leave the inputs X over time zero
    // Icarus may start the model processes after the events of time zero, so
    // a latch that is open from the start would miss its first update.
    #0.1;
    clk = 1'b0;
    data = 1'b0;
    reset_n = 1'b1;
    set_n = 1'b1;
    enable = 1'b0;
    scan_enable = 1'b0;
    scan_in = 1'b0;

    #0.9;
    $display("cells: %0d steps, one input toggled per step", Steps);
    $display("outputs DFFHQNx1 DFFHQNx2 DFFHQNx3 DFFHQx4 SDFHx1 SDFHx2 SDFHx3 SDFHx4");
    $display("outputs DFFLQNx1 DFFLQNx2 DFFLQNx3 DFFLQx4 SDFLx1 SDFLx2 SDFLx3 SDFLx4");
    $display("outputs DHLx1 DHLx2 DHLx3 DLLx1 DLLx2 DLLx3");
    $display("outputs DFFASRHQNx1");
    $display("outputs ICGx1 ICGx2 ICGx2p67DC ICGx3 ICGx4DC ICGx4 ICGx5 ICGx5p33DC ICGx6p67DC ICGx8DC");
    $display("outputs free gated return high low");
    for (int step = 0; step < Steps; step++) begin
      // Draw the next input from a xorshift generator
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      pick  = state[3:0];

      // Toggle one input, the clock most often
      if (pick < 4'd6) begin
        clk = ~clk;
      end else if (pick < 4'd9) begin
        data = ~data;
      end else if (pick == 4'd9) begin
        reset_n = ~reset_n;
      end else if (pick == 4'd10) begin
        set_n = ~set_n;
      end else if (pick < 4'd13) begin
        enable = ~enable;
      end else if (pick == 4'd13) begin
        scan_enable = ~scan_enable;
      end else if (pick == 4'd14) begin
        scan_in = ~scan_in;
      end

      // Sample the outputs once they have settled
      #0.5;
      $display("step %0d in %b%b%b%b%b%b%b out %b %b %b %b %b %b%b%b%b%b", step, clk, data,
               reset_n, set_n, enable, scan_enable, scan_in, rise_q, fall_q, latch_q, asr_qn, gclk,
               free_q, gated_q, return_q, high_q, low_q);
      #0.5;
    end
    $display("cells: done");
    $finish;
  end

endmodule
