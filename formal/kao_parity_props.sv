// Parity proof harness

module kao_parity_props #(
    localparam int unsigned Words = 8,
    localparam int unsigned MaxWidth = 512
) (
    input logic [Words-1:0][MaxWidth-1:0] data_i
);

  // Posterior and line store words at 1, 2, 8 and 64 lanes, and message words of 1, 2 and 8 lanes
  localparam int unsigned DataWidths[Words] = '{8, 23, 46, 64, 184, 512, 47, 376};
  localparam int unsigned SegmentWidths[Words] = '{64, 64, 64, 64, 64, 64, 47, 47};

  for (genvar word = 0; word < Words; word++) begin : g_word
    localparam int unsigned DataWidth = DataWidths[word];
    localparam int unsigned SegmentWidth = SegmentWidths[word];
    localparam int unsigned Segments = (DataWidth + SegmentWidth - 1) / SegmentWidth;
    localparam int unsigned CodeWidth = DataWidth + Segments;

    logic [DataWidth-1:0] data;
    logic [Segments-1:0] parity;
    logic [Segments-1:0] clean_check;

    assign data = data_i[word][DataWidth-1:0];

    kao_parity #(
        .DataWidth   (DataWidth),
        .SegmentWidth(SegmentWidth)
    ) u_write (
        .data_i  (data),
        .parity_o(parity)
    );

    kao_parity #(
        .DataWidth   (DataWidth),
        .SegmentWidth(SegmentWidth)
    ) u_clean (
        .data_i  (data),
        .parity_o(clean_check)
    );

    always_comb begin
      clean_word_passes : assert ((clean_check ^ parity) == '0);
    end

    // Check the word with a flip at every bit, data and parity
    for (genvar flip = 0; flip < CodeWidth; flip++) begin : g_flip
      localparam int unsigned Segment =
          flip < DataWidth ? flip / SegmentWidth : flip - DataWidth;

      logic [CodeWidth-1:0] received;
      logic [Segments-1:0] check;

      assign received = {parity, data} ^ (CodeWidth'(1) << flip);

      kao_parity #(
          .DataWidth   (DataWidth),
          .SegmentWidth(SegmentWidth)
      ) u_read (
          .data_i  (received[DataWidth-1:0]),
          .parity_o(check)
      );

      always_comb begin
        single_error_detected :
        assert ((check ^ received[CodeWidth-1:DataWidth]) == Segments'(1) << Segment);
      end
    end
  end

endmodule
