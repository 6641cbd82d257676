// Message store unit test

module kao_msg_tb;
  import kao_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned ResetCycle = Cycles / 2;
  localparam int unsigned CleanCycles = Cycles / 4;
  localparam int unsigned StoreW = MsgWordW + Lanes;
  localparam int unsigned ReportDelay = 2;

  // Expect a control copy for every group of up to 15 tiles
  // One block fits 32 x 46 tiles (67 of them), four blocks 128 x 64 tiles (48).
  // Only the flop build has the flip backdoor, so the macro build runs clean.
`ifdef KAO_ASAP7
  localparam int unsigned StoreTiles = (Blocks == 1) ? 67 : (Blocks == 4) ? 48 : 0;
  localparam int unsigned StoreCopies = (StoreTiles + 14) / 15;
  localparam bit Flips = 1'b0;
`else
  localparam int unsigned StoreCopies = 1;
  localparam int unsigned StoreTiles = 0;
  localparam bit Flips = 1'b1;
`endif

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  beat_t beat;
  cnu_out_t write;
  cmsg_word_t read_data;
  ecc_report_t report;
  logic [Contexts-1:0] store_err;
  logic store_err_tag;
  logic [Blocks-1:0][1:0] sram_access;

  kao_msg u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .beat_i          (beat),
    .rd_data_o       (read_data),
    .wr_i            (write),
    .ecc_o           (report),
    .store_err_o     (store_err),
    .store_err_tag_o (store_err_tag),
    .sram_access_o   (sram_access)
  );

  always #5 clk = ~clk;

  int unsigned errors;
  int unsigned checks;
  int unsigned reads;
  int unsigned zero_reads;
  int unsigned writes;
  int unsigned seed;
  logic [MsgWordW-1:0] model[MsgDepth];
  logic [MsgWordW-1:0] expected;

  // Flips not yet overwritten, and the reports due at each check
  logic [StoreW-1:0] flipped[MsgDepth];
  ecc_report_t report_due[int];
  logic [Contexts-1:0] store_err_due[int];
  logic store_err_tag_due[int];
  int unsigned check_index;
  int unsigned flips;
  int unsigned silent_flips;
  int unsigned data_flips;
  int unsigned bad_reads;
  int unsigned reports;
  int unsigned tagged_reports[2];
  int unsigned region_reads;
  logic [Contexts-1:0] reported_contexts;
  logic [Blocks-1:0] counted_blocks;

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("FAIL %0t: %s", $time, message);
    end
  endtask

  function automatic logic [MsgWordW-1:0] random_word();
    logic [MsgWordW-1:0] word;
    for (int unsigned low = 0; low < MsgWordW; low += 32) begin
      word[low+:32] = $urandom;
    end
    return word;
  endfunction

  // Place layer l of context c at c * Layers + l
  function automatic logic [MsgAddrW-1:0] address(ctx_t ctx, logic [LayerW-1:0] layer);
    return MsgAddrW'(int'(ctx) * Layers + int'(layer));
  endfunction

  function automatic ctx_t word_ctx(int unsigned word);
    return CtxW'(word / Layers);
  endfunction

  function automatic logic [LayerW-1:0] word_layer(int unsigned word);
    return LayerW'(word % Layers);
  endfunction

  // Count the accesses of one block, by the block of each access's context
  function automatic logic [1:0] block_access(int unsigned block, logic read_en, ctx_t read_ctx,
                                              cnu_out_t write_value);
    return 2'(read_en && int'(read_ctx) / 2 == block) +
        2'(write_value.valid && int'(write_value.ctx) / 2 == block);
  endfunction

  // Parity of the check word of every lane against its stored bit
  function automatic bit word_fails(logic [StoreW-1:0] mask);
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (^{mask[MsgWordW+lane], mask[lane*MsgCheckW+:MsgCheckW]}) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Flip one to three bits of a random word, data or parity
  // Now and then a data bit and its lane's parity bit flip together, which
  // parity cannot see.
  task automatic flip_random();
    int unsigned word;
    int unsigned lane;
    logic [StoreW-1:0] mask;
    word = $urandom % MsgDepth;
    mask = '0;
    if ($urandom % 8 == 0) begin
      lane = $urandom % Lanes;
      mask[MsgWordW+lane] = 1'b1;
      mask[lane*MsgCheckW+$urandom%MsgCheckW] = 1'b1;
    end else begin
      for (int unsigned bit_count = 1 + $urandom % 3; bit_count > 0; bit_count--) begin
        if ($urandom % 4 == 0) mask[MsgWordW+$urandom%Lanes] = 1'b1;
        else mask[$urandom%MsgWordW] = 1'b1;
      end
    end
`ifndef KAO_ASAP7
    u_dut.u_store.flip(word, mask);
