// Two-port RAM wrapper, one read and one write port

`include "kao_assert.svh"

`ifndef KAO_LANES
`define KAO_LANES 64
`endif

module kao_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter bit AllowCollision = 1'b0,
    // Take enables and addresses one cycle before the access and register them
    parameter bit RegisterControl = 1'b0,
    // Take enables and addresses in the access cycle through kept buffers
    parameter bit BufferControl = 1'b0,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    // Only the registered controls are reset, so other instances leave it open
    input  logic                 rst_ni = 1'b1,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i
);

`ifdef KAO_ASAP7
  // Scale the macro threshold with the lane count
  // The width of every store scales with the lane count, so a reduced-lane
  // build puts the same stores on macros as the full build.
  localparam int unsigned MacroBitLimit = 4096 * `KAO_LANES / 64;
  localparam bit UseMacro = Depth * Width > MacroBitLimit;

  // List the 1R1W fakeregfile macros of the ASAP7 platform
  localparam int unsigned MacroCount = 3;
  localparam int unsigned MacroDepth[MacroCount] = '{128, 64, 32};
  localparam int unsigned MacroWidth[MacroCount] = '{64, 64, 46};

  // Take the macro outlines in nm from the platform LEF
  localparam int unsigned MacroSizeX[MacroCount] = '{8360, 8360, 6080};
  localparam int unsigned MacroSizeY[MacroCount] = '{33600, 28000, 16800};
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

  // Group the tile columns for the control copies and the read valid flops
  // A group takes at most CopyLoads - 1 macro pins of each control, because
  // its read valid flop is one more load on the read enable.
  localparam int unsigned CopyLoads = 16;
  localparam int unsigned GroupColumns = (CopyLoads - 1) / DepthTiles > 0 ?
      (CopyLoads - 1) / DepthTiles : 1;
  localparam int unsigned Groups = (WidthTiles + GroupColumns - 1) / GroupColumns;
  localparam int unsigned Copies = (UseMacro && (RegisterControl || BufferControl)) ? Groups : 1;
`else
  localparam bit UseMacro = 1'b0;
  localparam int unsigned Copies = 1;
`endif

  // Copy the controls for every tile group
  logic [Copies-1:0] read_copy;
  logic [Copies-1:0][AddrWidth-1:0] raddr_copy;
  logic [Copies-1:0] write_copy;
  logic [Copies-1:0][AddrWidth-1:0] waddr_copy;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    if (RegisterControl) begin : g_register
      // Keep every copy, because synthesis merges flops with one input otherwise
      (* keep *)
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_copy[copy]  <= 1'b0;
          raddr_copy[copy] <= '0;
          write_copy[copy] <= 1'b0;
          waddr_copy[copy] <= '0;
        end else begin
          read_copy[copy]  <= re_i;
          raddr_copy[copy] <= raddr_i;
          write_copy[copy] <= we_i;
          waddr_copy[copy] <= waddr_i;
        end
      end
    end else if (Copies > 1) begin : g_buffer
`ifdef KAO_ASAP7
      localparam int unsigned ControlWidth = 2 * AddrWidth + 2;
      logic [ControlWidth-1:0] control;
      logic [ControlWidth-1:0] control_copy;

      // Buffer every control bit with a library cell
      // Yosys folds a plain assignment or a gate equal to another one back
      // into a single net, but it leaves an instantiated cell in place.
      assign control = {re_i, raddr_i, we_i, waddr_i};

      for (genvar index = 0; index < ControlWidth; index++) begin : g_bit
        (* keep *)
        BUFx4_ASAP7_75t_R u_keep (
            .A(control[index]),
            .Y(control_copy[index])
        );
      end

      assign {read_copy[copy], raddr_copy[copy], write_copy[copy], waddr_copy[copy]} = control_copy;
`endif
    end else begin : g_direct
      assign read_copy[copy]  = re_i;
      assign raddr_copy[copy] = raddr_i;
      assign write_copy[copy] = we_i;
      assign waddr_copy[copy] = waddr_i;
    end
  end

  if (!RegisterControl) begin : g_no_reset
    logic unused_reset;
    assign unused_reset = rst_ni;
  end

  if (!UseMacro) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    // Read before write, so a colliding read sees the old word
    always_ff @(posedge clk_i) begin
      if (write_copy[0]) begin
        mem_q[waddr_copy[0]] <= wdata_i;
      end
      if (read_copy[0]) begin
        rdata_q <= mem_q[raddr_copy[0]];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macro
