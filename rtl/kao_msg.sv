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

    // Read checks
    output ecc_report_t                ecc_o,
    output logic        [Contexts-1:0] store_err_o,
    output logic                       store_err_tag_o,

    // Activity, by the block of each access's context
    output logic [Blocks-1:0][1:0] sram_access_o
);

  localparam int unsigned StoreW = MsgWordW + Lanes;

  logic first_beat;
  logic read_en;
  logic [MsgAddrW-1:0] read_addr;
  logic [MsgAddrW-1:0] write_addr;
  logic [MsgWordW-1:0] read_word;
  logic [StoreW-1:0] store_rword;
  logic [Lanes-1:0] write_parity;
  logic [Lanes-1:0] read_parity;
  logic zero_q;

  assign first_beat = beat_i.valid && beat_i.kind == BeatLayer && beat_i.first;

  // Skip the read in the first iteration of a leg, the word is zero anyway
  assign read_en    = first_beat && !beat_i.zero_msg;

  // Place context c at c * Layers, a concatenation because Layers is a power of two
  assign read_addr  = {beat_i.ctx, beat_i.layer};
  assign write_addr = {wr_i.ctx, wr_i.layer};

  // Store one parity bit per lane above the data
  kao_parity #(
      .DataWidth   (MsgWordW),
      .SegmentWidth(MsgCheckW)
  ) u_write_parity (
      .data_i  (wr_i.msg),
      .parity_o(write_parity)
  );

  // Give every tile group its own buffered copy of the controls
  // The beat arrives in the access cycle, so the registered copies of the line
  // stores would read a cycle late here.
  kao_ram_1r1w #(
      .Depth        (MsgDepth),
      .Width        (StoreW),
      .BufferControl(1'b1)
  ) u_store (
      .clk_i  (clk_i),
      .re_i   (read_en),
      .raddr_i(read_addr),
      .rdata_o(store_rword),
      .we_i   (wr_i.valid),
      .waddr_i(write_addr),
      .wdata_i({write_parity, wr_i.msg})
  );

  assign read_word = store_rword[MsgWordW-1:0];

  kao_parity #(
      .DataWidth   (MsgWordW),
      .SegmentWidth(MsgCheckW)
  ) u_read_parity (
      .data_i  (read_word),
      .parity_o(read_parity)
  );

  // Check every read in the cycle after its data
  // The word goes on as read in stage 1, the lane mismatches are registered in
  // stage 2 and the report in stage 3. These registers are reloaded in every
  // engine cycle, and the engine clock runs well past the last message read, so
  // the report and store_err_o are zero whenever that clock stops.
  logic data_valid_q;
  logic [MsgAddrW-1:0] data_addr_q;
  logic data_tag_q;
  logic [Lanes-1:0] fail_q;
  logic [MsgAddrW-1:0] fail_addr_q;
  logic fail_tag_q;
  logic failed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
      fail_q       <= '0;
    end else begin
      data_valid_q <= read_en;
      fail_q       <= data_valid_q ? read_parity ^ store_rword[StoreW-1:MsgWordW] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    data_addr_q <= read_addr;
    data_tag_q  <= beat_i.iter_tag;
    fail_addr_q <= data_addr_q;
    fail_tag_q  <= data_tag_q;
  end

  // Report the failing word, its address is {ctx, layer}
  // The iteration tag goes with the flag, so that kao_sched can drop the flag of a
  // read made by the iteration issued ahead of a converged verdict.
  ctx_t fail_ctx;

  assign failed = |fail_q;
  assign fail_ctx = fail_addr_q[MsgAddrW-1-:CtxW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_o           <= '0;
      store_err_o     <= '0;
      store_err_tag_o <= 1'b0;
    end else begin
      ecc_o <= '0;
      store_err_o <= '0;
      store_err_tag_o <= 1'b0;
      if (failed) begin
        ecc_o.uncorrectable <= EccCountW'(1);
        ecc_o.store <= StoreMsg;
        ecc_o.ctx <= CtxFieldW'(fail_ctx);
        ecc_o.addr <= EccAddrW'(fail_addr_q);
        store_err_o[fail_ctx] <= 1'b1;
        store_err_tag_o <= fail_tag_q;
      end
    end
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

  // Register the access counts for the activity counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sram_access_o <= '0;
    end else begin
      for (int unsigned block = 0; block < Blocks; block++) begin
        sram_access_o[block] <= 2'(read_en && ctx_block(beat_i.ctx) == BlockW'(block)) +
            2'(wr_i.valid && ctx_block(wr_i.ctx) == BlockW'(block));
      end
    end
  end

  // Only the layer fields and the iteration tag of the beat are used
  logic unused_beat;
  assign unused_beat = ^{beat_i.iter_first, beat_i.iter_last, beat_i.last,
                         beat_i.beat, beat_i.restart, beat_i.set, beat_i.fallback, beat_i.corr, beat_i.col,
                         beat_i.slot};

  `KAO_ASSERT_INIT(AddressFits, MsgAddrW == CtxW + LayerW && Layers == 2 ** LayerW)

  `KAO_ASSERT_KNOWN(BeatValidKnown, beat_i.valid)
  `KAO_ASSERT_KNOWN(WriteValidKnown, wr_i.valid)
  `KAO_ASSERT(ReadKnown, first_beat |-> !$isunknown({beat_i.ctx, beat_i.layer, beat_i.zero_msg}))
  `KAO_ASSERT(WriteKnown, wr_i.valid |-> !$isunknown({wr_i.ctx, wr_i.layer}))
  `KAO_ASSERT_NEVER(NoReadWriteCollision, read_en && wr_i.valid && read_addr == write_addr)

  // Keep every access in the region of its context
  function automatic logic in_region(logic [MsgAddrW-1:0] address, ctx_t ctx);
    return int'(address) >= int'(ctx) * Layers && int'(address) < (int'(ctx) + 1) * Layers;
  endfunction

  `KAO_ASSERT(ReadInRegion, read_en |-> in_region(read_addr, beat_i.ctx))
  `KAO_ASSERT(WriteInRegion, wr_i.valid |-> in_region(write_addr, wr_i.ctx))

  // A report must never outlive its read, because the register would then hold
  // it while the engine clock is off.
  `KAO_ASSERT_KNOWN(ReportKnown, {ecc_o, store_err_o, store_err_tag_o})
  `KAO_ASSERT(ReportWithStoreErr, (ecc_o.uncorrectable != '0) == (store_err_o != '0))
  `KAO_ASSERT(ReportAfterRead, ecc_o != '0 |-> $past(read_en, 3))
  `KAO_ASSERT(TagOnlyWithFlag, store_err_tag_o |-> store_err_o != '0)

endmodule