`endif
    model[word] ^= mask[MsgWordW-1:0];
    flipped[word] ^= mask;
    flips++;
    if (mask[MsgWordW-1:0] != '0) data_flips++;
    if (!word_fails(flipped[word])) silent_flips++;
  endtask

  // Drive one cycle of random beats and writes, never a write to the word read
  task automatic drive_random();
    beat = '0;
    write = '0;
    if ($urandom % 4 != 0) begin
      beat.valid = 1'b1;
      beat.kind = ($urandom % 4 == 0) ? beat_kind_e'(1 + $urandom % 3) : BeatLayer;
      beat.first = 1'($urandom % 2);
      beat.zero_msg = $urandom % 4 == 0;
      beat.iter_tag = 1'($urandom % 2);
      beat.ctx = CtxW'($urandom % Contexts);
      beat.layer = LayerW'($urandom);
      beat.col = ColW'($urandom);
    end
    if ($urandom % 3 == 0) begin
      write.valid = 1'b1;
      write.ctx = CtxW'($urandom % Contexts);
      write.layer = LayerW'($urandom);
      write.msg = random_word();
      if (beat.valid && beat.kind == BeatLayer && beat.first && !beat.zero_msg &&
          address(write.ctx, write.layer) == address(beat.ctx, beat.layer)) begin
        write.layer = write.layer + 1'b1;
      end
    end
  endtask

  // Check the outputs of the last cycle, then apply its write to the model
  // The data goes on as read, flips included, and a failing read is reported
  // two cycles after its data with the word address {ctx, layer} and the
  // iteration tag of the beat that read it.
  task automatic check_cycle(beat_t last_beat, cnu_out_t last_write);
    logic first_beat;
    logic read_en;
    logic [MsgAddrW-1:0] read_addr;
    ecc_report_t report_expected;
    logic [Contexts-1:0] store_err_expected;
    logic store_err_tag_expected;
    first_beat = last_beat.valid && last_beat.kind == BeatLayer && last_beat.first;
    read_en = first_beat && !last_beat.zero_msg;
    read_addr = address(last_beat.ctx, last_beat.layer);
    if (first_beat) begin
      expected = last_beat.zero_msg ? '0 : model[read_addr];
      if (read_en) reads++;
      else zero_reads++;
    end
    if (read_en && word_fails(flipped[read_addr])) begin
      report_expected = '0;
      report_expected.uncorrectable = EccCountW'(1);
      report_expected.store = StoreMsg;
      report_expected.ctx = CtxFieldW'(last_beat.ctx);
      report_expected.addr = EccAddrW'(read_addr);
      report_due[check_index+ReportDelay] = report_expected;
      store_err_due[check_index+ReportDelay] = Contexts'(1) << last_beat.ctx;
      store_err_tag_due[check_index+ReportDelay] = last_beat.iter_tag;
      bad_reads++;
    end
    report_expected = report_due.exists(check_index) ? report_due[check_index] : '0;
    store_err_expected = store_err_due.exists(check_index) ? store_err_due[check_index] : '0;
    store_err_tag_expected = store_err_tag_due.exists(check_index) ?
        store_err_tag_due[check_index] : 1'b0;
    report_due.delete(check_index);
    store_err_due.delete(check_index);
    store_err_tag_due.delete(check_index);
    if (report != '0) begin
      reports++;
      tagged_reports[store_err_tag]++;
      reported_contexts[report.ctx] = 1'b1;
    end
    check(report === report_expected, $sformatf("report %p, expected %p", report,
          report_expected));
    check(store_err === store_err_expected, $sformatf("store_err %b, expected %b", store_err,
          store_err_expected));
    check(store_err_tag === store_err_tag_expected, $sformatf(
          "store_err_tag %b, expected %b", store_err_tag, store_err_tag_expected));
    check_index++;
    check(read_data === cmsg_word_t'(expected), $sformatf(
          "read data of ctx %0d layer %0d differs", last_beat.ctx, last_beat.layer));
    for (int unsigned block = 0; block < Blocks; block++) begin
      logic [1:0] count;
      count = block_access(block, read_en, last_beat.ctx, last_write);
      if (count != 0) counted_blocks[block] = 1'b1;
      check(sram_access[block] === count, $sformatf("access count %0d of block %0d, expected %0d",
            sram_access[block], block, count));
    end
    if (last_write.valid) begin
      model[address(last_write.ctx, last_write.layer)] = last_write.msg;
      flipped[address(last_write.ctx, last_write.layer)] = '0;
      writes++;
    end
  endtask

  // Leave a failing word in the store's read register while in reset
  // The store has no reset, so its ports work while rst_n is low. The word is
  // written, its lane 0 parity bit is flipped, it is read, and the flip is
  // undone. At the release the read register then holds a failing word that no
  // beat asked for, as a store with random power-up contents can.
  task automatic read_bad_word_in_reset();
    int unsigned word;
    logic [StoreW-1:0] mask;
    word = $urandom % MsgDepth;
    mask = StoreW'(1) << MsgWordW;
    $display("reading failing word %0d in reset", word);

    // Write the word
    beat = '0;
    write = '0;
    write.valid = 1'b1;
    write.ctx = word_ctx(word);
    write.layer = word_layer(word);
    write.msg = random_word();
    model[word] = write.msg;
    flipped[word] = '0;
    @(negedge clk);

    // Flip its parity and read it
    write = '0;
`ifndef KAO_ASAP7
    u_dut.u_store.flip(word, mask);