`ifdef KAO_ASAP7
    logic [Copies-1:0][TileAddrWidth-1:0] read_tile_addr;
    logic [Copies-1:0][TileAddrWidth-1:0] write_tile_addr;
    logic [Copies-1:0][SelectWidth-1:0] read_select;
    logic [Copies-1:0][SelectWidth-1:0] write_select;
    logic [PaddedWidth-1:0] wdata_padded;
    logic [2**SelectWidth-1:0][PaddedWidth-1:0] tile_rdata;
    logic [SelectWidth-1:0] read_select_q;
    logic [Groups-1:0] read_valid_q;
    logic [Width-1:0] hold_q;
    logic [Width-1:0] macro_rdata;
    logic [Width-1:0] read_word;

    // Split both addresses of every copy into tile row and tile select
    for (genvar copy = 0; copy < Copies; copy++) begin : g_split
      if (AddrWidth > TileAddrWidth) begin : g_wide
        assign read_tile_addr[copy] = raddr_copy[copy][TileAddrWidth-1:0];
        assign write_tile_addr[copy] = waddr_copy[copy][TileAddrWidth-1:0];
        assign read_select[copy] = SelectWidth'(raddr_copy[copy][AddrWidth-1:TileAddrWidth]);
        assign write_select[copy] = SelectWidth'(waddr_copy[copy][AddrWidth-1:TileAddrWidth]);
      end else begin : g_narrow
        assign read_tile_addr[copy] = TileAddrWidth'(raddr_copy[copy]);
        assign write_tile_addr[copy] = TileAddrWidth'(waddr_copy[copy]);
        assign read_select[copy] = '0;
        assign write_select[copy] = '0;
      end
    end

    assign wdata_padded = PaddedWidth'(wdata_i);

    // Tie off select codes past the last tile row
    for (genvar row = DepthTiles; row < 2 ** SelectWidth; row++) begin : g_unused_row
      assign tile_rdata[row] = '0;
    end

    // Build the tile array, each tile column on the control copy of its group
    for (genvar row = 0; row < DepthTiles; row++) begin : g_row
      logic [Copies-1:0] read_enable;
      logic [Copies-1:0] write_enable;

      for (genvar copy = 0; copy < Copies; copy++) begin : g_enable
        assign read_enable[copy]  = read_copy[copy] & (read_select[copy] == SelectWidth'(row));
        assign write_enable[copy] = write_copy[copy] & (write_select[copy] == SelectWidth'(row));
      end

      for (genvar column = 0; column < WidthTiles; column++) begin : g_column
        localparam int unsigned Copy = Copies > 1 ? column * Groups / WidthTiles : 0;
        logic [TileWidth-1:0] wdata;
        logic [TileWidth-1:0] rdata;
        assign wdata = wdata_padded[column*TileWidth+:TileWidth];
        assign tile_rdata[row][column*TileWidth+:TileWidth] = rdata;

        case (Macro)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (read_enable[Copy]),
                .raddr_in (read_tile_addr[Copy]),
                .rdata_out(rdata),
                .wclk     (clk_i),
                .wen_in   (write_enable[Copy]),
                .waddr_in (write_tile_addr[Copy]),
                .wdata_in (wdata),
                .wmask_in ({TileWidth{1'b1}})
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (read_enable[Copy]),
                .raddr_in (read_tile_addr[Copy]),
                .rdata_out(rdata),
                .wclk     (clk_i),
                .wen_in   (write_enable[Copy]),
                .waddr_in (write_tile_addr[Copy]),
                .wdata_in (wdata),
                .wmask_in ({TileWidth{1'b1}})
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .ren_in   (read_enable[Copy]),
                .raddr_in (read_tile_addr[Copy]),
                .rdata_out(rdata),
                .wclk     (clk_i),
                .wen_in   (write_enable[Copy]),
                .waddr_in (write_tile_addr[Copy]),
                .wdata_in (wdata),
                .wmask_in ({TileWidth{1'b1}})
            );
          end
        endcase
      end
    end

    // Hold read data between reads
    // The macro output is not defined in a cycle without a read, so the last
    // read word is kept in flops and selected until the next read. Every group
    // of tile columns has its own read valid flop, which bounds both the load
    // on the read enable and the fan-out of one flop on wide RAMs.
    always_ff @(posedge clk_i) begin
      if (read_copy[0]) begin
        read_select_q <= read_select[0];
      end
    end

    assign macro_rdata = tile_rdata[read_select_q][Width-1:0];

    for (genvar group = 0; group < Groups; group++) begin : g_valid
      localparam int unsigned Copy = Copies > 1 ? group : 0;

      // Mark the flop kept, because synthesis merges equal flops otherwise
      (* keep *)
      always_ff @(posedge clk_i) begin
        read_valid_q[group] <= read_copy[Copy];
      end
    end

    for (genvar column = 0; column < WidthTiles; column++) begin : g_hold
      localparam int unsigned Low = column * TileWidth;
      localparam int unsigned Bits = (Width - Low < TileWidth) ? Width - Low : TileWidth;
      localparam int unsigned Group = column * Groups / WidthTiles;

      always_ff @(posedge clk_i) begin
        if (read_valid_q[Group]) begin
          hold_q[Low+:Bits] <= macro_rdata[Low+:Bits];
        end
      end

      assign read_word[Low+:Bits] =
          read_valid_q[Group] ? macro_rdata[Low+:Bits] : hold_q[Low+:Bits];
    end

    assign rdata_o = read_word;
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
  `KAO_ASSERT_INIT(OneControlMode, !(RegisterControl && BufferControl))

  // Check both ports
  `KAO_ASSERT_KNOWN_CLK(ReKnown, re_i, clk_i, 1'b1)
  `KAO_ASSERT_KNOWN_CLK(WeKnown, we_i, clk_i, 1'b1)
  `KAO_ASSERT_CLK(RaddrKnown, re_i |-> !$isunknown(raddr_i), clk_i, 1'b1)
  `KAO_ASSERT_CLK(WaddrKnown, we_i |-> !$isunknown(waddr_i), clk_i, 1'b1)
  if (Depth < 2 ** AddrWidth) begin : g_range
    `KAO_ASSERT_CLK(RaddrInRange, re_i |-> raddr_i < AddrWidth'(Depth), clk_i, 1'b1)
    `KAO_ASSERT_CLK(WaddrInRange, we_i |-> waddr_i < AddrWidth'(Depth), clk_i, 1'b1)
  end

  // Flag a read and a write of one address in the access cycle
  if (!AllowCollision) begin : g_no_collision
    `KAO_ASSERT_NEVER_CLK(
        NoCollision, read_copy[0] && write_copy[0] && raddr_copy[0] == waddr_copy[0], clk_i, 1'b1)
  end

  // Check that the control copies agree
`ifndef KAO_ASSERTIONS_OFF
  if (Copies > 1) begin : g_copies
    logic copies_differ;
    always_comb begin
      copies_differ = 1'b0;
      for (int unsigned copy = 1; copy < Copies; copy++) begin
        if (read_copy[copy] != read_copy[0] || write_copy[copy] != write_copy[0] ||
            raddr_copy[copy] != raddr_copy[0] || waddr_copy[copy] != waddr_copy[0]) begin
          copies_differ = 1'b1;
        end
      end
    end
    `KAO_ASSERT_NEVER_CLK(CopiesAgree, copies_differ, clk_i, rst_ni)
  end
`endif

endmodule
