// AXI4 manager unit test

`include "kao_assert.svh"

module kao_dma_tb;
  import kao_pkg::*;

  localparam int ImageBeats = ImageBytes / 8;

  logic clk;
  logic rst_n;

  logic fetch_start;
  logic [AxiAddrW-1:0] fetch_base;
  logic [AxiAddrW-1:0] fetch_len;
  logic fetch_abort;
  logic img_valid;
  logic [ImageWordW-1:0] img_data;
  logic img_err;
  logic img_last;
  logic fetch_busy;
  logic ring_clear;
  esc_beat_t [Blocks-1:0] esc;
  logic [Blocks-1:0] esc_ready;
  logic [AxiAddrW-1:0] esc_base;
  logic [EscIndexW-1:0] esc_size;
  logic [EscIndexW-1:0] esc_cons;
  logic [EscIndexW-1:0] esc_prod;
  logic [Blocks-1:0] escalation;
  logic [Blocks-1:0] esc_drop;
  logic dma_err;
  logic [Blocks-1:0] idle;
  ecc_report_t ecc;
  int unsigned correlated_headers;

  logic [AxiIdW-1:0] awid;
  logic [AxiAddrW-1:0] awaddr;
  logic [AxiLenW-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [AxiDataW-1:0] wdata;
  logic [AxiDataW/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AxiIdW-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AxiIdW-1:0] arid;
  logic [AxiAddrW-1:0] araddr;
  logic [AxiLenW-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [AxiIdW-1:0] rid;
  logic [AxiDataW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  int unsigned seed;
  int unsigned checks;
  int unsigned errors;

  kao_dma u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .fetch_start_i  (fetch_start),
      .fetch_base_i   (fetch_base),
      .fetch_len_i    (fetch_len),
      .fetch_abort_i  (fetch_abort),
      .img_valid_o    (img_valid),
      .img_data_o     (img_data),
      .img_err_o      (img_err),
      .img_last_o     (img_last),
      .fetch_busy_o   (fetch_busy),
      .ring_clear_i   (ring_clear),
      .esc_i          (esc),
      .esc_ready_o    (esc_ready),
      .esc_base_i     (esc_base),
      .esc_size_i     (esc_size),
      .esc_cons_i     (esc_cons),
      .esc_prod_o     (esc_prod),
      .escalation_o   (escalation),
      .esc_drop_o     (esc_drop),
      .dma_err_o      (dma_err),
      .idle_o         (idle),
      .ecc_o          (ecc),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("FAIL %s (time %0t)", what, $time);
    end
  endtask

  // Host memory contents are a function of the address
  function automatic logic [63:0] memory_word(logic [31:0] addr);
    return {addr ^ 32'hA5A5_0F0F, ~addr};
  endfunction

  // Read subordinate with random ready, gaps and up to six bursts accepted
  typedef struct {
    logic [31:0] addr;
    int beats;
  } burst_t;

  burst_t read_bursts[$];
  logic [31:0] error_addr;
  int reads_open;
  int reads_peak;
  int read_beat;
  int ar_count;
  bit ar_after_abort;
  bit abort_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_bursts.delete();
      reads_open = 0;
      read_beat  = 0;
    end else begin
      if (arvalid && arready) begin
        burst_t burst;
        burst.addr  = araddr;
        burst.beats = int'(arlen) + 1;
        check(
            arid == 0 && arsize == 3'd3 && arburst == 2'b01 && arcache == 4'b0011 && arprot == 3'd0,
            "AR attributes");
        check(burst.beats <= 256, "AR at most 256 beats");
        check(araddr[2:0] == 0, "AR aligned");
        check((int'(araddr[11:0]) + burst.beats * 8) <= 4096, "AR within 4 KB");
        if (abort_seen) ar_after_abort = 1;
        read_bursts.push_back(burst);
        reads_open++;
        ar_count++;
        if (reads_open > reads_peak) reads_peak = reads_open;
      end
      if (rvalid && rready) begin
        read_beat++;
        if (rlast) begin
          void'(read_bursts.pop_front());
          reads_open--;
          read_beat = 0;
        end
      end
    end
  end

  always @(negedge clk) begin
    arready <= $urandom_range(2) != 0;
    if (rvalid && !rready) begin
      // Hold the beat
    end else if (read_bursts.size() > 0 && $urandom_range(4) != 0) begin
      logic [31:0] addr;
      addr = read_bursts[0].addr + 32'(read_beat * 8);
      rvalid <= 1'b1;
      rid <= '0;
      rdata <= memory_word(addr);
      rresp <= addr == error_addr ? 2'b10 : 2'b00;
      rlast <= read_beat == read_bursts[0].beats - 1;
    end else begin
      rvalid <= 1'b0;
    end
  end

  // Fetch one image and compare the stream
  task automatic fetch(logic [31:0] base, int abort_after);
    int words = 0;
    int cycles = 0;
    bit last_seen = 0;
    @(negedge clk);
    fetch_start = 1'b1;
    fetch_base = base;
    fetch_len = 32'(ImageBytes);
    abort_seen = 0;
    ar_after_abort = 0;
    @(negedge clk);
    fetch_start = 1'b0;
    while ((fetch_busy || cycles < 3) && cycles < 40000) begin
      @(posedge clk);
      #1;
      cycles++;
      if (img_valid) begin
        logic [31:0] addr = base + 32'(words * 8);
        check(!abort_seen, "no word after abort");
        check(img_data == memory_word(addr), $sformatf("image word %0d", words));
        check(img_err == (addr == error_addr), $sformatf("error flag of word %0d", words));
        check(img_last == (words == ImageBeats - 1), $sformatf("last flag of word %0d", words));
        last_seen |= img_last;
        words++;
      end
      if (words == abort_after && !abort_seen) begin
        @(negedge clk);
        fetch_abort = 1'b1;
        @(negedge clk);
        fetch_abort = 1'b0;
        abort_seen  = 1;
        // Let a pending request settle before watching for new ones
        if (arvalid) @(posedge clk iff arready);
        #1;
        ar_after_abort = 0;
      end
    end
    check(!fetch_busy, "fetch finished");
    check(reads_open == 0, "every burst ended");
    if (abort_after < 0) begin
      check(words == ImageBeats && last_seen, $sformatf("%0d words from 0x%08h", words, base));
    end else begin
      check(!ar_after_abort, "no request after abort");
    end
  endtask

  // Escalation write subordinate
  typedef struct {
    logic [31:0] addr;
    logic [63:0] words[EscRecordWords];
  } record_t;

  logic [31:0] aw_queue[$];
  logic [63:0] w_words[$];
  record_t written[$];
  int b_pending;
  bit b_hold;
  bit b_error;
  int escalations;
  int drops;
  int dma_errors;
  int block_escalations[Blocks];
  int block_drops[Blocks];
  int b_delay;
  int w_stall_percent;
  ecc_report_t ecc_seen[$];
  longint cycle_count;
  longint first_beat_cycle;
  bit first_seen;
  longint last_beat_cycle;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int block = 0; block < Blocks; block++) begin
        escalations += int'(escalation[block]);
        drops += int'(esc_drop[block]);
        block_escalations[block] += int'(escalation[block]);
        block_drops[block] += int'(esc_drop[block]);
      end
      dma_errors += int'(dma_err);
      if (ecc !== '0) ecc_seen.push_back(ecc);
      cycle_count++;
      for (int block = 0; block < Blocks; block++) begin
        if (esc[block].valid && esc[block].first && !first_seen) begin
          first_beat_cycle = cycle_count;
          first_seen = 1'b1;
        end
        if (esc[block].valid && esc[block].last) last_beat_cycle = cycle_count;
      end
      if (awvalid && awready) begin
        check(
            awid == 2'd1 && awlen == 8'd16 && awsize == 3'd3 && awburst == 2'b01
              && awcache == 4'b0011 && awprot == 3'd0,
            "AW attributes");
        aw_queue.push_back(awaddr);
      end
      if (wvalid && wready) begin
        check(wstrb == 8'hFF, "all strobes");
        w_words.push_back(wdata);
        check(wlast == (w_words.size() == EscRecordWords), "WLAST on word 17 only");
      end
      if (aw_queue.size() > 0 && w_words.size() >= EscRecordWords) begin
        record_t record;
        record.addr = aw_queue.pop_front();
        for (int word = 0; word < EscRecordWords; word++) record.words[word] = w_words.pop_front();
        written.push_back(record);
        b_pending++;
      end
      if (bvalid && bready) b_pending--;
    end
  end

  always @(negedge clk) begin
    awready <= $urandom_range(99) >= w_stall_percent / 2;
    wready  <= $urandom_range(99) >= w_stall_percent;
    if (bvalid && !bready) begin
      // Hold the response
    end else if (b_pending > (bvalid ? 1 : 0) && !b_hold && $urandom_range(b_delay) == 0) begin
      bvalid <= 1'b1;
      bid <= 2'd1;
      bresp <= b_error ? 2'b10 : 2'b00;
    end else begin
      bvalid <= 1'b0;
    end
  end

  // Send one record of eight beats once the block holds the grant
  // A basis of -1 draws one at random.
  task automatic send_record(int tag, output record_t expected, input int block = 0,
                             input int basis = -1);
    esc_header_t header;
    logic [63:0] word;
    header = '0;
    header.block = BlockFieldW'(block);
    header.window = WindowW'($urandom);
    header.first_round = RoundW'($urandom);
    header.rounds = (WinRoundW + 1)'($urandom);
    header.legs = LegW'($urandom);
    header.iterations = IterW'($urandom);
    header.basis = basis < 0 ? 1'($urandom) : 1'(basis);
    header.flags = win_flags_t'($urandom);
    header.store_err = 1'($urandom);
    header.correlated = 1'($urandom);
    if (header.correlated) correlated_headers++;

    // Place the fields as the record table of the specification gives them
    word = '0;
    word[13:0] = header.window;
    word[29:14] = header.first_round;
    word[33:30] = header.rounds;
    word[37:34] = header.legs;
    word[46:38] = header.iterations;
    word[47] = header.basis;
    word[54:48] = header.flags;
    word[55] = header.store_err;
    word[56] = header.correlated;
    word[58:57] = 2'(block);
    expected.words[0] = word;
    @(negedge clk);
    while (!esc_ready[block]) @(negedge clk);
    for (int round = 0; round < WinRounds; round++) begin
      logic [DetW-1:0] data = {$urandom, $urandom, 32'(tag), 32'(round)};
      if (round > 0) @(negedge clk);
      esc[block].valid = 1'b1;
      esc[block].first = round == 0;
      esc[block].last = round == WinRounds - 1;
      esc[block].header = round == 0 ? header : esc_header_t'({$urandom, $urandom});
      esc[block].data = data;
      expected.words[1+2*round] = data[63:0];
      expected.words[2+2*round] = data[127:64];
    end
    @(negedge clk);
    esc[block] = '0;
  endtask

  task automatic wait_idle();
    int cycles = 0;
    repeat (3) @(posedge clk);
    while (idle != '1 && cycles < 4000) begin
      @(posedge clk);
      cycles++;
    end
    check(idle == '1, "escalation writes drained");
    repeat (2) @(posedge clk);
    #1;
  endtask

  task automatic expect_written(record_t expected, int slot, string what);
    check(written.size() > 0, {what, ": record written"});
    if (written.size() > 0) begin
      record_t got = written.pop_front();
      check(got.addr == esc_base + 32'(256 * slot), $sformatf("%s: address 0x%08h", what, got.addr
            ));
      for (int word = 0; word < EscRecordWords; word++) begin
        check(got.words[word] == expected.words[word], $sformatf("%s: word %0d", what, word));
      end
    end
  endtask

  task automatic test_escalation();
    record_t first;
    record_t second;
    record_t third;
    esc_base = 32'h8000_1000;
    esc_size = 16'd8;
    esc_cons = 16'd0;

    // Write one record
    send_record(1, first);
    wait_idle();
    expect_written(first, 0, "single record");
    check(esc_prod == 1 && escalations == 1, $sformatf(
          "producer advanced once: %0d %0d", esc_prod, escalations));

    // Third record finds its basis's slot taken
    b_hold = 1;
    send_record(2, first, 0, 0);
    send_record(3, second, 0, 1);
    send_record(4, third, 0, $urandom_range(1));
    check(drops == 1, "third record dropped on a full queue");
    b_hold = 0;
    wait_idle();
    expect_written(first, 1, "queued record 1");
    expect_written(second, 2, "queued record 2");
    check(written.size() == 0 && esc_prod == 3 && escalations == 3, "two more written");

    // Error response keeps the index
    b_error = 1;
    send_record(5, first);
    wait_idle();
    b_error = 0;
    expect_written(first, 3, "record with error response");
    check(esc_prod == 3 && dma_errors == 1 && escalations == 3, "error not counted");
    send_record(6, first);
    wait_idle();
    expect_written(first, 3, "record after error");
    check(esc_prod == 4, "producer advanced after error");

    // Ring full counting the producer
    esc_cons = 16'd5;
    send_record(7, first);
    wait_idle();
    check(drops == 2 && written.size() == 0, "ring full drops");
    esc_cons = 16'd6;
    send_record(8, first);
    wait_idle();
    expect_written(first, 4, "record with ring space");

    // Ring full counting a queued record
    b_hold   = 1;
    esc_cons = 16'd7;
    send_record(9, first, 0, 0);
    send_record(10, second, 0, 1);
    check(drops == 3, "ring full counting the queued record");
    b_hold = 0;
    wait_idle();
    expect_written(first, 5, "record before a full ring");

    // Wrap at the ring size
    esc_size = 16'd7;
    esc_cons = 16'd2;
    send_record(11, first);
    wait_idle();
    expect_written(first, 6, "record in the last slot");
    check(esc_prod == 0, "producer wraps");

    // Disabled ring and RUN
    esc_size = 16'd0;
    send_record(12, first);
    wait_idle();
    check(drops == 4 && written.size() == 0, "disabled ring drops");
    esc_size = 16'd4;
    esc_cons = 16'd0;
    send_record(13, first);
    wait_idle();
    expect_written(first, 0, "record after re-enable");
    check(esc_prod == 1, "producer after re-enable");
    @(negedge clk);
    ring_clear = 1'b1;
    @(negedge clk);
    ring_clear = 1'b0;
    check(esc_prod == 0, "ring clear resets the producer");
  endtask

  // Pulse the ring clear
  task automatic clear_ring();
    @(negedge clk);
    ring_clear = 1'b1;
    @(negedge clk);
    ring_clear = 1'b0;
  endtask

  // Correct a single flip in a queued record, drop a record with a double flip
  task automatic test_queue_ecc();
    localparam int StoreWidth = DetW + secded_check_width(DetW, EccSegmentW);
    localparam int Block = Blocks - 1;
    record_t held;
    record_t queued;
    int ctx;
    int round;
    int first_bit;
    int second_bit;
    int drops_before;
    int escalations_before;

    esc_base = 32'h8000_2000;
    esc_size = 16'd16;
    esc_cons = 16'd0;
    clear_ring();
    ecc_seen.delete();
    ctx = int'(block_ctx(block_t'(Block), BasisZ));

    // Flip one bit while the record waits behind a held response
    b_hold = 1;
    send_record(30, held, Block, 0);
    send_record(31, queued, Block, 1);
    round = $urandom_range(WinRounds - 1);
    first_bit = $urandom_range(StoreWidth - 1);
    u_dut.u_queue.u_store.flip_bit(ctx * WinRounds + round, first_bit);
    b_hold = 0;
    wait_idle();
    expect_written(held, 0, "record ahead of the flipped one");
    expect_written(queued, 1, "record with a corrected bit");
    check(ecc_seen.size() == 1, $sformatf("%0d reports for one flip", ecc_seen.size()));
    if (ecc_seen.size() > 0) begin
      ecc_report_t report = ecc_seen.pop_front();
      check(report.corrected == 1 && report.uncorrectable == 0 && report.store == StoreEscQueue
            && report.ctx == CtxFieldW'(ctx)
            && report.addr == EccAddrW'(ctx * WinRounds + round),
            $sformatf("report of a corrected bit %h", report));
    end
    check(esc_prod == 2 && block_escalations[Block] >= 2, "corrected record published");

    // Flip two data bits of one segment
    drops_before = block_drops[Block];
    escalations_before = escalations;
    b_hold = 1;
    send_record(32, held, Block, 0);
    send_record(33, queued, Block, 1);
    round = $urandom_range(WinRounds - 1);
    first_bit = $urandom_range(63);
    do second_bit = $urandom_range(63); while (second_bit == first_bit);
    u_dut.u_queue.u_store.flip_bit(ctx * WinRounds + round, first_bit);
    u_dut.u_queue.u_store.flip_bit(ctx * WinRounds + round, second_bit);
    b_hold = 0;
    wait_idle();
    expect_written(held, 2, "record ahead of the broken one");
    check(written.size() == 1, "broken record still written to the bus");
    if (written.size() > 0) void'(written.pop_front());
    check(esc_prod == 3, $sformatf("producer %0d after a broken record", esc_prod));
    check(block_drops[Block] == drops_before + 1 && escalations == escalations_before + 1,
          "broken record counted as a drop of its block");
    check(ecc_seen.size() == 1, $sformatf("%0d reports for one double flip", ecc_seen.size()));
    if (ecc_seen.size() > 0) begin
      ecc_report_t report = ecc_seen.pop_front();
      check(report.corrected == 0 && report.uncorrectable == 1 && report.store == StoreEscQueue
            && report.ctx == CtxFieldW'(ctx)
            && report.addr == EccAddrW'(ctx * WinRounds + round),
            $sformatf("report of a double flip %h", report));
    end

    // Take the next record into the slot that was not published
    send_record(34, held, Block, 1);
    wait_idle();
    expect_written(held, 3, "record after the broken one");
    check(esc_prod == 4 && ecc_seen.size() == 0, "clean record after the broken one");
  endtask

  // Eight records of eight contexts at once, to a slow host
  task automatic test_blocks();
    record_t expected[Contexts][$];
    int last_slot[Contexts];
    int slot;

    esc_base = 32'h8001_0000;
    esc_size = 16'd15;
    esc_cons = 16'd0;
    clear_ring();
    b_delay = 12;
    w_stall_percent = 60;
    block_escalations = '{default: 0};
    block_drops = '{default: 0};
    last_slot = '{default: -1};
    slot = 0;
    for (int wave = 0; wave < 2; wave++) begin
      first_seen = 1'b0;
      for (int block = 0; block < Blocks; block++) begin
        fork
          automatic int b = block;
          begin
            for (int basis = 0; basis < Bases; basis++) begin
              record_t record;
              send_record(100 + 10 * wave + 2 * b + basis, record, b, basis);
              expected[2*b+basis].push_back(record);
            end
          end
        join_none
      end
      wait fork;
      $display("kao_dma_tb: wave %0d beats from cycle %0d to %0d", wave, first_beat_cycle, last_beat_cycle);
      check(last_beat_cycle - first_beat_cycle < 96, $sformatf(
            "eight records took %0d cycles", last_beat_cycle - first_beat_cycle + 1));
      wait_idle();
      check(written.size() == Contexts, $sformatf("%0d of %0d records written", written.size(),
                                                  Contexts));
      while (written.size() > 0) begin
        record_t got = written.pop_front();
        int ctx = int'(got.words[0][58:57]) * 2 + int'(got.words[0][47]);
        check(got.addr == esc_base + 32'(256 * (slot % 15)), $sformatf("record in ring slot %0d", slot));
        check(ctx < Contexts && expected[ctx].size() > 0, $sformatf("record of context %0d", ctx));
        if (ctx < Contexts && expected[ctx].size() > 0) begin
          record_t want = expected[ctx].pop_front();
          for (int word = 0; word < EscRecordWords; word++) begin
            check(got.words[word] == want.words[word], $sformatf(
                  "context %0d word %0d", ctx, word));
          end
          check(slot > last_slot[ctx], "order within a context");
          last_slot[ctx] = slot;
        end
        slot++;
      end
      esc_cons = 16'(slot % 15);
    end
    for (int block = 0; block < Blocks; block++) begin
      check(block_escalations[block] == 4 && block_drops[block] == 0, $sformatf(
            "block %0d: %0d escalations, %0d drops", block, block_escalations[block],
            block_drops[block]));
    end
    check(esc_prod == 16'(slot % 15), "producer after both waves");
    b_delay = 2;
    w_stall_percent = 25;

    // Drop for an occupied slot in block 2 and for a full ring in block 1
    $display("kao_dma_tb: drops counted per block");
    block_drops = '{default: 0};
    b_hold = 1;
    clear_ring();
    esc_size = 16'd2;
    esc_cons = 16'd0;
    begin
      record_t kept;
      record_t lost;
      send_record(200, kept, 2, 0);
      send_record(201, lost, 2, 0);
      send_record(202, lost, 1, 1);
      repeat (3) @(negedge clk);
      check(block_drops[0] == 0 && block_drops[1] == 1 && block_drops[2] == 1 &&
            block_drops[3] == 0, $sformatf("drops per block %p", block_drops));
      b_hold = 0;
      wait_idle();
      expect_written(kept, 0, "record kept before the drops");
      check(written.size() == 0, "dropped records not written");
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("kao_dma_tb: seed %0d", seed);
    checks = 0;
    errors = 0;
    fetch_start = 0;
    fetch_base = '0;
    fetch_len = '0;
    fetch_abort = 0;
    ring_clear = 0;
    esc = '0;
    b_delay = 2;
    w_stall_percent = 25;
    block_escalations = '{default: 0};
    block_drops = '{default: 0};
    esc_base = '0;
    esc_size = '0;
    esc_cons = '0;
    error_addr = 32'hFFFF_FFFF;
    rvalid = 0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 0;
    bvalid = 0;
    bid = '0;
    bresp = '0;
    awready = 0;
    wready = 0;
    arready = 0;
    b_hold = 0;
    b_error = 0;
    cycle_count = 0;
    first_beat_cycle = 0;
    first_seen = 1'b1;
    last_beat_cycle = 0;
    escalations = 0;
    drops = 0;
    dma_errors = 0;
    b_pending = 0;
    reads_peak = 0;
    ar_count = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    check(!arvalid && !awvalid && !wvalid && !rready && !bready, "AXI quiet in reset");
    rst_n = 1'b1;

    $display("kao_dma_tb: image fetches");
    fetch(32'h0000_0FF8, -1);
    fetch(32'h0002_0000, -1);
    for (int trial = 0; trial < 4; trial++) begin
      logic [31:0] base;
      base = {$urandom} & 32'hFFFF_FFF8;
      base = base > 32'hFFFF_0000 ? base - 32'h0001_0000 : base;
      error_addr = trial == 2 ? base + 32'(8 * $urandom_range(ImageBeats - 1)) : 32'hFFFF_FFFF;
      fetch(base, -1);
    end
    check(reads_peak > 1 && reads_peak <= 4, $sformatf("reads outstanding peak %0d", reads_peak));
    error_addr = 32'hFFFF_FFFF;

    $display("kao_dma_tb: fetch abort");
    fetch(32'h0004_0A00, 37);
    fetch(32'h0004_0A00, 900);
    fetch(32'h0004_0A00, -1);

    $display("kao_dma_tb: escalation ring");
    correlated_headers = 0;
    test_escalation();
    check(correlated_headers > 0, "a header with CORRELATED set was sent");

    $display("kao_dma_tb: queue read checks");
    test_queue_ecc();

    if (Blocks > 1) begin
      $display("kao_dma_tb: records of %0d blocks to a slow host", Blocks);
      test_blocks();
    end

    if (errors == 0) begin
      $display("PASS kao_dma_tb: %0d checks", checks);
    end else begin
      $display("FAIL kao_dma_tb: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

  initial begin
    #(64'd100_000_000);
    $display("FAIL kao_dma_tb: timeout");
    $finish;
  end

endmodule
