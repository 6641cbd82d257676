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

  logic first_beat;
  logic read_en;
  logic [MsgAddrW-1:0] read_addr;
  logic [MsgAddrW-1:0] write_addr;
  logic [MsgWordW-1:0] read_word;
  logic zero_q;

  assign first_beat = beat_i.valid && beat_i.kind == BeatLayer && beat_i.first;

  // Skip the read in the first iteration of a leg, the word is zero anyway
  assign read_en    = first_beat && !beat_i.zero_msg;
  assign read_addr  = {beat_i.ctx, beat_i.layer};
  assign write_addr = {wr_i.ctx, wr_i.layer};

  // Give every tile group its own buffered copy of the controls
  // The beat arrives in the access cycle, so the registered copies of the line
  // stores would read a cycle late here.
  kao_ram_1r1w #(
      .Depth        (MsgDepth),
      .Width        (MsgWordW),
      .BufferControl(1'b1)
  ) u_store (
      .clk_i  (clk_i),
      .re_i   (read_en),
      .raddr_i(read_addr),
      .rdata_o(read_word),
      .we_i   (wr_i.valid),
      .waddr_i(write_addr),
      .wdata_i(wr_i.msg)
  );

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

  `KAO_ASSERT_KNOWN(BeatValidKnown, beat_i.valid)
  `KAO_ASSERT_KNOWN(WriteValidKnown, wr_i.valid)
  `KAO_ASSERT(ReadKnown, first_beat |-> !$isunknown({beat_i.ctx, beat_i.layer, beat_i.zero_msg}))
  `KAO_ASSERT(WriteKnown, wr_i.valid |-> !$isunknown({wr_i.ctx, wr_i.layer}))
  `KAO_ASSERT_NEVER(NoReadWriteCollision, read_en && wr_i.valid && read_addr == write_addr)

endmodule
