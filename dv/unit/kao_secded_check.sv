// SECDED codec checker for one data width

module kao_secded_check #(
    parameter int unsigned DataWidth = 64,
    parameter int unsigned Words = 200,
    parameter int unsigned DoublesPerWord = 32,
    localparam int unsigned Segments = (DataWidth + kao_pkg::EccSegmentW - 1) / kao_pkg::EccSegmentW,
    localparam int unsigned CheckWidth = kao_pkg::secded_check_width(DataWidth, kao_pkg::EccSegmentW),
    localparam int unsigned CodeWidth = DataWidth + CheckWidth
) (
    input  logic        start_i,
    output logic        done_o,
    output int unsigned singles_o,
    output int unsigned doubles_o,
    output int unsigned errors_o
);

  localparam int unsigned SegmentW = kao_pkg::EccSegmentW;
  localparam int unsigned Chunks = (DataWidth + 31) / 32;

  logic [DataWidth-1:0] data;
  logic [CheckWidth-1:0] check;
  logic [CodeWidth-1:0] flips;
  logic [CodeWidth-1:0] received;
  logic [DataWidth-1:0] decoded;
  logic [Segments-1:0] corrected;
  logic [Segments-1:0] uncorrectable;

  kao_secded_enc #(
      .DataWidth(DataWidth)
  ) u_enc (
      .data_i (data),
      .check_o(check)
  );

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

  // Segment of a code word bit, from the layout {check, data}
  function automatic int unsigned segment_of(int unsigned position);
    if (position < DataWidth) begin
      return position / SegmentW;
    end
    for (int unsigned segment = 0; segment < Segments; segment++) begin
      if (position - DataWidth < kao_pkg::secded_check_offset(DataWidth, SegmentW, segment + 1)) begin
        return segment;
      end
    end
    return Segments;
  endfunction

  // Encode a segment by the position rule, independently of the encoder
  // Data bits take the code positions from 3 up that are not powers of two,
  // Hamming bit k covers the positions with bit k set, and the last check bit
  // is the parity of the data and Hamming bits.
  function automatic logic [CheckWidth-1:0] reference_check(logic [DataWidth-1:0] word);
    logic [CheckWidth-1:0] result = '0;
    for (int unsigned segment = 0; segment < Segments; segment++) begin
      int unsigned low = segment * SegmentW;
      int unsigned width = (low + SegmentW > DataWidth) ? DataWidth - low : SegmentW;
      int unsigned hamming = 1;
      int unsigned offset = kao_pkg::secded_check_offset(DataWidth, SegmentW, segment);
      int unsigned position = 2;
      logic [7:0] bits = '0;
      logic overall = 1'b0;
      while ((1 << hamming) < width + hamming + 1) begin
        hamming++;
      end
      for (int unsigned index = 0; index < width; index++) begin
        position++;
        while ((position & (position - 1)) == 0) begin
          position++;
        end
        if (word[low+index]) begin
          bits ^= 8'(position);
          overall ^= 1'b1;
        end
      end
      for (int unsigned index = 0; index < hamming; index++) begin
        result[offset+index] = bits[index];
        overall ^= bits[index];
      end
      result[offset+hamming] = overall;
    end
    return result;
  endfunction

  // Draw a data word of any width
  function automatic logic [DataWidth-1:0] random_word();
    logic [DataWidth-1:0] word = '0;
    for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
      word = (word << 32) ^ DataWidth'($urandom);
    end
    return word;
  endfunction

  // Compare the decoder with the flips applied
  task automatic check_flips(input int unsigned first, input int unsigned second,
                             input int unsigned count);
    logic [Segments-1:0][1:0] hits;
    logic double_hit;
    flips = '0;
    hits = '0;
    if (count >= 1) begin
      flips[first] = 1'b1;
      hits[segment_of(first)] += 2'd1;
    end
    if (count >= 2) begin
      flips[second] = 1'b1;
      hits[segment_of(second)] += 2'd1;
    end
    #1;
    double_hit = 1'b0;
    for (int unsigned segment = 0; segment < Segments; segment++) begin
      logic expect_corrected;
      logic expect_uncorrectable;
      expect_corrected = hits[segment] == 2'd1;
      expect_uncorrectable = hits[segment] == 2'd2;
      double_hit |= expect_uncorrectable;
      assert (corrected[segment] == expect_corrected &&
              uncorrectable[segment] == expect_uncorrectable)
      else begin
        errors_o++;
        if (errors_o <= 5) begin
          $display("FAIL kao_secded %0d bits: flips %0d at %0d and %0d, segment %0d reports corrected %b uncorrectable %b",
                   DataWidth, count, first, second, segment, corrected[segment],
                   uncorrectable[segment]);
        end
      end
    end
    if (!double_hit) begin
      assert (decoded == data)
      else begin
        errors_o++;
        if (errors_o <= 5) begin
          $display("FAIL kao_secded %0d bits: flips %0d at %0d and %0d, data %h decoded %h",
                   DataWidth, count, first, second, data, decoded);
        end
      end
    end
  endtask

  initial begin
    done_o = 1'b0;
    singles_o = 0;
    doubles_o = 0;
    errors_o = 0;
    flips = '0;
    data = '0;
    wait (start_i);

    for (int unsigned word = 0; word < Words; word++) begin
      // Start with the all-zero and all-one words, then random ones
      data = word == 0 ? '0 : word == 1 ? '1 : random_word();
      #1;
      assert (check == reference_check(data))
      else begin
        errors_o++;
        $display("FAIL kao_secded %0d bits: data %h check %h, expected %h by the position rule",
                 DataWidth, data, check, reference_check(data));
      end

      // Clean word
      check_flips(0, 0, 0);

      // Every single flip, data and check bits
      for (int unsigned first = 0; first < CodeWidth; first++) begin
        check_flips(first, 0, 1);
        singles_o++;
      end

      // Double flips in one segment and across segments
      for (int unsigned pair = 0; pair < DoublesPerWord; pair++) begin
        int unsigned first;
        int unsigned second;
        first = $urandom_range(CodeWidth - 1);
        second = $urandom_range(CodeWidth - 2);
        if (second >= first) begin
          second++;
        end
        // Keep every other pair in one segment
        if (Segments > 1 && pair % 2 == 0) begin
          while (second == first || segment_of(second) != segment_of(first)) begin
            second = $urandom_range(CodeWidth - 1);
          end
        end
        check_flips(first, second, 2);
        doubles_o++;
      end
    end

    // Every double flip of one word at the narrow widths
    if (CodeWidth <= 80) begin
      data = random_word();
      for (int unsigned first = 0; first < CodeWidth; first++) begin
        for (int unsigned second = first + 1; second < CodeWidth; second++) begin
          check_flips(first, second, 2);
          doubles_o++;
        end
      end
    end

    flips  = '0;
    done_o = 1'b1;
  end

endmodule