`endif
    beat.valid = 1'b1;
    beat.kind = BeatLayer;
    beat.first = 1'b1;
    beat.ctx = word_ctx(word);
    beat.layer = word_layer(word);
    @(negedge clk);

    // Undo the flip in the stored word
    beat = '0;
`ifndef KAO_ASAP7
    u_dut.u_store.flip(word, mask);
`endif
  endtask

  initial begin
    errors = 0;
    checks = 0;
    reads = 0;
    zero_reads = 0;
    writes = 0;
    check_index = 0;
    flips = 0;
    silent_flips = 0;
    data_flips = 0;
    bad_reads = 0;
    reports = 0;
    tagged_reports = '{0, 0};
    region_reads = 0;
    reported_contexts = '0;
    counted_blocks = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    beat = '0;
    write = '0;
    expected = '0;

    // Leave a failing word in the read register at the first release
    @(negedge clk);
    if (Flips) read_bad_word_in_reset();
    else repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // Check the control copies of the store
    $display("store has %0d control copies", u_dut.u_store.Copies);
    check(u_dut.u_store.Copies == StoreCopies, $sformatf(
          "store has %0d control copies, expected %0d", u_dut.u_store.Copies, StoreCopies));
`ifdef KAO_ASAP7
    $display("store has %0d tiles of %0d x %0d bits", u_dut.u_store.DepthTiles *
             u_dut.u_store.WidthTiles, u_dut.u_store.TileDepth, u_dut.u_store.TileWidth);
    check(u_dut.u_store.DepthTiles * u_dut.u_store.WidthTiles == StoreTiles, $sformatf(
          "store has %0d tiles, expected %0d", u_dut.u_store.DepthTiles * u_dut.u_store.WidthTiles,
          StoreTiles));
