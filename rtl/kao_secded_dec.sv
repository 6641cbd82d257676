// SECDED check and correction

`include "kao_assert.svh"

module kao_secded_dec #(
    parameter int unsigned DataWidth = 64,
    parameter int unsigned SegmentWidth = 64,
    localparam int unsigned Segments = (DataWidth + SegmentWidth - 1) / SegmentWidth,
    localparam int unsigned CheckWidth = kao_pkg::secded_check_width(DataWidth, SegmentWidth)
) (
    input  logic [ DataWidth-1:0] data_i,
    input  logic [CheckWidth-1:0] check_i,
    output logic [ DataWidth-1:0] data_o,
    output logic [  Segments-1:0] corrected_o,
    output logic [  Segments-1:0] uncorrectable_o
);

  for (genvar segment = 0; segment < Segments; segment++) begin : g_segment
    localparam int unsigned Low = segment * SegmentWidth;
    localparam int unsigned Width = kao_pkg::secded_segment_width(DataWidth, SegmentWidth, segment);
    localparam int unsigned Hamming = kao_pkg::secded_hamming_bits(Width);
    localparam int unsigned CheckLow = kao_pkg::secded_check_offset(DataWidth, SegmentWidth, segment);
    localparam int unsigned CodeLength = Width + Hamming;

    logic [  Width-1:0] data;
    logic [Hamming-1:0] stored;
    logic [Hamming-1:0] syndrome;
    logic               odd;
    logic               valid_position;

    assign data   = data_i[Low+:Width];
    assign stored = check_i[CheckLow+:Hamming];

    // Recompute the Hamming bits and the overall parity
    // Keep each mask a parameter, because a simulator may otherwise evaluate the
    // function in every cycle.
    for (genvar check = 0; check < Hamming; check++) begin : g_check
      localparam logic [kao_pkg::EccSegmentW-1:0] Mask = kao_pkg::secded_mask(Width, check);
      assign syndrome[check] = stored[check] ^ (^(data & Mask[Width-1:0]));
    end
    assign odd = ^{data, stored, check_i[CheckLow+Hamming]};

    // An odd error count at a position past the code is a multiple error
    assign valid_position = (32'(syndrome) <= CodeLength);

    // Flip the data bit that the syndrome names
    for (genvar bit_index = 0; bit_index < Width; bit_index++) begin : g_bit
      localparam logic [Hamming-1:0] Position = Hamming'(kao_pkg::secded_position(bit_index));
      assign data_o[Low+bit_index] = data[bit_index] ^ (odd && syndrome == Position);
    end

    assign corrected_o[segment]     = odd & valid_position;
    assign uncorrectable_o[segment] = odd ? ~valid_position : (syndrome != '0);
  end

  `KAO_ASSERT_INIT(DataWidthNonZero, DataWidth >= 1)
  `KAO_ASSERT_INIT(SegmentWidthNonZero, SegmentWidth >= 1)

endmodule
