// Parity checker for one word shape

module kao_parity_check #(
    parameter int unsigned DataWidth = 64,
    parameter int unsigned SegmentWidth = 64,
    parameter int unsigned Words = 200,
    localparam int unsigned Segments = (DataWidth + SegmentWidth - 1) / SegmentWidth,
    localparam int unsigned CodeWidth = DataWidth + Segments
) (
    input  logic        start_i,
    output logic        done_o,
    output int unsigned singles_o,
    output int unsigned errors_o
);

  localparam int unsigned Chunks = (DataWidth + 31) / 32;

  logic [DataWidth-1:0] data;
  logic [Segments-1:0] parity;
  logic [CodeWidth-1:0] received;
  logic [Segments-1:0] check;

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
  ) u_read (
      .data_i  (received[DataWidth-1:0]),
      .parity_o(check)
  );

  // Draw a data word of any width
  function automatic logic [DataWidth-1:0] random_word();
    logic [DataWidth-1:0] word = '0;
    for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
      word = (word << 32) ^ DataWidth'($urandom);
    end
    return word;
  endfunction

  // Compare the flagged segments with the flip
  task automatic check_flip(input int unsigned flip, input bit flipped);
    logic [Segments-1:0] expected;
    logic [Segments-1:0] flagged;
    received = {parity, data};
    expected = '0;
    if (flipped) begin
      received[flip] = !received[flip];
      expected[flip < DataWidth ? flip / SegmentWidth : flip - DataWidth] = 1'b1;
    end
    #1;
    flagged = check ^ received[CodeWidth-1:DataWidth];
    assert (flagged == expected)
    else begin
      errors_o++;
      if (errors_o <= 5) begin
        $display("FAIL kao_parity %0d/%0d bits: flip %0d (%0d), flagged %b, expected %b",
                 DataWidth, SegmentWidth, flip, flipped, flagged, expected);
      end
    end
  endtask

  initial begin
    done_o = 1'b0;
    singles_o = 0;
    errors_o = 0;
    data = '0;
    received = '0;
    wait (start_i);

    for (int unsigned word = 0; word < Words; word++) begin
      // Start with the all-zero and all-one words, then random ones
      data = word == 0 ? '0 : word == 1 ? '1 : random_word();
      #1;
      check_flip(0, 1'b0);
      for (int unsigned flip = 0; flip < CodeWidth; flip++) begin
        check_flip(flip, 1'b1);
        singles_o++;
      end
    end

    done_o = 1'b1;
  end

endmodule
