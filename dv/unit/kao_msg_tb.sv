// Message store unit test

module kao_msg_tb;
  import kao_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned ResetCycle = Cycles / 2;

  // Expect a control copy for every group of up to 15 of the 66 tiles
`ifdef KAO_ASAP7
  localparam int unsigned StoreCopies = 5;
`else
  localparam int unsigned StoreCopies = 1;
`endif

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  beat_t beat;
  cnu_out_t write;
  cmsg_word_t read_data;
  logic [1:0] sram_access;

  kao_msg u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .beat_i        (beat),
    .rd_data_o     (read_data),
    .wr_i          (write),
    .sram_access_o (sram_access)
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

  function automatic logic [MsgAddrW-1:0] address(logic ctx, logic [LayerW-1:0] layer);
    return {ctx, layer};
  endfunction

  // Drive one cycle of random beats and writes, never a write to the word read
  task automatic drive_random();
    beat = '0;
    write = '0;
    if ($urandom % 4 != 0) begin
      beat.valid = 1'b1;
      beat.kind = ($urandom % 4 == 0) ? beat_kind_e'(1 + $urandom % 3) : BeatLayer;
      beat.first = 1'($urandom % 2);
      beat.zero_msg = $urandom % 4 == 0;
      beat.ctx = 1'($urandom % 2);
      beat.layer = LayerW'($urandom);
      beat.col = ColW'($urandom);
    end
    if ($urandom % 3 == 0) begin
      write.valid = 1'b1;
      write.ctx = 1'($urandom % 2);
      write.layer = LayerW'($urandom);
      write.msg = random_word();
      if (beat.valid && beat.kind == BeatLayer && beat.first && !beat.zero_msg &&
          address(write.ctx, write.layer) == address(beat.ctx, beat.layer)) begin
        write.layer = write.layer + 1'b1;
      end
    end
  endtask

  // Check the outputs of the last cycle, then apply its write to the model
  task automatic check_cycle(beat_t last_beat, cnu_out_t last_write);
    logic first_beat;
    logic read_en;
    first_beat = last_beat.valid && last_beat.kind == BeatLayer && last_beat.first;
    read_en = first_beat && !last_beat.zero_msg;
    if (first_beat) begin
      expected = last_beat.zero_msg ? '0 : model[address(last_beat.ctx, last_beat.layer)];
      if (read_en) reads++;
      else zero_reads++;
    end
    check(read_data === cmsg_word_t'(expected), $sformatf(
          "read data of ctx %0d layer %0d differs", last_beat.ctx, last_beat.layer));
    check(sram_access === 2'(read_en) + 2'(last_write.valid), $sformatf(
          "access count %0d, expected %0d", sram_access, 2'(read_en) + 2'(last_write.valid)));
    if (last_write.valid) begin
      model[address(last_write.ctx, last_write.layer)] = last_write.msg;
      writes++;
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    reads = 0;
    zero_reads = 0;
    writes = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    beat = '0;
    write = '0;
    expected = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Check the control copies of the store
    $display("store has %0d control copies", u_dut.u_store.Copies);
    check(u_dut.u_store.Copies == StoreCopies, $sformatf(
          "store has %0d control copies, expected %0d", u_dut.u_store.Copies, StoreCopies));

    // Fill every word, because the macro models start with random contents
    $display("filling %0d words", MsgDepth);
    for (int unsigned word = 0; word < MsgDepth; word++) begin
      write = '0;
      write.valid = 1'b1;
      {write.ctx, write.layer} = MsgAddrW'(word);
      write.msg = random_word();
      model[word] = write.msg;
      @(negedge clk);
    end
    write = '0;
    @(negedge clk);
    check(read_data === '0, "read data not zero before the first read");

    $display("random reads and writes for %0d cycles", Cycles);
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle == ResetCycle) begin
        // Reset in mid-traffic, the store keeps its words and the read data is zero again
        $display("reset after %0d cycles", cycle);
        beat = '0;
        write = '0;
        @(negedge clk);
        check_cycle(beat, write);
        rst_n = 1'b0;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        expected = '0;
        @(negedge clk);
        check_cycle(beat, write);
      end
      drive_random();
      @(negedge clk);
      check_cycle(beat, write);
      if (cycle % 5000 == 4999) begin
        $display("%0d cycles, %0d reads, %0d zero reads, %0d writes", cycle + 1, reads,
                 zero_reads, writes);
      end
    end

    beat = '0;
    write = '0;
    repeat (2) @(negedge clk);
    check(reads > 1000 && zero_reads > 100 && writes > 1000, "too few reads or writes");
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
