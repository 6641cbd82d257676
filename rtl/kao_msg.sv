// Compressed message store

`include "kao_assert.svh"

module kao_msg
  import kao_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Read at the first beat of a layer, stage 0
    input  beat_t      beat_i,
    output cmsg_word_t rd_data_o,

    // Write from the check-node unit
    input cnu_out_t wr_i,

    // Activity
    output logic [1:0] sram_access_o
);

  // Cut the word into slices of at most eleven 46-bit register-file tiles
  // Each slice gets its own copy of the enables and addresses, so no control
  // net drives more than eleven macros. At 64 lanes the six slices take the
  // same 66 tiles as one wide store.
  localparam int unsigned SliceMaxW = 11 * 46;
  localparam int unsigned Slices = (MsgWordW + SliceMaxW - 1) / SliceMaxW;
  localparam int unsigned SliceW = (MsgWordW + Slices - 1) / Slices;

  logic first_beat;
  logic read_en;
  logic [MsgAddrW-1:0] read_addr;
  logic [MsgAddrW-1:0] write_addr;
  logic [MsgWordW-1:0] write_word;
  logic [MsgWordW-1:0] read_word;
  logic [Slices-1:0] live_d;
  logic [Slices-1:0] live_q;
  logic zero_q;

  assign first_beat = beat_i.valid && beat_i.kind == BeatLayer && beat_i.first;

  // Skip the read in the first iteration of a leg, the word is zero anyway
  assign read_en    = first_beat && !beat_i.zero_msg;
  assign read_addr  = {beat_i.ctx, beat_i.layer};
  assign write_addr = {wr_i.ctx, wr_i.layer};
  assign write_word = wr_i.msg;

  // Keep a ring of ones, one flop per slice
  // Yosys merges equal gates, and it would fold the slice copies of the
  // enables and addresses back into one net. Gating each copy with its own
  // flop of the ring keeps them apart. The ring resets to ones and only
  // rotates, so every gate passes its input unchanged.
  always_comb begin
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      live_d[slice] = live_q[(slice+Slices-1)%Slices];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '1;
    end else begin
      live_q <= live_d;
    end
  end

  for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
    localparam int unsigned Low = slice * SliceW;
    localparam int unsigned Bits = (MsgWordW - Low < SliceW) ? MsgWordW - Low : SliceW;

    logic slice_read;
    logic slice_write;
    logic [MsgAddrW-1:0] slice_read_addr;
    logic [MsgAddrW-1:0] slice_write_addr;

    // Gate the controls of this slice
    assign slice_read = read_en && live_q[slice];
    assign slice_write = wr_i.valid && live_q[slice];
    assign slice_read_addr = read_addr & {MsgAddrW{live_q[slice]}};
    assign slice_write_addr = write_addr & {MsgAddrW{live_q[slice]}};

    kao_ram_1r1w #(
        .Depth(MsgDepth),
        .Width(Bits)
    ) u_store (
        .clk_i  (clk_i),
        .re_i   (slice_read),
        .raddr_i(slice_read_addr),
        .rdata_o(read_word[Low+:Bits]),
        .we_i   (slice_write),
        .waddr_i(slice_write_addr),
        .wdata_i(write_word[Low+:Bits])
    );
  end

  // Register the zero flag of the first beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_q <= 1'b1;
    end else if (first_beat) begin
      zero_q <= beat_i.zero_msg;
    end
  end

  assign rd_data_o = zero_q ? '0 : read_word;

  // Register the access count for the activity counter
  // The slices form one store, so a read or a write counts once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sram_access_o <= '0;
    end else begin
      sram_access_o <= 2'(read_en) + 2'(wr_i.valid);
    end
  end

  // Only the layer fields of the beat address the store
  logic unused_beat;
  assign unused_beat = ^{beat_i.iter_first, beat_i.iter_last, beat_i.iter_tag, beat_i.last,
                         beat_i.beat, beat_i.restart, beat_i.set, beat_i.fallback, beat_i.col,
                         beat_i.slot};

  `KAO_ASSERT_INIT(AddressFits, MsgDepth == 2 ** MsgAddrW)
  `KAO_ASSERT_INIT(SlicesCoverWord, Slices * SliceW >= MsgWordW && (Slices - 1) * SliceW < MsgWordW)

  `KAO_ASSERT_KNOWN(BeatValidKnown, beat_i.valid)
  `KAO_ASSERT_KNOWN(WriteValidKnown, wr_i.valid)
  `KAO_ASSERT(ReadKnown, first_beat |-> !$isunknown({beat_i.ctx, beat_i.layer, beat_i.zero_msg}))
  `KAO_ASSERT(WriteKnown, wr_i.valid |-> !$isunknown({wr_i.ctx, wr_i.layer}))
  `KAO_ASSERT_NEVER(NoReadWriteCollision, read_en && wr_i.valid && read_addr == write_addr)
  `KAO_ASSERT(RingHoldsOnes, &live_q)

endmodule
