// SECDED codec proof harness, short segments

module kao_secded_short_props
  import kao_pkg::*;
#(
    localparam int unsigned Widths = 7,
    localparam int unsigned MaxWidth = 32,
    localparam int unsigned IndexW = 8
) (
    input logic [Widths-1:0][MaxWidth-1:0] data_i,
    input logic [Widths-1:0]               first_valid_i,
    input logic [Widths-1:0][  IndexW-1:0] first_index_i,
    input logic [Widths-1:0]               second_valid_i,
    input logic [Widths-1:0][  IndexW-1:0] second_index_i
);

  // Segment widths of the stores at 1, 2 and 8 lanes, up to 32 bits
  localparam int unsigned DataWidths[Widths] = '{2, 4, 6, 8, 12, 16, 32};

  for (genvar width = 0; width < Widths; width++) begin : g_width
    localparam int unsigned DataWidth = DataWidths[width];
    localparam int unsigned Segments = (DataWidth + EccSegmentW - 1) / EccSegmentW;
    localparam int unsigned CheckWidth = secded_check_width(DataWidth, EccSegmentW);
    localparam int unsigned CodeWidth = DataWidth + CheckWidth;

    logic [DataWidth-1:0] data;
    logic [CheckWidth-1:0] check;
    logic [CodeWidth-1:0] flips;
    logic [CodeWidth-1:0] received;
    logic [DataWidth-1:0] decoded;
    logic [Segments-1:0] corrected;
    logic [Segments-1:0] uncorrectable;

    assign data = data_i[width][DataWidth-1:0];

    kao_secded_enc #(
        .DataWidth(DataWidth)
    ) u_enc (
        .data_i (data),
        .check_o(check)
    );

    // Flip up to two bits of the code word {check, data}
    assign flips = (first_valid_i[width] ? CodeWidth'(1) << first_index_i[width] : '0) ^
        (second_valid_i[width] ? CodeWidth'(1) << second_index_i[width] : '0);
    assign received = {check, data} ^ flips;

    kao_secded_dec #(
        .DataWidth(DataWidth)
    ) u_dec (
        .data_i         (received[DataWidth-1:0]),
        .check_i        (received[CodeWidth-1:DataWidth]),
        .data_o         (decoded),
        .corrected_o    (corrected),
        .uncorrectable_o(uncorrectable)
    );

    // Count the flips in each segment, its data bits and its check bits
    logic [Segments-1:0][1:0] hits;
    logic any_double;

    for (genvar segment = 0; segment < Segments; segment++) begin : g_segment
      localparam int unsigned Low = segment * EccSegmentW;
      localparam int unsigned High = Low + secded_segment_width(DataWidth, EccSegmentW, segment);
      localparam int unsigned CheckLow =
          DataWidth + secded_check_offset(DataWidth, EccSegmentW, segment);
      localparam int unsigned CheckHigh =
          DataWidth + secded_check_offset(DataWidth, EccSegmentW, segment + 1);

      logic first_hit;
      logic second_hit;

      assign first_hit = first_valid_i[width] &&
          (32'(first_index_i[width]) >= Low && 32'(first_index_i[width]) < High ||
           32'(first_index_i[width]) >= CheckLow && 32'(first_index_i[width]) < CheckHigh);
      assign second_hit = second_valid_i[width] &&
          (32'(second_index_i[width]) >= Low && 32'(second_index_i[width]) < High ||
           32'(second_index_i[width]) >= CheckLow && 32'(second_index_i[width]) < CheckHigh);
      assign hits[segment] = 2'(first_hit) + 2'(second_hit);

      // Check the flags of the segment
      always_comb begin
        if (hits[segment] == 2'd0) begin
          segment_clean : assert (!corrected[segment] && !uncorrectable[segment]);
        end
        if (hits[segment] == 2'd1) begin
          segment_corrected : assert (corrected[segment] && !uncorrectable[segment]);
        end
        if (hits[segment] == 2'd2) begin
          double_error_detected : assert (uncorrectable[segment] && !corrected[segment]);
        end
      end
    end

    always_comb begin
      any_double = 1'b0;
      for (int unsigned segment = 0; segment < Segments; segment++) begin
        any_double = any_double || hits[segment] == 2'd2;
      end
    end

    // Keep the flips inside the word and apart
    always_comb begin
      assume (!first_valid_i[width] || 32'(first_index_i[width]) < CodeWidth);
      assume (!second_valid_i[width] || 32'(second_index_i[width]) < CodeWidth);
      assume (!(first_valid_i[width] && second_valid_i[width]) ||
              first_index_i[width] != second_index_i[width]);
    end

    // Check the decoder against the flips
    always_comb begin
      if (!first_valid_i[width] && !second_valid_i[width]) begin
        clean_word_passes :
        assert (decoded == data && corrected == '0 && uncorrectable == '0);
      end
      if (first_valid_i[width] != second_valid_i[width]) begin
        single_error_corrected : assert (decoded == data && uncorrectable == '0);
      end
      if (!any_double) begin
        data_restored : assert (decoded == data);
      end
    end
  end

endmodule
