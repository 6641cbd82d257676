// SECDED codec proof harness, one long segment

module kao_secded_segment_props
  import kao_pkg::*;
#(
    parameter  int unsigned DataWidth = 64,
    localparam int unsigned StepW = 8
) (
    input logic                 clk_i,
    input logic [DataWidth-1:0] data_i
);

  localparam int unsigned CheckWidth = secded_check_width(DataWidth, EccSegmentW);
  localparam int unsigned CodeWidth = DataWidth + CheckWidth;

  // Step the second flip through every code bit, then remove it
  logic [StepW-1:0] step_q = '0;

  always_ff @(posedge clk_i) begin
    if (step_q != '1) begin
      step_q <= step_q + StepW'(1);
    end
  end

  logic [CheckWidth-1:0] check;
  logic second_valid;
  logic [CodeWidth-1:0] second_flip;

  assign second_valid = 32'(step_q) < CodeWidth;
  assign second_flip = second_valid ? CodeWidth'(1) << step_q : '0;

  kao_secded_enc #(
      .DataWidth(DataWidth)
  ) u_enc (
      .data_i (data_i),
      .check_o(check)
  );

  // Decode the word with the first flip at every code bit
  // The first flip is a constant in each copy, because a free flip position
  // leaves the solver a parity problem that it does not close at 64 bits.
  for (genvar first = 0; first < CodeWidth; first++) begin : g_first
    logic [CodeWidth-1:0] received;
    logic [DataWidth-1:0] decoded;
    logic corrected;
    logic uncorrectable;

    assign received = {check, data_i} ^ (CodeWidth'(1) << first) ^ second_flip;

    kao_secded_dec #(
        .DataWidth(DataWidth)
    ) u_dec (
        .data_i         (received[DataWidth-1:0]),
        .check_i        (received[CodeWidth-1:DataWidth]),
        .data_o         (decoded),
        .corrected_o    (corrected),
        .uncorrectable_o(uncorrectable)
    );

    // Check each pair once, in the copy of its lower bit
    always_comb begin
      if (!second_valid) begin
        single_error_corrected : assert (decoded == data_i && corrected && !uncorrectable);
      end else if (32'(step_q) == first) begin
        clean_word_passes : assert (decoded == data_i && !corrected && !uncorrectable);
      end else if (32'(step_q) > first) begin
        double_error_detected : assert (uncorrectable && !corrected);
      end
    end
  end

endmodule
