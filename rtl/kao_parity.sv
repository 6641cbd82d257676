// Even parity per segment

`include "kao_assert.svh"

module kao_parity #(
    parameter int unsigned DataWidth = 64,
    parameter int unsigned SegmentWidth = 64,
    localparam int unsigned Segments = (DataWidth + SegmentWidth - 1) / SegmentWidth
) (
    input  logic [DataWidth-1:0] data_i,
    output logic [ Segments-1:0] parity_o
);

  for (genvar segment = 0; segment < Segments; segment++) begin : g_segment
    localparam int unsigned Low = segment * SegmentWidth;
    localparam int unsigned Width = (Low + SegmentWidth > DataWidth) ? DataWidth - Low : SegmentWidth;

    assign parity_o[segment] = ^data_i[Low+:Width];
  end

  `KAO_ASSERT_INIT(DataWidthNonZero, DataWidth >= 1)
  `KAO_ASSERT_INIT(SegmentWidthNonZero, SegmentWidth >= 1)

endmodule
