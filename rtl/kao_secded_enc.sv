// SECDED check-bit encoder

`include "kao_assert.svh"

module kao_secded_enc #(
    parameter int unsigned DataWidth = 64,
    parameter int unsigned SegmentWidth = 64,
    localparam int unsigned Segments = (DataWidth + SegmentWidth - 1) / SegmentWidth,
    localparam int unsigned CheckWidth = kao_pkg::secded_check_width(DataWidth, SegmentWidth)
) (
    input  logic [ DataWidth-1:0] data_i,
    output logic [CheckWidth-1:0] check_o
);

  for (genvar segment = 0; segment < Segments; segment++) begin : g_segment
    localparam int unsigned Low = segment * SegmentWidth;
    localparam int unsigned Width = kao_pkg::secded_segment_width(DataWidth, SegmentWidth, segment);
    localparam int unsigned Hamming = kao_pkg::secded_hamming_bits(Width);
    localparam int unsigned CheckLow = kao_pkg::secded_check_offset(DataWidth, SegmentWidth, segment);

    logic [  Width-1:0] data;
    logic [Hamming-1:0] hamming;

    assign data = data_i[Low+:Width];

    // Form the Hamming bits from the data positions that carry each bit
    // Keep each mask a parameter, because a simulator may otherwise evaluate the
    // function in every cycle.
    for (genvar check = 0; check < Hamming; check++) begin : g_check
      localparam logic [kao_pkg::EccSegmentW-1:0] Mask = kao_pkg::secded_mask(Width, check);
      assign hamming[check] = ^(data & Mask[Width-1:0]);
    end

    // Close the word with its overall parity
    assign check_o[CheckLow+:Hamming] = hamming;
    assign check_o[CheckLow+Hamming] = ^{data, hamming};
  end

  `KAO_ASSERT_INIT(DataWidthNonZero, DataWidth >= 1)
  `KAO_ASSERT_INIT(SegmentWidthNonZero, SegmentWidth >= 1)

endmodule
