// SECDED codec proof harness, two-segment word

module kao_secded_word_props
  import kao_pkg::*;
#(
    localparam int unsigned DataWidth = 72
) (
    input logic [DataWidth-1:0] data_i
);

  localparam int unsigned Segments = (DataWidth + EccSegmentW - 1) / EccSegmentW;
  localparam int unsigned CheckWidth = secded_check_width(DataWidth, EccSegmentW);
  localparam int unsigned CodeWidth = DataWidth + CheckWidth;

  logic [CheckWidth-1:0] check;

  kao_secded_enc #(
      .DataWidth(DataWidth)
  ) u_enc (
      .data_i (data_i),
      .check_o(check)
  );

  // Decode the clean word
  logic [DataWidth-1:0] clean_decoded;
  logic [Segments-1:0] clean_corrected;
  logic [Segments-1:0] clean_uncorrectable;

  kao_secded_dec #(
      .DataWidth(DataWidth)
  ) u_clean (
      .data_i         (data_i),
      .check_i        (check),
      .data_o         (clean_decoded),
      .corrected_o    (clean_corrected),
      .uncorrectable_o(clean_uncorrectable)
  );

  always_comb begin
    clean_word_passes :
    assert (clean_decoded == data_i && clean_corrected == '0 && clean_uncorrectable == '0);
  end

  // Decode the word with a flip at every code bit
  for (genvar flip = 0; flip < CodeWidth; flip++) begin : g_flip
    // Only the last segment can be short, so every check field before it is full
    localparam int unsigned Segment = flip < DataWidth ? flip / EccSegmentW :
        (flip - DataWidth) / secded_check_width(EccSegmentW, EccSegmentW);

    logic [CodeWidth-1:0] received;
    logic [DataWidth-1:0] decoded;
    logic [Segments-1:0] corrected;
    logic [Segments-1:0] uncorrectable;

    assign received = {check, data_i} ^ (CodeWidth'(1) << flip);

    kao_secded_dec #(
        .DataWidth(DataWidth)
    ) u_dec (
        .data_i         (received[DataWidth-1:0]),
        .check_i        (received[CodeWidth-1:DataWidth]),
        .data_o         (decoded),
        .corrected_o    (corrected),
        .uncorrectable_o(uncorrectable)
    );

    always_comb begin
      single_error_corrected :
      assert (decoded == data_i && corrected == Segments'(1) << Segment && uncorrectable == '0);
    end
  end

endmodule
