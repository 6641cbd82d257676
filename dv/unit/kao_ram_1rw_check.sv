// Single-port RAM checker

module kao_ram_1rw_check #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter int unsigned Cycles = 2000,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        done_o,
    output int unsigned checks_o,
    output int unsigned errors_o,
    output int unsigned flips_o,
    output int unsigned flip_reads_o
);

  localparam int unsigned Chunks = (Width + 31) / 32;

  logic req_q;
  logic we_q;
  logic [AddrWidth-1:0] addr_q;
  logic [Width-1:0] wdata_q;
  logic [Width-1:0] rdata;

  logic [Width-1:0] model_q[Depth];
  logic [Depth-1:0] written_q;
  logic [Width-1:0] expected_q;
  logic expected_valid_q;
  int unsigned cycle_q;

  // Backdoor flips, decided at one edge and applied at the next falling edge
  logic flip_q;
  logic [AddrWidth-1:0] flip_address_q;
  logic [Width-1:0] flip_mask_q;
  logic [Depth-1:0] flipped_q;

  kao_ram_1rw #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .req_i  (req_q),
      .we_i   (we_q),
      .addr_i (addr_q),
      .wdata_i(wdata_q),
      .rdata_o(rdata)
  );

  // Draw a word of any width
  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word = '0;
    for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
      word = (word << 32) ^ Width'($urandom);
    end
    return word;
  endfunction

  // Draw a flip mask, often a single bit, never zero
  function automatic logic [Width-1:0] random_mask();
    logic [Width-1:0] mask;
    mask = random_word();
    if ($urandom_range(1) == 0 || mask == '0) begin
      mask = Width'(1) << $urandom_range(Width - 1);
    end
    return mask;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flip_q <= 1'b0;
      flip_address_q <= '0;
      flip_mask_q <= '0;
      flipped_q <= '0;
      flips_o <= 0;
      flip_reads_o <= 0;
      req_q <= 1'b0;
      we_q <= 1'b0;
      addr_q <= '0;
      wdata_q <= '0;
      written_q <= '0;
      expected_q <= '0;
      expected_valid_q <= 1'b0;
      cycle_q <= 0;
      checks_o <= 0;
      errors_o <= 0;
      done_o <= 1'b0;
    end else begin
      // Compare the read port with the reference, also while it holds
      if (expected_valid_q) begin
        checks_o <= checks_o + 1;
        if (rdata !== expected_q) begin
          errors_o <= errors_o + 1;
          if (errors_o < 5) begin
            $display("FAIL kao_ram_1rw %0dx%0d cycle %0d: read %h expected %h", Depth, Width,
                     cycle_q, rdata, expected_q);
          end
        end
      end

      // Apply the request the RAM sees at this edge
      if (req_q && we_q) begin
        model_q[addr_q]   <= wdata_q;
        written_q[addr_q] <= 1'b1;
      end
      if (req_q && !we_q) begin
        expected_q <= model_q[addr_q];
        expected_valid_q <= written_q[addr_q];
        if (written_q[addr_q] && flipped_q[addr_q]) begin
          flip_reads_o <= flip_reads_o + 1;
        end
      end
      if (req_q && we_q) begin
        flipped_q[addr_q] <= 1'b0;
      end

      // Flip a word the RAM does not write at this edge
`ifndef KAO_ASAP7
      flip_q <= 1'b0;
      if (cycle_q >= Depth && cycle_q < Depth + Cycles && $urandom_range(99) < 5) begin
        logic [AddrWidth-1:0] address;
        logic [Width-1:0] mask;
        address = AddrWidth'($urandom_range(Depth - 1));
        mask = random_mask();
        if (!(req_q && we_q && addr_q == address)) begin
          flip_q <= 1'b1;
          flip_address_q <= address;
          flip_mask_q <= mask;
          model_q[address] <= model_q[address] ^ mask;
          flipped_q[address] <= 1'b1;
          flips_o <= flips_o + 1;
        end
      end
`endif

      // Fill every address first, then mix reads, writes and idle cycles
      cycle_q <= cycle_q + 1;
      if (cycle_q < Depth) begin
        req_q <= 1'b1;
        we_q <= 1'b1;
        addr_q <= AddrWidth'(cycle_q);
        wdata_q <= random_word();
      end else if (cycle_q < Depth + Cycles) begin
        req_q <= ($urandom_range(99) < 70);
        we_q <= ($urandom_range(99) < 40);
        addr_q <= AddrWidth'($urandom_range(Depth - 1));
        wdata_q <= random_word();
      end else begin
        req_q  <= 1'b0;
        done_o <= 1'b1;
      end
    end
  end

  // Apply the flip between the edges, where no access can race it
`ifndef KAO_ASAP7
  always @(negedge clk_i) begin
    if (flip_q) begin
      u_dut.flip(int'(flip_address_q), flip_mask_q);
    end
  end
`endif

endmodule
