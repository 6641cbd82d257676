// Escalation queue and ring writer

`include "kao_assert.svh"

module kao_dma_queue
  import kao_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Record beats of every block
    input  logic                        ring_clear_i,
    input  esc_beat_t [Blocks-1:0]      esc_i,
    output logic      [Blocks-1:0]      esc_ready_o,
    input  logic      [ AxiAddrW-1:0]   esc_base_i,
    input  logic      [EscIndexW-1:0]   esc_size_i,
    input  logic      [EscIndexW-1:0]   esc_cons_i,
    output logic      [EscIndexW-1:0]   esc_prod_o,
    output logic      [   Blocks-1:0]   escalation_o,
    output logic      [   Blocks-1:0]   esc_drop_o,
    output logic                        dma_err_o,
    output logic      [   Blocks-1:0]   busy_o,
    output ecc_report_t                 ecc_o,

    // AXI4 write address, data and response
    output logic [AxiAddrW-1:0] awaddr_o,
    output logic                awvalid_o,
    input  logic                awready_i,
    output logic [AxiDataW-1:0] wdata_o,
    output logic                wlast_o,
    output logic                wvalid_o,
    input  logic                wready_i,
    input  logic [         1:0] bresp_i,
    input  logic                bvalid_i,
    output logic                bready_o
);

  localparam int unsigned Depth = EscQueueDepth;
  localparam int unsigned EntryW = $clog2(Depth);
  localparam int unsigned RecordRounds = WinRounds;
  localparam int unsigned WordIndexW = $clog2(EscRecordWords);
  localparam int unsigned StoreDepth = Depth * RecordRounds;
  localparam int unsigned StoreAddrW = $clog2(StoreDepth);
  localparam int unsigned CheckW = secded_check_width(DetW, EccSegmentW);
  localparam int unsigned StoreW = DetW + CheckW;
  localparam int unsigned QueuedW = $clog2(Depth + 1);
  localparam int unsigned DropOwedW = 2;

  // Queue positions carry a phase bit that flips at each wrap
  typedef struct packed {
    logic phase;
    logic [EntryW-1:0] index;
  } position_t;

  function automatic position_t position_next(position_t position);
    position_t next;
    next.phase = position.phase ^ (32'(position.index) == Depth - 1);
    next.index = (32'(position.index) == Depth - 1) ? '0 : position.index + 1'b1;
    return next;
  endfunction

  function automatic int unsigned position_distance(position_t later, position_t earlier);
    return (later.phase == earlier.phase) ? 32'(later.index) - 32'(earlier.index)
        : Depth + 32'(later.index) - 32'(earlier.index);
  endfunction

  // Grant
  block_t                          grant_q;
  logic                            locked_q;
  esc_beat_t                       beat;
  block_t                          grant_next;

  // Entries from head to tail in record order
  logic      [Depth-1:0][AxiDataW-1:0]       header_q;
  ctx_t      [Depth-1:0]                     entry_ctx_q;
  logic      [Depth-1:0]                     entry_bad_q;
  position_t                                 head_q;
  position_t                                 issue_q;
  position_t                                 filled_q;
  position_t                                 tail_q;
  logic      [QueuedW-1:0]                   queued_q;
  logic      [Blocks-1:0][QueuedW-1:0]       block_queued_q;
  logic                                      fill_active_q;
  logic      [WinRoundW-1:0]                 fill_round_q;
  logic      [EntryW-1:0]                    fill_entry_q;
  logic                                      queue_full;
  logic                                      record_start;
  logic                                      record_take;
  logic                                      record_drop;
  logic                                      fill_beat;
  logic                                      fill_last;

  // Ring
  logic      [EscIndexW-1:0]                 prod_q;
  logic      [EscIndexW-1:0]                 issue_slot_q;
  logic      [Depth:0][EscIndexW:0]          slot_ahead;
  logic      [EscIndexW:0]                   ring_next;
  logic      [EscIndexW:0]                   cons_wrapped;
  logic      [EscIndexW:0]                   full_slot;
  logic                                      ring_full;

  // Store port
  logic                                      store_write;
  logic                                      store_read;
  logic      [StoreAddrW-1:0]                store_addr;
  logic      [CheckW-1:0]                    store_check;
  logic      [StoreW-1:0]                    store_raw;
  logic      [DetW-1:0]                      store_data;
  logic      [1:0]                           store_corrected;
  logic      [1:0]                           store_uncorrectable;

  // Writer
  logic                                      sending_q;
  logic      [EntryW-1:0]                    send_entry_q;
  logic      [QueuedW-1:0]                   outstanding_q;
  logic                                      rewind_q;
  logic                                      awvalid_q;
  logic      [AxiAddrW-1:0]                  awaddr_q;
  logic                                      wvalid_q;
  logic      [AxiDataW-1:0]                  wdata_q;
  logic      [WordIndexW-1:0]                word_q;
  logic      [WordIndexW:0]                  next_word_q;
  logic      [WinRoundW:0]                   read_round_q;
  logic                                      head_valid_q;
  logic                                      send_bad_q;
  logic                                      bready_q;
  logic                                      launch_write;
  logic                                      write_beat;
  logic                                      write_last;
  logic                                      record_sent;
  logic                                      load_word;
  logic                                      word_ready;
  logic                                      head_done;
  logic                                      next_half;
  logic                                      read_q;
  logic      [StoreAddrW-1:0]                read_addr_q;
  logic      [AxiDataW-1:0]                  next_wdata;

  // Responses
  logic                                      response;
  logic                                      response_okay;
  logic                                      head_response;
  logic                                      head_bad;
  block_t                                    head_block;

  // Pulses
  logic      [Blocks-1:0]                    escalation_q;
  logic      [Blocks-1:0]                    esc_drop_q;
  logic      [Blocks-1:0][DropOwedW-1:0]     drop_owed_q;
  logic      [Blocks-1:0][DropOwedW-1:0]     drop_owed;
  logic                                      dma_err_q;
  ecc_report_t                               ecc_q;

  // Pass the grant round robin, one block per cycle while no record streams
  // A grant that starts a record stays until the record's last beat.
  assign grant_next = (32'(grant_q) == Blocks - 1) ? block_t'(0) : grant_q + 1'b1;
  assign beat = esc_i[grant_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q  <= '0;
      locked_q <= 1'b0;
    end else if (beat.valid && (beat.first || locked_q)) begin
      locked_q <= !beat.last;
      if (beat.last) begin
        grant_q <= grant_next;
      end
    end else if (!locked_q) begin
      grant_q <= grant_next;
    end
  end

  for (genvar block = 0; block < Blocks; block++) begin : g_ready
    assign esc_ready_o[block] = grant_q == block_t'(block);
  end

  // Check the ring with every queued record counted
  // The wrapped slot is compared as ring_next == cons + size, which keeps the
  // subtract off the path into the take enables.
  for (genvar ahead = 0; ahead <= Depth; ahead++) begin : g_ahead
    assign slot_ahead[ahead] = (EscIndexW + 1)'(prod_q) + (EscIndexW + 1)'(ahead + 1);
  end
  assign ring_next = slot_ahead[queued_q];
  assign cons_wrapped = (EscIndexW + 1)'(esc_cons_i) + (EscIndexW + 1)'(esc_size_i);
  assign full_slot = (ring_next >= (EscIndexW + 1)'(esc_size_i)) ? cons_wrapped
      : (EscIndexW + 1)'(esc_cons_i);
  assign ring_full = ring_next == full_slot;

  // Take a record at the tail, or drop it
  assign queue_full = queued_q == QueuedW'(Depth);
  assign record_start = beat.valid && beat.first;
  assign record_take = record_start && esc_size_i != '0 && !queue_full && !ring_full;
  assign record_drop = record_start && !record_take;
  assign fill_beat = record_take || (beat.valid && !beat.first && fill_active_q);
  assign fill_last = fill_beat && beat.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_q      <= '0;
      entry_ctx_q   <= '0;
      fill_entry_q  <= '0;
      fill_active_q <= 1'b0;
      fill_round_q  <= '0;
    end else if (record_take) begin
      header_q[tail_q.index]    <= AxiDataW'(beat.header);
      entry_ctx_q[tail_q.index] <= block_ctx(grant_q, basis_e'(beat.header.basis));
      fill_entry_q              <= tail_q.index;
      fill_active_q             <= !beat.last;
      fill_round_q              <= WinRoundW'(1);
    end else if (fill_beat) begin
      fill_round_q <= fill_round_q + 1'b1;
      if (beat.last) begin
        fill_active_q <= 1'b0;
      end
    end
  end

  // Write every round into the store with its check bits
  // An incoming beat takes the port, and the writer's read waits a cycle.
  assign store_write = fill_beat;
  assign store_read = !store_write && (launch_write || sending_q) &&
      read_round_q < (WinRoundW + 1)'(RecordRounds) && (!head_valid_q || head_done);
  assign store_addr = store_write
      ? StoreAddrW'({record_take ? tail_q.index : fill_entry_q,
                     record_take ? WinRoundW'(0) : fill_round_q})
      : StoreAddrW'({launch_write ? issue_q.index : send_entry_q, read_round_q[WinRoundW-1:0]});

  kao_secded_enc #(
      .DataWidth(DetW)
  ) u_store_code (
      .data_i (beat.data),
      .check_o(store_check)
  );

  kao_ram_1rw #(
      .Depth(StoreDepth),
      .Width(StoreW)
  ) u_store (
      .clk_i  (clk_i),
      .req_i  (store_write | store_read),
      .we_i   (store_write),
      .addr_i (store_addr),
      .wdata_i({store_check, beat.data}),
      .rdata_o(store_raw)
  );

  kao_secded_dec #(
      .DataWidth(DetW)
  ) u_store_check (
      .data_i         (store_raw[DetW-1:0]),
      .check_i        (store_raw[DetW+:CheckW]),
      .data_o         (store_data),
      .corrected_o    (store_corrected),
      .uncorrectable_o(store_uncorrectable)
  );

  // Launch the next filled record once the last one has left the W channel
  assign launch_write = !sending_q && !awvalid_q && !rewind_q && issue_q != filled_q;
  assign write_beat = wvalid_q && wready_i;
  assign write_last = word_q == WordIndexW'(EscRecordWords - 1);
  assign record_sent = write_beat && write_last;

  // Sort the responses
  // After an error the responses of the later writes in flight are ignored,
  // and those records go out again from the producer slot.
  assign response = bvalid_i && bready_q;
  assign response_okay = bresp_i[1] == 1'b0;
  assign head_response = response && !rewind_q;
  assign head_bad = entry_bad_q[head_q.index];
  assign head_block = ctx_block(entry_ctx_q[head_q.index]);

  // Track the queue positions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q         <= '0;
      issue_q        <= '0;
      filled_q       <= '0;
      tail_q         <= '0;
      queued_q       <= '0;
      block_queued_q <= '0;
      outstanding_q  <= '0;
      rewind_q       <= 1'b0;
      sending_q      <= 1'b0;
      send_entry_q   <= '0;
      entry_bad_q    <= '0;
    end else begin
      queued_q <= queued_q + QueuedW'(record_take) - QueuedW'(head_response);
      outstanding_q <= outstanding_q + QueuedW'(launch_write) - QueuedW'(response);
      for (int unsigned block = 0; block < Blocks; block++) begin
        block_queued_q[block] <= block_queued_q[block]
            + QueuedW'(record_take && grant_q == block_t'(block))
            - QueuedW'(head_response && head_block == block_t'(block));
      end
      if (record_take) begin
        tail_q <= position_next(tail_q);
      end
      if (fill_last) begin
        filled_q <= position_next(filled_q);
      end

      // Send one record at a time on the W channel
      if (launch_write) begin
        sending_q    <= 1'b1;
        send_entry_q <= issue_q.index;
        issue_q      <= position_next(issue_q);
      end
      if (record_sent) begin
        sending_q <= 1'b0;
        entry_bad_q[send_entry_q] <= send_bad_q;
      end

      // Free the head, or after an error restart the issue behind it
      if (head_response) begin
        head_q <= position_next(head_q);
      end
      if (head_response && !response_okay) begin
        issue_q  <= position_next(head_q);
        rewind_q <= 1'b1;
      end else if (outstanding_q == '0 && !sending_q) begin
        rewind_q <= 1'b0;
      end
    end
  end

  // Pick the next word, header first, then two words per round
  // The store keeps its last read word on its output, so a round is read once
  // and freed as its high word is loaded.
  assign next_half = !next_word_q[0];
  assign word_ready = next_word_q == '0 || head_valid_q;
  assign next_wdata = next_word_q == '0 ? header_q[launch_write ? issue_q.index : send_entry_q]
      : AxiDataW'(store_data[next_half*Lanes+:Lanes]);
  assign load_word = (launch_write || (sending_q && (!wvalid_q || write_beat))) && word_ready &&
      next_word_q < (WordIndexW + 1)'(EscRecordWords);
  assign head_done = load_word && next_word_q != '0 && !next_word_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_q    <= 1'b0;
      awaddr_q     <= '0;
      wvalid_q     <= 1'b0;
      wdata_q      <= '0;
      word_q       <= '0;
      next_word_q  <= '0;
      read_round_q <= '0;
      head_valid_q <= 1'b0;
      read_q       <= 1'b0;
      read_addr_q  <= '0;
      send_bad_q   <= 1'b0;
      bready_q     <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      if (awready_i) begin
        awvalid_q <= 1'b0;
      end
      if (launch_write) begin
        awvalid_q  <= 1'b1;
        awaddr_q   <= esc_base_i + AxiAddrW'({issue_slot_q, 8'h00});
        send_bad_q <= 1'b0;
      end

      // Load the word register, or drop WVALID while the next round is read
      if (load_word) begin
        wvalid_q    <= 1'b1;
        wdata_q     <= next_wdata;
        word_q      <= WordIndexW'(next_word_q);
        next_word_q <= next_word_q + 1'b1;
      end else if (write_beat) begin
        wvalid_q <= 1'b0;
      end

      // Read the rounds in order
      read_q <= store_read;
      if (store_read) begin
        read_round_q <= read_round_q + 1'b1;
        head_valid_q <= 1'b1;
        read_addr_q  <= store_addr;
      end else if (head_done) begin
        head_valid_q <= 1'b0;
      end

      // Mark a record that met an uncorrectable word
      if (read_q && |store_uncorrectable) begin
        send_bad_q <= 1'b1;
      end

      if (record_sent) begin
        next_word_q  <= '0;
        read_round_q <= '0;
      end
    end
  end

  // Report the check of each round read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_q <= '0;
    end else begin
      ecc_q <= '0;
      if (read_q && (|store_corrected || |store_uncorrectable)) begin
        ecc_q.corrected     <= EccCountW'(!(|store_uncorrectable));
        ecc_q.uncorrectable <= EccCountW'(|store_uncorrectable);
        ecc_q.store         <= StoreEscQueue;
        ecc_q.ctx           <= CtxFieldW'(entry_ctx_q[send_entry_q]);
        ecc_q.addr          <= EccAddrW'(read_addr_q);
      end
    end
  end

  assign ecc_o = ecc_q;

  // Give each written record its ring slot
  // A record that met an uncorrectable word keeps the producer where it is and
  // is counted as a drop, so the next record goes out to the same slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_slot_q <= '0;
    end else if (ring_clear_i) begin
      issue_slot_q <= '0;
    end else if (head_response && !response_okay) begin
      issue_slot_q <= prod_q;
    end else if (record_sent && !send_bad_q && !rewind_q) begin
      issue_slot_q <= (issue_slot_q + 1'b1 == esc_size_i) ? '0 : issue_slot_q + 1'b1;
    end
  end

  // Advance the producer after a good response, count drops per block
  logic [Blocks-1:0] take_drop;
  logic [Blocks-1:0] send_drop;
  logic [Blocks-1:0] send_done;

  always_comb begin
    for (int unsigned block = 0; block < Blocks; block++) begin
      take_drop[block] = record_drop && grant_q == block_t'(block);
      send_drop[block] = head_response && response_okay && head_bad &&
          head_block == block_t'(block);
      send_done[block] = head_response && response_okay && !head_bad &&
          head_block == block_t'(block);
    end
  end

  // Sum the drops still to be reported
  always_comb begin
    for (int unsigned block = 0; block < Blocks; block++) begin
      drop_owed[block] = drop_owed_q[block] + DropOwedW'(take_drop[block]) +
          DropOwedW'(send_drop[block]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_q       <= '0;
      escalation_q <= '0;
      esc_drop_q   <= '0;
      drop_owed_q  <= '0;
      dma_err_q    <= 1'b0;
    end else begin
      escalation_q <= send_done;
      dma_err_q <= head_response && !response_okay;
      for (int unsigned block = 0; block < Blocks; block++) begin
        esc_drop_q[block]  <= drop_owed[block] != '0;
        drop_owed_q[block] <= drop_owed[block] - DropOwedW'(drop_owed[block] != '0);
      end
      if (ring_clear_i) begin
        prod_q <= '0;
      end else if (head_response && response_okay && !head_bad) begin
        prod_q <= (prod_q + 1'b1 == esc_size_i) ? '0 : prod_q + 1'b1;
      end
    end
  end

  for (genvar block = 0; block < Blocks; block++) begin : g_busy
    assign busy_o[block] = block_queued_q[block] != '0;
  end

  assign esc_prod_o = prod_q;
  assign escalation_o = escalation_q;
  assign esc_drop_o = esc_drop_q;
  assign dma_err_o = dma_err_q;
  assign awaddr_o = awaddr_q;
  assign awvalid_o = awvalid_q;
  assign wdata_o = wdata_q;
  assign wlast_o = write_last;
  assign wvalid_o = wvalid_q;
  assign bready_o = bready_q;

  logic unused_header;
  assign unused_header = ^{beat.header.reserved, beat.header.block, bresp_i[0]};

  // Record beats
  for (genvar block = 0; block < Blocks; block++) begin : g_beat_rules
    `KAO_ASSERT(BeatOnlyWithGrant, esc_i[block].valid |-> esc_ready_o[block])
  end
  `KAO_ASSERT(BeatsBackToBack, locked_q |-> beat.valid && !beat.first)
  `KAO_ASSERT(RecordStartsUnlocked, beat.valid && beat.first |-> !locked_q)
  `KAO_ASSERT(HeaderReservedZero, record_take |-> beat.header.reserved == '0)
  `KAO_ASSERT(HeaderBlock, record_take |-> beat.header.block == BlockFieldW'(grant_q))

  // Queue
  `KAO_ASSERT(QueueBounded, queued_q <= QueuedW'(Depth))
  `KAO_ASSERT(QueueCounted, 32'(queued_q) == position_distance(tail_q, head_q))
  `KAO_ASSERT(PositionsInOrder, position_distance(issue_q, head_q) <= position_distance(
              filled_q, head_q) && position_distance(filled_q, head_q) <= 32'(queued_q))
  `KAO_ASSERT(OutstandingIssued, !rewind_q |-> 32'(outstanding_q) == position_distance(issue_q,
                                                                                       head_q))
  `KAO_ASSERT(FillAtTail, fill_active_q |-> position_next(filled_q) == tail_q &&
              filled_q.index == fill_entry_q)
  `KAO_ASSERT(FilledWhenIdle, !fill_active_q |-> filled_q == tail_q)
  `KAO_ASSERT(ClearWhileWriteIdle, ring_clear_i |-> !sending_q && outstanding_q == '0)

  // Writer
  `KAO_ASSERT(AwHeld, awvalid_q && !awready_i |=> awvalid_q && $stable(awaddr_q))
  `KAO_ASSERT(WHeld, wvalid_q && !wready_i |=> wvalid_q && $stable(wdata_q) && $stable(word_q))
  `KAO_ASSERT(WriteLastOnFinalBeat, wvalid_q && wlast_o |-> next_word_q ==
              (WordIndexW + 1)'(EscRecordWords))
  `KAO_ASSERT(WriteResponseExpected, response |-> outstanding_q != '0)
  `KAO_ASSERT(HeadIssued, head_response |-> head_q != issue_q)
  `KAO_ASSERT_NEVER(ReadWhileWrite, store_read && store_write)

  // Place STORE_ERR at header bit 55, CORRELATED at bit 56 and the block at 57
  localparam esc_header_t HeaderBit55 = esc_header_t'(64'h1 << 55);
  localparam esc_header_t HeaderBit56 = esc_header_t'(64'h1 << 56);
  localparam esc_header_t HeaderBit57 = esc_header_t'(64'h1 << 57);
  `KAO_ASSERT_INIT(HeaderWidth, $bits(esc_header_t) == AxiDataW)
  `KAO_ASSERT_INIT(HeaderFlagBits, HeaderBit55.store_err && HeaderBit56.correlated &&
                   HeaderBit57.block == BlockFieldW'(1))

endmodule