`endif

    // Fill every word, because the macro models start with random contents
    $display("filling %0d words", MsgDepth);
    for (int unsigned word = 0; word < MsgDepth; word++) begin
      write = '0;
      write.valid = 1'b1;
      write.ctx = word_ctx(word);
      write.layer = word_layer(word);
      write.msg = random_word();
      model[word] = write.msg;
      flipped[word] = '0;
      @(negedge clk);
      check(report === '0 && store_err === '0, $sformatf(
            "report %p, store_err %b in fill cycle %0d before the first read", report,
            store_err, word));
    end
    write = '0;
    @(negedge clk);
    check(read_data === '0, "read data not zero before the first read");
    check(report === '0 && store_err === '0, "report before the first read");
    report_due.delete();
    store_err_due.delete();
    store_err_tag_due.delete();

    // Rewrite every layer of one context, then read every other context back
    $display("checking the regions of %0d contexts", Contexts);
    for (int unsigned writer = 0; writer < Contexts; writer++) begin
      for (int unsigned layer = 0; layer < Layers; layer++) begin
        beat = '0;
        write = '0;
        write.valid = 1'b1;
        write.ctx = CtxW'(writer);
        write.layer = LayerW'(layer);
        write.msg = random_word();
        @(negedge clk);
        check_cycle(beat, write);
      end
      write = '0;
      for (int unsigned reader = 0; reader < Contexts; reader++) begin
        for (int unsigned layer = 0; layer < Layers; layer++) begin
          if (reader == writer) continue;
          beat = '0;
          beat.valid = 1'b1;
          beat.kind = BeatLayer;
          beat.first = 1'b1;
          beat.ctx = CtxW'(reader);
          beat.layer = LayerW'(layer);
          @(negedge clk);
          check_cycle(beat, write);
          region_reads++;
        end
      end
    end
    beat = '0;
    @(negedge clk);
    check_cycle(beat, write);
    $display("%0d reads of other contexts after each context's writes", region_reads);

    $display("random reads and writes for %0d cycles, clean for the first %0d", Cycles,
             CleanCycles);
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle == ResetCycle) begin
        // Reset in mid-traffic, the store keeps its words and the read data is zero again
        $display("reset after %0d cycles", cycle);
        beat = '0;
        write = '0;
        @(negedge clk);
        check_cycle(beat, write);
        rst_n = 1'b0;
        @(negedge clk);
        if (Flips) read_bad_word_in_reset();
        else repeat (2) @(negedge clk);
        rst_n = 1'b1;
        expected = '0;
        report_due.delete();
        store_err_due.delete();
        store_err_tag_due.delete();
        @(negedge clk);
        check_cycle(beat, write);
      end
      if (cycle == CleanCycles) begin
        check(reports == 0, $sformatf("%0d reports in the clean cycles", reports));
        $display("%0d clean cycles without a report", cycle);
      end
      drive_random();
      if (Flips && cycle >= CleanCycles && (cycle + 8 < ResetCycle || cycle > ResetCycle + 8)) begin
        if ($urandom % 40 == 0) flip_random();
      end
      @(negedge clk);
      check_cycle(beat, write);
      if (cycle % 5000 == 4999) begin
        $display("%0d cycles, %0d reads, %0d zero reads, %0d writes, %0d flips, %0d reports",
                 cycle + 1, reads, zero_reads, writes, flips, reports);
      end
    end

    beat = '0;
    write = '0;
    repeat (ReportDelay + 1) begin
      @(negedge clk);
      check_cycle(beat, write);
    end
    check(reads > 1000 && zero_reads > 100 && writes > 1000, "too few reads or writes");
    check(report_due.size() == 0, "reports never appeared");
    $display("%0d flips (%0d in data, %0d leaving parity even), %0d failing reads, %0d reports",
             flips, data_flips, silent_flips, bad_reads, reports);
    $display("%0d reports with iteration tag 0, %0d with tag 1", tagged_reports[0],
             tagged_reports[1]);
    if (Flips) begin
      check(bad_reads > 50 && silent_flips > 0 && data_flips > 0, "too few flips or failing reads");
      check(tagged_reports[0] > 10 && tagged_reports[1] > 10, "too few reports of either tag");
    end else begin
      check(reports == 0, "report in a run without flips");
    end
    $display("contexts reported %b, blocks counted %b", reported_contexts, counted_blocks);
    check(counted_blocks == '1, "a block never had an access counted");
    if (Flips) check(reported_contexts == '1, "a context never had a failing read reported");
    $display("checks %0d", checks);
    if (errors == 0) $display("PASS kao_msg_tb");
    else $display("FAIL kao_msg_tb: %0d errors", errors);
    $finish;
  end

  // Watchdog
  initial begin
    #(20 * (Cycles + 100) * 10);
    $display("FAIL kao_msg_tb: watchdog");
    $finish;
  end

endmodule
