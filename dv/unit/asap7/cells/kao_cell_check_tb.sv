// Sequential cell check

`timescale 1ns / 10ps

module kao_cell_check_tb;

  localparam integer Steps = 40000;

  logic clk = 1'b0;
  logic data = 1'b0;
  logic reset_n = 1'b1;
  logic set_n = 1'b1;
  logic enable = 1'b0;
  logic scan_enable = 1'b0;
  logic [31:0] state = 32'h2545_f491;
  logic [3:0] pick;

  wire dff_q;
  wire asr_qn;
  wire icg_gclk;
  wire free_q;
  wire gated_q;
  wire return_q;

  DFFHQx4_ASAP7_75t_R u_dff (
      .Q  (dff_q),
      .D  (data),
      .CLK(clk)
  );

  DFFASRHQNx1_ASAP7_75t_R u_asr (
      .QN    (asr_qn),
      .D     (data),
      .RESETN(reset_n),
      .SETN  (set_n),
      .CLK   (clk)
  );

  ICGx1_ASAP7_75t_R u_icg (
      .GCLK(icg_gclk),
      .ENA (enable),
      .SE  (scan_enable),
      .CLK (clk)
  );

  // Cross the gated and the free clock both ways
  DFFHQx4_ASAP7_75t_R u_free (
      .Q  (free_q),
      .D  (data),
      .CLK(clk)
  );

  DFFHQx4_ASAP7_75t_R u_gated (
      .Q  (gated_q),
      .D  (free_q),
      .CLK(icg_gclk)
  );

  DFFHQx4_ASAP7_75t_R u_return (
      .Q  (return_q),
      .D  (gated_q),
      .CLK(clk)
  );

  initial begin
    #1;
    $display("cells: %0d steps, one input toggled per step", Steps);
    for (int step = 0; step < Steps; step++) begin
      // Draw the next input from a xorshift generator
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      pick  = state[3:0];

      // Toggle one input, the clock most often
      if (pick < 4'd6) begin
        clk = ~clk;
      end else if (pick < 4'd10) begin
        data = ~data;
      end else if (pick == 4'd10) begin
        reset_n = ~reset_n;
      end else if (pick == 4'd11) begin
        set_n = ~set_n;
      end else if (pick < 4'd14) begin
        enable = ~enable;
      end else if (pick == 4'd14) begin
        scan_enable = ~scan_enable;
      end

      // Sample the outputs once they have settled
      #0.5;
      $display("step %0d in %b%b%b%b%b%b out %b %b %b %b%b%b", step, clk, data, reset_n, set_n,
               enable, scan_enable, dff_q, asr_qn, icg_gclk, free_q, gated_q, return_q);
      #0.5;
    end
    $display("cells: done");
    $finish;
  end

endmodule
