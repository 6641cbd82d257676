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

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("FAIL %s (time %0t)", what, $time);
    end
  endfunction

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
  localparam int QueueDepth = EscQueueDepth;

  typedef struct {
    logic [31:0] addr;
    logic [63:0] words[EscRecordWords];
  } record_t;

  typedef struct {
    longint due;
    logic [1:0] resp;
  } response_t;

  logic [31:0] aw_queue[$];
  logic [63:0] w_words[$];
  response_t responses[$];
  logic [1:0] error_burst[int];
  int bursts;
  int bursts_open;
  int bursts_peak;
  bit b_hold;
  bit w_hold;
  int b_latency_min;
  int b_latency_max;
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

  // Reference model of the queue and the ring
  typedef struct {
    record_t record;
    int block;
    int ctx;
    int entry;
    bit bad;
  } entry_t;

  typedef struct {
    record_t record;
    int ctx;
    bit bad;
  } sent_t;

  record_t pending[Blocks][$];
  entry_t model_queue[$];
  sent_t expected_bursts[$];
  record_t published[$];
  int published_slot[$];
  int model_issued;
  int model_ignore;
  int model_prod;
  int model_issue_slot;
  int model_takes;
  int model_escalations[Blocks];
  int model_drops[Blocks];
  int model_dma_errors;
  int model_queue_full_drops;
  int model_ring_full_drops;
  int model_reissued;
  bit b_seen_q;
  logic [1:0] b_resp_q;
  bit awvalid_seen_q;
  logic [63:0] ring_memory[int];
  record_t ring_image[int];

  // Take or drop a record at its first beat
  function automatic void model_take(int block, int cons, int size);
    entry_t entry;
    int queued = model_queue.size();
    if (pending[block].size() == 0) begin
      check(0, $sformatf("block %0d started a record the testbench did not send", block));
      return;
    end
    entry.record = pending[block].pop_front();
    entry.block = block;
    entry.ctx = block * 2 + int'(entry.record.words[0][47]);
    entry.bad = 0;
    if (size == 0 || queued == QueueDepth) begin
      model_drops[block]++;
      model_queue_full_drops += int'(size != 0);
    end else if ((model_prod + queued + 1) % size == cons) begin
      model_drops[block]++;
      model_ring_full_drops++;
    end else begin
      entry.entry = model_takes % QueueDepth;
      model_takes++;
      model_queue.push_back(entry);
    end
  endfunction

  // Issue the oldest record not in flight at the next ring slot
  function automatic void model_launch(logic [31:0] addr, int size);
    sent_t burst;
    if (model_issued >= model_queue.size()) begin
      check(0, $sformatf("write to 0x%08h with no record waiting", addr));
      return;
    end
    burst.record = model_queue[model_issued].record;
    burst.record.addr = esc_base + 32'(256 * model_issue_slot);
    burst.ctx = model_queue[model_issued].ctx;
    burst.bad = model_queue[model_issued].bad;
    check(addr == burst.record.addr, $sformatf(
          "record of context %0d sent to 0x%08h, slot %0d is at 0x%08h", burst.ctx, addr,
          model_issue_slot, burst.record.addr));
    expected_bursts.push_back(burst);
    model_issued++;
    if (!burst.bad) model_issue_slot = (model_issue_slot + 1) % size;
  endfunction

  // Free the head at its response, or discard it and send the later records again
  function automatic void model_response(logic [1:0] resp, int size);
    entry_t head;
    if (model_ignore > 0) begin
      model_ignore--;
      return;
    end
    if (model_issued == 0) begin
      check(0, "write response with no record in flight");
      return;
    end
    head = model_queue.pop_front();
    model_issued--;
    if (resp[1]) begin
      model_dma_errors++;
      model_ignore = model_issued;
      model_reissued += model_issued;
      model_issued = 0;
      model_issue_slot = model_prod;
    end else if (head.bad) begin
      model_drops[head.block]++;
    end else begin
      // Publish the slot only when it holds the record, so the ring has no hole
      check(ring_image.exists(model_prod) && ring_image[model_prod].words == head.record.words,
            $sformatf("slot %0d holds the record of context %0d when published", model_prod,
                      head.ctx));
      published.push_back(head.record);
      published_slot.push_back(model_prod);
      model_escalations[head.block]++;
      model_prod = (model_prod + 1) % size;
    end
  endfunction

  function automatic logic [Blocks-1:0] model_idle();
    logic [Blocks-1:0] idle_blocks = '1;
    foreach (model_queue[index]) idle_blocks[model_queue[index].block] = 1'b0;
    return idle_blocks;
  endfunction

  // Step the model in the order the queue sees the events
  // AWVALID is registered, so an address first seen at this edge was launched in the
  // cycle of the response seen at the last edge, and the model takes it first.
  always @(posedge clk) begin
    if (!rst_n) begin
      b_seen_q = 0;
      awvalid_seen_q = 0;
    end else begin
      if (awvalid && !awvalid_seen_q) model_launch(awaddr, int'(esc_size));
      awvalid_seen_q = awvalid && !awready;
      if (b_seen_q) model_response(b_resp_q, int'(esc_size));
      b_seen_q = bvalid && bready;
      b_resp_q = bresp;
      check(esc_prod == 16'(model_prod), $sformatf("producer %0d, model %0d", esc_prod,
                                                  model_prod));
      if (!fetch_busy) begin
        check(idle == model_idle(), $sformatf("idle %b, model %b", idle, model_idle()));
      end
      for (int block = 0; block < Blocks; block++) begin
        if (esc[block].valid && esc[block].first) model_take(block, int'(esc_cons),
                                                             int'(esc_size));
      end
      if (ring_clear) begin
        model_prod = 0;
        model_issue_slot = 0;
      end
    end
  end

  // Collect bursts, answer them in order after their latency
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
        bursts_open++;
        if (bursts_open > bursts_peak) bursts_peak = bursts_open;
      end
      if (wvalid && wready) begin
        check(wstrb == 8'hFF, "all strobes");
        w_words.push_back(wdata);
        check(wlast == (w_words.size() == EscRecordWords), "WLAST on word 17 only");
      end
      if (aw_queue.size() > 0 && w_words.size() >= EscRecordWords) begin
        record_t got;
        response_t response;
        got.addr = aw_queue.pop_front();
        for (int word = 0; word < EscRecordWords; word++) got.words[word] = w_words.pop_front();
        response.due = cycle_count + longint'($urandom_range(b_latency_max, b_latency_min));
        response.resp = error_burst.exists(bursts) ? error_burst[bursts] : 2'b00;
        compare_burst(got, response.resp);
        responses.push_back(response);
        bursts++;
      end
      if (bvalid && bready) begin
        void'(responses.pop_front());
        bursts_open--;
      end
    end
  end

  always @(negedge clk) begin
    awready <= $urandom_range(99) >= w_stall_percent / 2;
    wready  <= !w_hold && $urandom_range(99) >= w_stall_percent;
    if (bvalid && !bready) begin
      // Hold the response
    end else if (responses.size() > 0 && !b_hold && responses[0].due <= cycle_count &&
                 $urandom_range(b_delay) == 0) begin
      bvalid <= 1'b1;
      bid <= 2'd1;
      bresp <= responses[0].resp;
    end else begin
      bvalid <= 1'b0;
    end
  end

  // Compare a burst with the record the model sent, and keep it in the ring image
  function automatic void compare_burst(record_t got, logic [1:0] resp);
    sent_t want;
    int slot;
    if (expected_bursts.size() == 0) begin
      check(0, $sformatf("burst to 0x%08h not expected", got.addr));
      return;
    end
    want = expected_bursts.pop_front();
    check(got.addr == want.record.addr, $sformatf("burst at 0x%08h, model 0x%08h", got.addr,
                                                  want.record.addr));
    for (int word = 0; word < EscRecordWords; word++) begin
      if (word == 0 || !want.bad) begin
        check(got.words[word] == want.record.words[word], $sformatf(
              "context %0d word %0d at 0x%08h", want.ctx, word, got.addr));
      end
    end
    slot = int'(got.addr - esc_base) / 256;
    if (resp == 2'b00) ring_image[slot] = got;
  endfunction

  // Send one record of eight beats once the block holds the grant
  // A basis of -1 draws one at random.
  task automatic send_record(int tag, output record_t expected, input int block = 0,
                             input int basis = -1);
    esc_header_t header;
    logic [DetW-1:0] data[WinRounds];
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
    expected.addr = '0;
    expected.words[0] = word;
    for (int round = 0; round < WinRounds; round++) begin
      data[round] = {$urandom, $urandom, 32'(tag), 32'(round)};
      expected.words[1+2*round] = data[round][63:0];
      expected.words[2+2*round] = data[round][127:64];
    end

    // Drive the beats under the grant
    @(negedge clk);
    while (!esc_ready[block]) @(negedge clk);
    pending[block].push_back(expected);
    for (int round = 0; round < WinRounds; round++) begin
      if (round > 0) @(negedge clk);
      esc[block].valid = 1'b1;
      esc[block].first = round == 0;
      esc[block].last = round == WinRounds - 1;
      esc[block].header = round == 0 ? header : esc_header_t'({$urandom, $urandom});
      esc[block].data = data[round];
    end
    @(negedge clk);
    esc[block] = '0;
  endtask

  task automatic wait_idle();
    int cycles = 0;
    repeat (3) @(posedge clk);
    while ((idle != '1 || bursts_open != 0) && cycles < 20000) begin
      @(posedge clk);
      cycles++;
    end
    check(idle == '1 && bursts_open == 0, "escalation writes drained");
    repeat (3) @(posedge clk);
    #1;
  endtask

  // Compare the counts, the producer and the published slots with the model
  task automatic check_model(string what);
    check(model_queue.size() == 0 && expected_bursts.size() == 0 && model_ignore == 0, {
          what, ": model drained"});
    check(esc_prod == 16'(model_prod), $sformatf("%s: producer %0d, model %0d", what, esc_prod,
                                                 model_prod));
    check(dma_errors == model_dma_errors, $sformatf("%s: %0d write errors, model %0d", what,
                                                    dma_errors, model_dma_errors));
    for (int block = 0; block < Blocks; block++) begin
      check(block_escalations[block] == model_escalations[block] &&
            block_drops[block] == model_drops[block], $sformatf(
            "%s: block %0d %0d escalations %0d drops, model %0d and %0d", what, block,
            block_escalations[block], block_drops[block], model_escalations[block],
            model_drops[block]));
    end
    published.delete();
    published_slot.delete();
  endtask

  // Pulse the ring clear
  task automatic clear_ring();
    @(negedge clk);
    ring_clear = 1'b1;
    @(negedge clk);
    ring_clear = 1'b0;
    ring_image.delete();
  endtask

  task automatic set_ring(logic [31:0] base, int size, int cons);
    esc_base = base;
    esc_size = 16'(size);
    esc_cons = 16'(cons);
  endtask

  // Ring basics: one record, wrap, disabled ring and clear
  task automatic test_escalation();
    record_t record;
    int drops_before;
    set_ring(32'h8000_1000, 8, 0);

    // Write one record
    send_record(1, record);
    wait_idle();
    check_model("single record");
    check(esc_prod == 1 && escalations == 1, $sformatf("producer advanced once: %0d %0d",
                                                       esc_prod, escalations));

    // Ring full counting the producer
    esc_cons = 16'(model_prod + 2);
    for (int index = 0; index < 2; index++) send_record(2 + index, record);
    wait_idle();
    check(model_ring_full_drops == 1, "ring full case reached");
    check_model("ring full at the producer");

    // Wrap at the ring size
    set_ring(32'h8000_1000, 7, model_prod);
    for (int index = 0; index < 6; index++) begin
      send_record(10 + index, record);
      wait_idle();
    end
    check_model("wrap");
    check(esc_prod == 1, $sformatf("producer %0d after the wrap", esc_prod));

    // Disabled ring and ring clear
    drops_before = drops;
    esc_size = 16'd0;
    send_record(20, record);
    wait_idle();
    check(drops == drops_before + 1 && model_queue.size() == 0, "disabled ring drops");
    check_model("disabled ring");
    set_ring(32'h8000_1000, 4, 0);
    clear_ring();
    check(esc_prod == 0, "ring clear resets the producer");
    send_record(21, record);
    wait_idle();
    check_model("record after a clear");
    check(esc_prod == 1, "producer after the clear");
  endtask

  // Several bursts outstanding to a slow host, each at its own slot
  task automatic test_pipelined();
    record_t record;
    int records = QueueDepth;
    int drops_before;
    set_ring(32'h8000_4000, 64, 0);
    clear_ring();
    // Hold every response until the whole queue has been sent
    // Each record takes 8 cycles to enter and 17 W beats to leave, so 40 cycles a record
    // keeps the first response behind the last launch at any queue depth.
    b_latency_min = 40 * QueueDepth;
    b_latency_max = 40 * QueueDepth + 100;
    bursts_peak = 0;
    for (int index = 0; index < records; index++) begin
      send_record(40 + index, record, index % Blocks, index / Blocks % 2);
    end
    wait_idle();
    $display("kao_dma_tb: %0d records, %0d bursts outstanding at most", records, bursts_peak);
    check(bursts_peak == records, $sformatf("%0d of %0d bursts outstanding", bursts_peak,
                                            records));
    check_model("pipelined writes");
    check(esc_prod == 16'(records), "producer after the pipelined group");

    // Two records of one basis queue together in any build
    drops_before = drops;
    b_hold = 1;
    send_record(50, record, 0, 1);
    send_record(51, record, 0, 1);
    repeat (3) @(negedge clk);
    check(drops == drops_before && model_queue.size() == 2, "two records of one basis queued");
    b_hold = 0;
    wait_idle();
    check_model("two records of one basis");
    b_latency_min = 0;
    b_latency_max = 0;
  endtask

  // An error response in the middle of a pipelined group
  task automatic test_error_group();
    record_t record;
    int records = QueueDepth < 4 ? QueueDepth : 4;
    int reissued_before = model_reissued;
    set_ring(32'h8000_6000, 32, 0);
    clear_ring();
    b_latency_min = 100;
    b_latency_max = 140;
    bursts_peak = 0;
    error_burst[bursts + records / 2 - 1] = 2'b10;
    for (int index = 0; index < records; index++) begin
      send_record(60 + index, record, (records - 1 - index) % Blocks, index % 2);
    end
    wait_idle();
    $display("kao_dma_tb: error in a group of %0d, %0d records sent again", records,
             model_reissued - reissued_before);
    check(model_dma_errors == 1 && model_reissued > reissued_before,
          "error response met later records in flight");
    check_model("error in a pipelined group");
    check(esc_prod == 16'(records - 1), $sformatf("producer %0d after one failed record",
                                                  esc_prod));
    b_latency_min = 0;
    b_latency_max = 0;

    // An error on the last record in flight
    error_burst[bursts] = 2'b11;
    send_record(70, record);
    wait_idle();
    check_model("error on a single record");
    send_record(71, record);
    wait_idle();
    check_model("record after an error");
    b_latency_min = 0;
    b_latency_max = 0;
  endtask

  // Drops on a full queue and on a full ring with records in flight
  task automatic test_drops();
    record_t record;
    int full_before;
    int ring_before;
    set_ring(32'h8000_8000, 64, 0);
    clear_ring();

    // Fill the queue behind held responses, then one more
    full_before = model_queue_full_drops;
    b_hold = 1;
    for (int index = 0; index <= QueueDepth; index++) begin
      send_record(80 + index, record, index % Blocks);
    end
    repeat (3) @(negedge clk);
    check(model_queue_full_drops == full_before + 1, "queue full case reached");
    check(block_drops == model_drops, $sformatf("drops per block %p, model %p", block_drops,
                                                model_drops));
    b_hold = 0;
    wait_idle();
    check_model("queue full");

    // Fill the ring while the records are in flight
    ring_before = model_ring_full_drops;
    set_ring(32'h8000_8000, 64, (model_prod + 2) % 64);
    b_hold = 1;
    for (int index = 0; index < 2; index++) send_record(90 + index, record, Blocks - 1);
    repeat (3) @(negedge clk);
    check(model_ring_full_drops == ring_before + 1 && bursts_open + int'(awvalid) +
          w_words.size() > 0, "ring full with a record in flight");
    b_hold = 0;
    wait_idle();
    check_model("ring full in flight");

    // Fill the ring up to its last slot with the consumer at slot 0
    ring_before = model_ring_full_drops;
    set_ring(32'h8000_8000, model_prod + 2, 0);
    b_hold = 1;
    for (int index = 0; index < 2; index++) send_record(92 + index, record, 0);
    repeat (3) @(negedge clk);
    check(model_ring_full_drops == ring_before + 1, "ring full before the wrap");
    b_hold = 0;
    wait_idle();
    check_model("ring full before the wrap");
    check(esc_prod == esc_size - 1, $sformatf("producer %0d before the wrap", esc_prod));
  endtask

  // Correct a single flip in a queued record, drop a record with a double flip
  task automatic test_queue_ecc();
    localparam int StoreWidth = DetW + secded_check_width(DetW, EccSegmentW);
    localparam int Block = Blocks - 1;
    record_t record;
    int entry;
    int round;
    int first_bit;
    int second_bit;
    int drops_before;

    set_ring(32'h8000_2000, 16, 0);
    clear_ring();
    ecc_seen.delete();

    // Flip one bit while the record waits behind a stalled write
    w_hold = 1;
    send_record(30, record, Block, 0);
    send_record(31, record, Block, 1);
    entry = model_queue[1].entry;
    round = $urandom_range(WinRounds - 1);
    first_bit = $urandom_range(StoreWidth - 1);
    u_dut.u_queue.u_store.flip_bit(entry * WinRounds + round, first_bit);
    w_hold = 0;
    wait_idle();
    check_model("corrected bit");
    check(ecc_seen.size() == 1, $sformatf("%0d reports for one flip", ecc_seen.size()));
    if (ecc_seen.size() > 0) begin
      ecc_report_t report = ecc_seen.pop_front();
      check(report.corrected == 1 && report.uncorrectable == 0 && report.store == StoreEscQueue
            && report.ctx == CtxFieldW'(Block * 2 + 1)
            && report.addr == EccAddrW'(entry * WinRounds + round),
            $sformatf("report of a corrected bit %h", report));
    end

    // Flip two data bits of one segment in the middle record of three
    drops_before = block_drops[Block];
    w_hold = 1;
    send_record(32, record, Block, 0);
    send_record(33, record, Block, 1);
    if (QueueDepth > 2) send_record(34, record, Block, 0);
    entry = model_queue[1].entry;
    model_queue[1].bad = 1;
    round = $urandom_range(WinRounds - 1);
    first_bit = $urandom_range(63);
    do second_bit = $urandom_range(63); while (second_bit == first_bit);
    u_dut.u_queue.u_store.flip_bit(entry * WinRounds + round, first_bit);
    u_dut.u_queue.u_store.flip_bit(entry * WinRounds + round, second_bit);
    w_hold = 0;
    wait_idle();
    check_model("double flip");
    check(block_drops[Block] == drops_before + 1, "broken record counted as a drop of its block");
    check(ecc_seen.size() == 1, $sformatf("%0d reports for one double flip", ecc_seen.size()));
    if (ecc_seen.size() > 0) begin
      ecc_report_t report = ecc_seen.pop_front();
      check(report.corrected == 0 && report.uncorrectable == 1 && report.store == StoreEscQueue
            && report.ctx == CtxFieldW'(Block * 2 + 1)
            && report.addr == EccAddrW'(entry * WinRounds + round),
            $sformatf("report of a double flip %h", report));
    end

    // Take the next record into the slot that was not published
    send_record(35, record, Block, 1);
    wait_idle();
    check_model("record after the broken one");
    check(ecc_seen.size() == 0, "clean record after the broken one");
  endtask

  // Eight records of eight contexts at once, to a slow host
  task automatic test_blocks();
    int last_position[Contexts];
    int position;
    int slots;
    int drops_before = drops;

    set_ring(32'h8001_0000, 15, 0);
    clear_ring();
    b_delay = 12;
    b_latency_min = 20;
    b_latency_max = 200;
    w_stall_percent = 60;
    last_position = '{default: -1};
    position = 0;
    slots = 0;
    for (int wave = 0; wave < 2; wave++) begin
      first_seen = 1'b0;
      for (int block = 0; block < Blocks; block++) begin
        fork
          automatic int b = block;
          begin
            for (int basis = 0; basis < Bases; basis++) begin
              record_t record;
              send_record(100 + 10 * wave + 2 * b + basis, record, b, basis);
            end
          end
        join_none
      end
      wait fork;
      $display("kao_dma_tb: wave %0d beats from cycle %0d to %0d", wave, first_beat_cycle,
               last_beat_cycle);
      check(last_beat_cycle - first_beat_cycle < 96, $sformatf(
            "eight records took %0d cycles", last_beat_cycle - first_beat_cycle + 1));

      // Check the order per context in the published slots
      wait_idle();
      check(published.size() == Contexts, $sformatf("%0d of %0d records published",
                                                    published.size(), Contexts));
      foreach (published[index]) begin
        int ctx = int'(published[index].words[0][58:57]) * 2 + int'(published[index].words[0][47]);
        int tag = int'(published[index].words[1][63:32]);
        check(tag == 100 + 10 * wave + ctx, $sformatf("record of context %0d has tag %0d", ctx,
                                                      tag));
        check(position > last_position[ctx], "order within a context");
        last_position[ctx] = position;
        position++;
      end
      slots += published.size();
      check_model($sformatf("wave %0d", wave));
      esc_cons = 16'(model_prod);
    end
    check(esc_prod == 16'(slots % 15), "producer after both waves");
    check(drops == drops_before, $sformatf("%0d records dropped with room in the ring",
                                           drops - drops_before));
    b_delay = 2;
    b_latency_min = 0;
    b_latency_max = 0;
    w_stall_percent = 25;
  endtask

  // Order per context under random traffic, errors and a slow host
  task automatic test_random();
    int sent_count[Blocks];
    int last_tag[Contexts];
    sent_count = '{default: 0};
    last_tag = '{default: -1};
    set_ring(32'h8002_0000, 24, 0);
    clear_ring();
    b_latency_min = 0;
    b_latency_max = 300;
    for (int burst = bursts + 3; burst < bursts + 60; burst += 11 + $urandom_range(6)) begin
      error_burst[burst] = 2'b10;
    end
    for (int round = 0; round < 6; round++) begin
      for (int block = 0; block < Blocks; block++) begin
        fork
          automatic int b = block;
          begin
            repeat (1 + $urandom_range(2)) begin
              record_t record;
              repeat ($urandom_range(30)) @(negedge clk);
              send_record(1000 * b + sent_count[b], record, b);
              sent_count[b]++;
            end
          end
        join_none
      end
      wait fork;
      repeat ($urandom_range(400)) @(negedge clk);

      // Check the order per context of the records published so far
      while (published.size() > 0) begin
        record_t record = published.pop_front();
        int ctx = int'(record.words[0][58:57]) * 2 + int'(record.words[0][47]);
        int tag = int'(record.words[1][63:32]);
        void'(published_slot.pop_front());
        check(tag > last_tag[ctx], $sformatf("context %0d record %0d after %0d", ctx, tag,
                                             last_tag[ctx]));
        last_tag[ctx] = tag;
      end
      esc_cons = 16'(model_prod);
    end
    wait_idle();
    $display("kao_dma_tb: random traffic, %0d bursts, %0d write errors, %0d sent again",
             bursts, model_dma_errors, model_reissued);
    check_model("random traffic");
    b_latency_min = 0;
    b_latency_max = 0;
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
    b_latency_min = 0;
    b_latency_max = 0;
    w_stall_percent = 25;
    block_escalations = '{default: 0};
    block_drops = '{default: 0};
    model_escalations = '{default: 0};
    model_drops = '{default: 0};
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
    w_hold = 0;
    cycle_count = 0;
    first_beat_cycle = 0;
    first_seen = 1'b1;
    last_beat_cycle = 0;
    escalations = 0;
    drops = 0;
    dma_errors = 0;
    bursts = 0;
    bursts_open = 0;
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

    $display("kao_dma_tb: pipelined writes");
    test_pipelined();

    $display("kao_dma_tb: error response in a pipelined group");
    test_error_group();

    $display("kao_dma_tb: drops on a full queue and a full ring");
    test_drops();

    $display("kao_dma_tb: queue read checks");
    test_queue_ecc();

    $display("kao_dma_tb: records of %0d blocks to a slow host", Blocks);
    test_blocks();

    $display("kao_dma_tb: random traffic with write errors");
    test_random();
    check(correlated_headers > 0, "a header with CORRELATED set was sent");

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
