// Single-port RAM wrapper

`include "kao_assert.svh"

`ifndef KAO_LANES
`define KAO_LANES 64
`endif

module kao_ram_1rw #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  logic read;
  assign read = req_i & ~we_i;

`ifdef KAO_ASAP7
  // Scale the macro threshold with the lane count
  // The width of every store scales with the lane count, so a reduced-lane
  // build puts the same stores on macros as the full build.
  localparam int unsigned MacroBitLimit = 4096 * `KAO_LANES / 64;
  localparam bit UseMacro = Depth * Width > MacroBitLimit;

  // List the one-port fakeram macros of the ASAP7 platform
  localparam int unsigned MacroCount = 8;
  localparam int unsigned MacroDepth[MacroCount] = '{64, 256, 2048, 256, 128, 256, 256, 512};
  localparam int unsigned MacroWidth[MacroCount] = '{256, 256, 39, 128, 64, 64, 32, 8};

  // Take the macro outlines in nm from the platform LEF
  localparam int unsigned MacroSizeX[MacroCount] = '{
      33250,
      33250,
      20330,
      16720,
      16720,
      16720,
      8360,
      4180
  };
  localparam int unsigned MacroSizeY[MacroCount] = '{
      46800,
      84000,
      166600,
      84000,
      21600,
      42000,
      42000,
      42000
  };
  localparam int unsigned MacroHalo = 2000;

  // Pick the macro set with the least area including halos
  function automatic int unsigned pick_macro();
    int unsigned best = 0;
    longint unsigned best_area = '1;
    for (int unsigned index = 0; index < MacroCount; index++) begin
      longint unsigned macro_depth = longint'(MacroDepth[index]);
      longint unsigned macro_width = longint'(MacroWidth[index]);
      longint unsigned tiles = ((longint'(Depth) + macro_depth - 1) / macro_depth) *
          ((longint'(Width) + macro_width - 1) / macro_width);
      longint unsigned size_x = longint'(MacroSizeX[index]) + longint'(2 * MacroHalo);
      longint unsigned size_y = longint'(MacroSizeY[index]) + longint'(2 * MacroHalo);
      longint unsigned area = tiles * size_x * size_y;
      if (area < best_area) begin
        best = index;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam int unsigned Macro = pick_macro();
  localparam int unsigned TileDepth = MacroDepth[Macro];
  localparam int unsigned TileWidth = MacroWidth[Macro];
  localparam int unsigned TileAddrWidth = $clog2(TileDepth);
  localparam int unsigned DepthTiles = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned WidthTiles = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned PaddedWidth = WidthTiles * TileWidth;
  localparam int unsigned SelectWidth = DepthTiles > 1 ? $clog2(DepthTiles) : 1;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (read) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macro
`ifdef KAO_ASAP7
    logic [TileAddrWidth-1:0] tile_addr;
    logic [SelectWidth-1:0] tile_select;
    logic [PaddedWidth-1:0] wdata_padded;
    logic [2**SelectWidth-1:0][PaddedWidth-1:0] tile_rdata;
    logic [SelectWidth-1:0] read_select_q;
    logic read_valid_q;
    logic [Width-1:0] hold_q;
    logic [Width-1:0] macro_rdata;

    // Split the address into tile row and tile select
    if (AddrWidth > TileAddrWidth) begin : g_split
      assign tile_addr   = addr_i[TileAddrWidth-1:0];
      assign tile_select = SelectWidth'(addr_i[AddrWidth-1:TileAddrWidth]);
    end else begin : g_narrow
      assign tile_addr   = TileAddrWidth'(addr_i);
      assign tile_select = '0;
    end

    assign wdata_padded = PaddedWidth'(wdata_i);

    // Tie off select codes past the last tile row
    for (genvar row = DepthTiles; row < 2 ** SelectWidth; row++) begin : g_unused_row
      assign tile_rdata[row] = '0;
    end

    // Build the tile array
    for (genvar row = 0; row < DepthTiles; row++) begin : g_row
      logic enable;
      assign enable = req_i & (tile_select == SelectWidth'(row));

      for (genvar column = 0; column < WidthTiles; column++) begin : g_column
        logic [TileWidth-1:0] wdata;
        logic [TileWidth-1:0] rdata;
        assign wdata = wdata_padded[column*TileWidth+:TileWidth];
        assign tile_rdata[row][column*TileWidth+:TileWidth] = rdata;

        case (Macro)
          0: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          2: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          3: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          5: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          6: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          default:
          begin : g_512x8
            fakeram_512x8 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
        endcase
      end
    end

    // Hold read data between reads
    // The macro output is not defined after a write or an idle cycle, so the
    // last read word is kept in flops and selected until the next read.
    always_ff @(posedge clk_i) begin
      read_valid_q <= read;
      if (read) begin
        read_select_q <= tile_select;
      end
      if (read_valid_q) begin
        hold_q <= macro_rdata;
      end
    end

    assign macro_rdata = tile_rdata[read_select_q][Width-1:0];
    assign rdata_o = read_valid_q ? macro_rdata : hold_q;
`endif
  end

`ifndef SYNTHESIS
`ifndef KAO_ASAP7
  // Flip stored bits for error injection
  // The word changes at once, so call it away from the clock edge to avoid a
  // race with a write or read of the same word in that time step.
  task automatic flip(input int unsigned address, input logic [Width-1:0] mask);
    if (address >= Depth) begin
      $fatal(1, "%m: flip address %0d is past the depth %0d", address, Depth);
    end
    g_flops.mem_q[address] ^= mask;
  endtask

  // Flip one stored bit
  // A backdoor is inlined at every call site, where flip copies and XORs a
  // whole word. The top-level testbench calls this task with scalar arguments
  // instead, to keep its generated model small.
  task automatic flip_bit(input int unsigned address, input int unsigned index);
    if (address >= Depth || index >= Width) begin
      $fatal(1, "%m: flip of bit %0d of word %0d is past the %0d x %0d array", index, address,
             Depth, Width);
    end
    g_flops.mem_q[address][index] ^= 1'b1;
  endtask
`endif
`endif

  // Check parameters
  `KAO_ASSERT_INIT(DepthAtLeastTwo, Depth >= 2)
  `KAO_ASSERT_INIT(WidthNonZero, Width >= 1)

  // Check requests
  `KAO_ASSERT_KNOWN_CLK(ReqKnown, req_i, clk_i, 1'b1)
  `KAO_ASSERT_CLK(WeKnown, req_i |-> !$isunknown(we_i), clk_i, 1'b1)
  `KAO_ASSERT_CLK(AddrKnown, req_i |-> !$isunknown(addr_i), clk_i, 1'b1)
  if (Depth < 2 ** AddrWidth) begin : g_range
    `KAO_ASSERT_CLK(AddrInRange, req_i |-> addr_i < AddrWidth'(Depth), clk_i, 1'b1)
  end

endmodule
