// Two-port RAM checker

module kao_ram_1r1w_check #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter bit AllowCollision = 1'b0,
    parameter bit RegisterControl = 1'b0,
    parameter bit BufferControl = 1'b0,
    parameter int unsigned Cycles = 2000,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        done_o,
    output int unsigned checks_o,
    output int unsigned errors_o,
    output int unsigned collisions_o,
    output int unsigned copies_o,
    output int unsigned flips_o,
    output int unsigned flip_reads_o
);

  localparam int unsigned Chunks = (Width + 31) / 32;

  logic re_q;
  logic [AddrWidth-1:0] raddr_q;
  logic we_q;
  logic [AddrWidth-1:0] waddr_q;
  logic [Width-1:0] wdata_q;
  logic [Width-1:0] rdata;

  // Controls one cycle ahead of the access, for the registered-control build
  logic re_ahead_q;
  logic [AddrWidth-1:0] raddr_ahead_q;
  logic we_ahead_q;
  logic [AddrWidth-1:0] waddr_ahead_q;
  logic [Width-1:0] wdata_ahead_q;
  logic dut_re;
  logic [AddrWidth-1:0] dut_raddr;
  logic dut_we;
  logic [AddrWidth-1:0] dut_waddr;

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

  assign dut_re    = RegisterControl ? re_ahead_q : re_q;
  assign dut_raddr = RegisterControl ? raddr_ahead_q : raddr_q;
  assign dut_we    = RegisterControl ? we_ahead_q : we_q;
  assign dut_waddr = RegisterControl ? waddr_ahead_q : waddr_q;

  kao_ram_1r1w #(
      .Depth          (Depth),
      .Width          (Width),
      .AllowCollision (AllowCollision),
      .RegisterControl(RegisterControl),
      .BufferControl  (BufferControl)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (dut_re),
      .raddr_i(dut_raddr),
      .rdata_o(rdata),
      .we_i   (dut_we),
      .waddr_i(dut_waddr),
      .wdata_i(wdata_q)
  );

  assign copies_o = u_dut.Copies;

  // Draw a word of any width
  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word = '0;
    for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
      word = (word << 32) ^ Width'($urandom);
    end
    return word;
  endfunction

  typedef struct packed {
    logic read;
    logic write;
    logic [AddrWidth-1:0] read_address;
    logic [AddrWidth-1:0] write_address;
  } traffic_t;

  traffic_t traffic;

  // Draw one cycle of traffic for both ports
  function automatic traffic_t draw_traffic();
    traffic_t draw;
    draw.read = $urandom_range(99) < 70;
    draw.write = $urandom_range(99) < 60;
    draw.read_address = AddrWidth'($urandom_range(Depth - 1));
    draw.write_address = AddrWidth'($urandom_range(Depth - 1));
    // Steer some writes onto the read address when that is allowed
    if (AllowCollision && $urandom_range(99) < 25) begin
      draw.write_address = draw.read_address;
    end
    if (!AllowCollision && draw.read && draw.write && draw.read_address == draw.write_address) begin
      draw.write = 1'b0;
    end
    return draw;
  endfunction

  always_ff @(posedge clk_i) begin
    traffic <= draw_traffic();
  end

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
      re_ahead_q <= 1'b0;
      raddr_ahead_q <= '0;
      we_ahead_q <= 1'b0;
      waddr_ahead_q <= '0;
      wdata_ahead_q <= '0;
      re_q <= 1'b0;
      raddr_q <= '0;
      we_q <= 1'b0;
      waddr_q <= '0;
      wdata_q <= '0;
      written_q <= '0;
      expected_q <= '0;
      expected_valid_q <= 1'b0;
      cycle_q <= 0;
      collisions_o <= 0;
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
            $display("FAIL kao_ram_1r1w %0dx%0d cycle %0d: read %h expected %h", Depth, Width,
                     cycle_q, rdata, expected_q);
          end
        end
      end

      // Read the old word, then write
      if (re_q) begin
        expected_q <= model_q[raddr_q];
        expected_valid_q <= written_q[raddr_q];
        if (written_q[raddr_q] && flipped_q[raddr_q]) begin
          flip_reads_o <= flip_reads_o + 1;
        end
      end
      if (we_q) begin
        model_q[waddr_q]   <= wdata_q;
        written_q[waddr_q] <= 1'b1;
        flipped_q[waddr_q] <= 1'b0;
      end

      // Flip a word the RAM does not write at this edge
`ifndef KAO_ASAP7
      flip_q <= 1'b0;
      if (cycle_q >= Depth && cycle_q < Depth + Cycles && $urandom_range(99) < 5) begin
        logic [AddrWidth-1:0] address;
        logic [Width-1:0] mask;
        address = AddrWidth'($urandom_range(Depth - 1));
        mask = random_mask();
        if (!(we_q && waddr_q == address)) begin
          flip_q <= 1'b1;
          flip_address_q <= address;
          flip_mask_q <= mask;
          model_q[address] <= model_q[address] ^ mask;
          flipped_q[address] <= 1'b1;
          flips_o <= flips_o + 1;
        end
      end
`endif
      if (re_q && we_q && raddr_q == waddr_q) begin
        collisions_o <= collisions_o + 1;
      end

      // Move the drawn controls into the access cycle
      re_q    <= re_ahead_q;
      raddr_q <= raddr_ahead_q;
      we_q    <= we_ahead_q;
      waddr_q <= waddr_ahead_q;
      wdata_q <= wdata_ahead_q;

      // Fill every address first, then mix traffic on both ports
      cycle_q <= cycle_q + 1;
      if (cycle_q < Depth) begin
        re_ahead_q <= 1'b0;
        we_ahead_q <= 1'b1;
        waddr_ahead_q <= AddrWidth'(cycle_q);
        wdata_ahead_q <= random_word();
      end else if (cycle_q < Depth + Cycles) begin
        re_ahead_q <= traffic.read;
        raddr_ahead_q <= traffic.read_address;
        we_ahead_q <= traffic.write;
        waddr_ahead_q <= traffic.write_address;
        wdata_ahead_q <= random_word();
      end else begin
        re_ahead_q <= 1'b0;
        we_ahead_q <= 1'b0;
        done_o <= cycle_q > Depth + Cycles + 2;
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
