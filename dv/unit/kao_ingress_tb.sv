// Ingress unit test

module kao_ingress_tb;

  import kao_pkg::*;

  localparam int unsigned MaxRounds = 512;

  logic clk_i = 1'b0;
  logic rst_ni;

  always #5 clk_i = ~clk_i;

  // Stimulus and wiring
  logic syn_tvalid;
  logic syn_tready;
  logic [SynDataW-1:0] syn_tdata;
  logic [SynUserW-1:0] syn_tuser;
  logic syn_tlast;
  logic run;
  logic stop;
  logic running;
  logic nostall;
  basis_e mem_basis;
  geom_t [Bases-1:0] geom;
  logic arrive_valid;
  basis_e arrive_basis;
  logic [RoundW-1:0] arrive_round;
  logic [Bases-1:0] last_valid;
  logic [Bases-1:0] last_empty;
  logic [Bases-1:0][RoundW-1:0] last_round;
  logic readout;
  logic fifo_rd_req;
  basis_e fifo_rd_basis;
  logic [RoundW-1:0] fifo_rd_round;
  logic fifo_rd_gnt;
  logic [DetW-1:0] fifo_rd_data;
  logic fifo_rd_err;
  ecc_report_t ecc;
  logic [Bases-1:0] fifo_free;
  logic [Bases-1:0][FifoLevelW-1:0] fifo_level;
  logic backpressure;
  logic overflow;
  logic seq_err;
  logic halted;
  logic round_done;
  logic [3:0] sram_access;

  // Place the unit in the last block, so that the block bits of the report are set
  localparam block_t TestBlock = block_t'(Blocks - 1);
  localparam int unsigned TestCtxBase = Bases * (Blocks - 1);

  kao_ingress #(
      .Block(TestBlock)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .syn_tvalid_i   (syn_tvalid),
      .syn_tready_o   (syn_tready),
      .syn_tdata_i    (syn_tdata),
      .syn_tuser_i    (syn_tuser),
      .syn_tlast_i    (syn_tlast),
      .run_i          (run),
      .stop_i         (stop),
      .running_i      (running),
      .nostall_i      (nostall),
      .mem_basis_i    (mem_basis),
      .geom_i         (geom),
      .arrive_valid_o (arrive_valid),
      .arrive_basis_o (arrive_basis),
      .arrive_round_o (arrive_round),
      .last_valid_o   (last_valid),
      .last_empty_o   (last_empty),
      .last_round_o   (last_round),
      .readout_o      (readout),
      .fifo_rd_req_i  (fifo_rd_req),
      .fifo_rd_basis_i(fifo_rd_basis),
      .fifo_rd_round_i(fifo_rd_round),
      .fifo_rd_gnt_o  (fifo_rd_gnt),
      .fifo_rd_data_o (fifo_rd_data),
      .fifo_rd_err_o  (fifo_rd_err),
      .fifo_free_i    (fifo_free),
      .fifo_level_o   (fifo_level),
      .backpressure_o (backpressure),
      .overflow_o     (overflow),
      .seq_err_o      (seq_err),
      .halted_o       (halted),
      .round_done_o   (round_done),
      .sram_access_o  (sram_access),
      .ecc_o          (ecc)
  );

  localparam int unsigned CheckW = secded_check_width(DetW, EccSegmentW);
  localparam int unsigned WordW = DetW + CheckW;

  int unsigned seed;
  int unsigned checks;
  int unsigned errors;

  logic [DetW-1:0] measure[Bases][MaxRounds];
  logic [DetW-1:0] detector[Bases][MaxRounds];
  int arrived[Bases];
  int consumed[Bases];
  int rounds_done;
  int backpressure_cycles;
  int max_level;
  int sram_total;
  int grants;
  int writes;
  int gap;
  bit consumer_on;
  int flips_single;
  int flips_double;
  int reports_corrected;
  int reports_uncorrectable;

  // Code bit of a segment, the data bits first, then its check bits
  function automatic int unsigned segment_bit(int unsigned segment, int unsigned index);
    int unsigned data_bits = DetW - segment * EccSegmentW < EccSegmentW ?
        DetW - segment * EccSegmentW : EccSegmentW;
    if (index < data_bits) return segment * EccSegmentW + index;
    return DetW + secded_check_offset(DetW, EccSegmentW, segment) + index - data_bits;
  endfunction

  // Flip one bit, or two bits of one segment, of the stored word
  // Returns the flip mask, applied through the RAM backdoor.
  function automatic logic [WordW-1:0] draw_flips(bit two);
    int unsigned segments = (DetW + EccSegmentW - 1) / EccSegmentW;
    int unsigned segment = $urandom_range(0, segments - 1);
    int unsigned data_bits = DetW - segment * EccSegmentW < EccSegmentW ?
        DetW - segment * EccSegmentW : EccSegmentW;
    int unsigned size = data_bits + secded_hamming_bits(data_bits) + 1;
    int unsigned first = $urandom_range(0, size - 1);
    int unsigned second = $urandom_range(0, size - 2);
    logic [WordW-1:0] mask = '0;
    if (second >= first) second++;
    mask[segment_bit(segment, first)] = 1'b1;
    if (two) mask[segment_bit(segment, second)] = 1'b1;
    return mask;
  endfunction  bit ready_seen_low;

  // Report a mismatch
  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("FAIL %s (%0t)", what, $time);
    end
  endfunction

  task automatic tick();
    @(negedge clk_i);
    #2;
  endtask

  // Random geometry per basis
  task automatic make_geometry();
    int sizes[3] = '{64, 60, 35};
    for (int basis = 0; basis < Bases; basis++) begin
      geom[basis] = '0;
      geom[basis].z = ZW'(sizes[$urandom_range(0, 2)]);
      geom[basis].row_beats[0] = 3'($urandom_range(0, 1) ? 3 : 0);
      geom[basis].row_beats[1] = 3'($urandom_range(1, 4));
      geom[basis].first_row_mask = basis == 0 ? 2'b01 : 2'($urandom_range(0, 3));
    end
  endtask

  // Detector model for rounds 0 to count - 1, readout at the end when asked
  task automatic make_stream(int count, bit readout);
    for (int round = 0; round < count; round++) begin
      for (int basis = 0; basis < Bases; basis++) begin
        logic [DetW-1:0] value;
        measure[basis][round] = {$urandom, $urandom, $urandom, $urandom};
        if (readout && round == count - 1 && basis != int'(mem_basis)) continue;
        if (round == 0) value = basis == int'(mem_basis) ? measure[basis][0] : '0;
        else value = measure[basis][round] ^ measure[basis][round-1];
        for (int row = 0; row < Rows; row++) begin
          for (int lane = 0; lane < Lanes; lane++) begin
            if (lane >= int'(geom[basis].z) || geom[basis].row_beats[row] == '0 ||
                (round == 0 && !geom[basis].first_row_mask[row])) begin
              value[row*Lanes+lane] = 1'b0;
            end
          end
        end
        detector[basis][round] = value;
      end
    end
  endtask

  // Start a run
  task automatic start_run(bit no_stall);
    nostall = no_stall;
    run = 1'b1;
    tick();
    run = 1'b0;
    running = 1'b1;
    arrived = '{0, 0};
    consumed = '{0, 0};
    rounds_done = 0;
    backpressure_cycles = 0;
    max_level = 0;
    ready_seen_low = 1'b0;
    sram_total = 0;
    grants = 0;
    writes = 0;
  endtask

  task automatic stop_run();
    stop = 1'b1;
    tick();
    stop = 1'b0;
    running = 1'b0;
  endtask

  // Present one beat until it is taken
  task automatic send(int basis, int round, bit final_beat, bit last_beat, logic [DetW-1:0] data,
                      bit flag = 1'b0);
    syn_tvalid = 1'b1;
    syn_tdata  = data;
    syn_tuser  = {flag, final_beat, 1'(basis), RoundW'(round)};
    syn_tlast  = last_beat;
    #1;
    while (!syn_tready) begin
      ready_seen_low = 1'b1;
      @(negedge clk_i);
      #3;
    end
    tick();
    syn_tvalid = 1'b0;
  endtask

  task automatic send_round(int round, bit readout, bit flag = 1'b0);
    repeat (gap) tick();
    if (readout) begin
      send(int'(mem_basis), round, 1'b1, 1'b1, measure[mem_basis][round]);
    end else begin
      send(0, round, 1'b0, 1'b0, measure[0][round], flag);
      send(1, round, 1'b0, 1'b1, measure[1][round], flag);
    end
  endtask

  // Consumer: read each round once it arrived, check it, free it
  task automatic consume();
    forever begin
      tick();
      fifo_free = '0;
      if (!consumer_on || $urandom_range(0, 3) == 0) continue;
      for (int basis = 0; basis < Bases; basis++) begin
        if (consumed[basis] < arrived[basis]) begin
          int round = consumed[basis];
          int unsigned address = basis * FifoRounds + round % FifoRounds;
          int kind = $urandom_range(0, 9);
          logic [WordW-1:0] mask = '0;
          // Flip one bit in 1 of 10 reads and two bits of one segment in another 1 of 10
          if (kind <= 1) begin
            mask = draw_flips(kind == 1);
            u_dut.u_fifo.flip(address, mask);
            if (kind == 1) flips_double++;
            else flips_single++;
          end
          fifo_rd_req   = 1'b1;
          fifo_rd_basis = basis_e'(basis);
          fifo_rd_round = RoundW'(round);
          #1;
          while (!fifo_rd_gnt) begin
            @(negedge clk_i);
            #3;
          end
          tick();
          fifo_rd_req = 1'b0;
          tick();
          #1;
          if (kind == 1) begin
            // An uncorrectable word is passed on as read
            check(fifo_rd_data == (detector[basis][round] ^ mask[DetW-1:0]) && fifo_rd_err &&
                  ecc.uncorrectable == 1 && ecc.corrected == 0 && ecc.store == StoreFifo &&
                  int'(ecc.addr) == address && int'(ecc.ctx) == TestCtxBase + basis, $sformatf(
                  "double flip %h in basis %0d round %0d: data %h err %b report %p", mask, basis,
                  round, fifo_rd_data ^ detector[basis][round], fifo_rd_err, ecc));
          end else begin
            check(fifo_rd_data == detector[basis][round] && !fifo_rd_err, $sformatf(
                  "detectors of basis %0d round %0d", basis, round));
            check(kind == 0 ? ecc.corrected == 1 && ecc.uncorrectable == 0 &&
                  ecc.store == StoreFifo && int'(ecc.addr) == address &&
                  int'(ecc.ctx) == TestCtxBase + basis : ecc == '0, $sformatf(
                  "report after %s in basis %0d round %0d: %p", kind == 0 ? "a single flip" :
                  "a clean read", basis, round, ecc));
          end
          fifo_free[basis] = 1'b1;
          consumed[basis]++;
          break;
        end
      end
    end
  endtask

  // Monitor arrivals and status
  task automatic monitor();
    forever begin
      @(negedge clk_i);
      #3;
      if (arrive_valid) begin
        check(int'(arrive_round) == arrived[arrive_basis], $sformatf(
              "arrival order basis %0d round %0d", arrive_basis, arrive_round));
        arrived[arrive_basis]++;
      end
      if (round_done) rounds_done++;
      if (backpressure) backpressure_cycles++;
      for (int basis = 0; basis < Bases; basis++) begin
        if (int'(fifo_level[basis]) > max_level) max_level = int'(fifo_level[basis]);
      end
      sram_total += int'(sram_access);
      if (fifo_rd_gnt) grants++;
      reports_corrected += int'(ecc.corrected);
      reports_uncorrectable += int'(ecc.uncorrectable);
      check(fifo_rd_err == (ecc.uncorrectable != 0), "error output matches the report");
      if (arrive_valid) writes++;
    end
  endtask

  task automatic wait_empty();
    for (int wait_cycles = 0; wait_cycles < 4000; wait_cycles++) begin
      if (consumed[0] == arrived[0] && consumed[1] == arrived[1] && fifo_level == '0) break;
      tick();
    end
    check(fifo_level == '0, "FIFO drained");
    repeat (3) tick();
    check(sram_total == grants + writes && writes == arrived[0] + arrived[1], $sformatf(
          "RAM accesses %0d for %0d reads and %0d writes", sram_total, grants, writes));
  endtask

  task automatic pause_consumer();
    fork
      begin
        consumer_on = 1'b0;
        repeat (300) tick();
        consumer_on = 1'b1;
      end
    join_none
  endtask

  // Normal run with readout or STOP
  task automatic test_normal(int count, bit readout, bit no_stall);
    $display("kao_ingress_tb: %0d rounds, %s, %s", count, readout ? "readout" : "stop",
             no_stall ? "no-stall" : "stall");
    make_stream(count, readout);
    start_run(no_stall);
    consumer_on = 1'b1;
    gap = no_stall ? 12 : 0;
    for (int round = 0; round < count; round++) begin
      if (round == count - 1) check(last_valid == '0, "no last round without the flag");
      send_round(round, readout && round == count - 1);
      if (round % 80 == 10 && !no_stall) pause_consumer();
    end
    gap = 0;
    if (readout) begin
      check(last_valid == 2'b11, "readout sets both last rounds");
      check(int'(last_round[mem_basis]) == count - 1, "memory basis last round");
      check(last_empty[!mem_basis] == (count == 1), "other basis empty only after round 0");
      if (count > 1) check(int'(last_round[!mem_basis]) == count - 2, "other basis last round");
      send(0, count, 1'b0, 1'b0, '0);
      check(seq_err && halted, "beat after readout is an error");
    end
    wait_empty();
    check(rounds_done == count, $sformatf("rounds counted %0d of %0d", rounds_done, count));
    check(max_level <= 64, "level at most 64");
    if (!no_stall && count > 80) begin
      check(backpressure_cycles > 0 && ready_seen_low, "backpressure when the FIFO fills");
    end
    if (no_stall) check(!ready_seen_low, "TREADY high in no-stall mode");
    check(!overflow, "no overflow");
    if (!readout) begin
      check(last_valid == '0, "no last round before STOP");
      stop_run();
      check(last_valid == 2'b11 && last_empty == 2'b00, "STOP sets the last rounds");
      check(int'(last_round[0]) == count - 1 && int'(last_round[1]) == count - 1,
            "STOP last rounds");
    end
    running = 1'b0;
  endtask

  // One sequence error of each kind
  task automatic test_errors();
    for (int kind = 0; kind < 9; kind++) begin
      int count = 3;
      make_stream(count + 1, 1'b0);
      start_run(1'b0);
      consumer_on = 1'b1;
      for (int round = 0; round < count; round++) send_round(round, 1'b0);
      case (kind)
        0: send(0, count + 1, 1'b0, 1'b0, '0);
        1: send(1, count, 1'b0, 1'b1, '0);
        2: send(0, count, 1'b0, 1'b1, '0);
        3: begin
          send(0, count, 1'b0, 1'b0, measure[0][count]);
          send(1, count, 1'b0, 1'b0, '0);
        end
        4: send(int'(!mem_basis), count, 1'b1, 1'b1, '0);
        5: send(int'(mem_basis), count, 1'b1, 1'b1, '0, 1'b1);
        6: begin
          send(0, count, 1'b0, 1'b0, measure[0][count], 1'b1);
          send(1, count, 1'b0, 1'b1, '0, 1'b0);
        end
        7: begin
          send(0, count, 1'b0, 1'b0, measure[0][count], 1'b0);
          send(1, count, 1'b0, 1'b1, '0, 1'b1);
        end
        default: begin
          send_round(count, 1'b0, 1'b1);
          check(!seq_err && last_valid[!mem_basis] && !last_valid[mem_basis],
                "flagged round accepted");
          send(0, count + 1, 1'b0, 1'b0, '0);
        end
      endcase
      check(seq_err && halted, $sformatf("sequence error kind %0d", kind));
      if (kind == 6) begin
        check(last_valid == (mem_basis == BasisZ ? 2'b01 : 2'b00),
              "flag on a refused round sets only the X last round");
      end
      for (int extra = 0; extra < 4; extra++) begin
        check(syn_tready, "TREADY high while halted");
        send(0, count + 1 + extra, 1'b0, 1'b0, '0);
      end
      wait_empty();
      check(backpressure_cycles == 0, "halted beats are not backpressure");
      stop_run();
      check(
          int'(last_round[0]) == count - 1 + (kind inside {3, 6, 7, 8} ? 1 : 0) &&
            int'(last_round[1]) == count - 1 + (kind == 8 ? 1 : 0),
          $sformatf("last rounds after error kind %0d", kind));
      check(!overflow, "error is not overflow");
    end
  endtask

  // Last-round flag on both beats of the final syndrome round
  task automatic test_flag(int count, basis_e memory, bit with_readout);
    basis_e other = basis_e'(!memory);
    $display("kao_ingress_tb: flag on round %0d, memory basis %0d, %s", count - 1, memory,
             with_readout ? "readout" : "stop");
    mem_basis = memory;
    make_stream(count + int'(with_readout), with_readout);
    start_run(1'b0);
    consumer_on = 1'b1;
    for (int round = 0; round < count - 1; round++) send_round(round, 1'b0);
    check(last_valid == '0, "no last round before the flagged round");

    // Send the X beat, which is the flagged beat of the other basis for Z memory
    send(0, count - 1, 1'b0, 1'b0, measure[0][count-1], 1'b1);
    if (memory == BasisZ) begin
      check(last_valid == 2'b01 && int'(last_round[BasisX]) == count - 1 && !last_empty[BasisX],
            "flag on the X beat sets the X last round");
      check(arrived[BasisX] <= count - 1, "X last round known before it arrives");
    end else begin
      check(last_valid == '0, "flag on the memory-basis X beat sets nothing");
    end

    // Send the Z beat
    send(1, count - 1, 1'b0, 1'b1, measure[1][count-1], 1'b1);
    check(!seq_err && !halted, "flagged round accepted");
    check(last_valid[other] && !last_valid[memory], "flag sets the other basis only");
    check(int'(last_round[other]) == count - 1 && !last_empty[other], "other basis last round");
    check(!readout, "flag is not the readout");
    if (memory == BasisX) begin
      check(arrived[BasisZ] <= count - 1, "Z last round known before it arrives");
    end

    // End with the readout beat or STOP
    if (with_readout) begin
      send_round(count, 1'b1);
      check(!seq_err && readout && last_valid == 2'b11 && last_empty == '0,
            "readout after the flagged round");
      check(int'(last_round[memory]) == count && int'(last_round[other]) == count - 1,
            "last rounds after flag and readout");
    end
    wait_empty();
    check(rounds_done == count + int'(with_readout), $sformatf(
          "rounds counted %0d of %0d", rounds_done, count + int'(with_readout)));
    stop_run();
    check(last_valid == 2'b11 && last_empty == '0, "both last rounds set after STOP");
    check(int'(last_round[other]) == count - 1, "STOP keeps the flagged last round");
    check(int'(last_round[memory]) == count - 1 + int'(with_readout),
          "memory basis last round after STOP");
  endtask

  // Overflow in no-stall mode
  task automatic test_overflow();
    int count = FifoRounds + 2;
    $display("kao_ingress_tb: overflow in no-stall mode");
    make_stream(count, 1'b0);
    start_run(1'b1);
    consumer_on = 1'b0;
    for (int round = 0; round < count; round++) send_round(round, 1'b0);
    check(overflow && halted && !seq_err, "overflow halts");
    check(!ready_seen_low, "TREADY high through the overflow");
    check(int'(fifo_level[0]) == FifoRounds && int'(fifo_level[1]) == FifoRounds, "FIFOs full");
    check(rounds_done == FifoRounds, "rounds before the overflow counted");
    consumer_on = 1'b1;
    wait_empty();
    stop_run();
    check(int'(last_round[0]) == FifoRounds - 1 && int'(last_round[1]) == FifoRounds - 1,
          "last rounds after overflow");
  endtask

  // STOP with nothing or half a round received
  task automatic test_stop_edges();
    make_stream(4, 1'b0);
    start_run(1'b0);
    consumer_on = 1'b1;
    stop_run();
    check(last_valid == 2'b11 && last_empty == 2'b11, "STOP without rounds leaves both empty");
    start_run(1'b0);
    send_round(0, 1'b0);
    send_round(1, 1'b0);
    send(0, 2, 1'b0, 1'b0, measure[0][2]);
    stop_run();
    check(last_empty == 2'b00 && last_round[0] == 16'd2 && last_round[1] == 16'd1,
          "STOP after an X beat");
    wait_empty();

    // STOP in the cycle that accepts a beat, which counts as received
    start_run(1'b0);
    stop = 1'b1;
    send(0, 0, 1'b0, 1'b0, measure[0][0]);
    stop = 1'b0;
    running = 1'b0;
    check(last_valid == 2'b11 && last_empty == 2'b10 && last_round[0] == 16'd0,
          "STOP with the first X beat");
    wait_empty();
    start_run(1'b0);
    send_round(0, 1'b0);
    send(0, 1, 1'b0, 1'b0, measure[0][1]);
    stop = 1'b1;
    send(1, 1, 1'b0, 1'b1, measure[1][1]);
    stop = 1'b0;
    running = 1'b0;
    check(last_valid == 2'b11 && last_empty == 2'b00 && last_round[0] == 16'd1 &&
            last_round[1] == 16'd1, "STOP with a Z beat");
    wait_empty();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("kao_ingress_tb: seed %0d, block %0d of %0d", seed, TestBlock, Blocks);
    checks = 0;
    errors = 0;
    rst_ni = 1'b0;
    syn_tvalid = 1'b0;
    syn_tdata = '0;
    syn_tuser = '0;
    syn_tlast = 1'b0;
    run = 1'b0;
    stop = 1'b0;
    running = 1'b0;
    nostall = 1'b0;
    fifo_rd_req = 1'b0;
    fifo_rd_basis = BasisX;
    fifo_rd_round = '0;
    fifo_free = '0;
    consumer_on = 1'b0;
    flips_single = 0;
    flips_double = 0;
    reports_corrected = 0;
    reports_uncorrectable = 0;
    gap = 0;
    arrived = '{0, 0};
    consumed = '{0, 0};
    mem_basis = basis_e'($urandom_range(0, 1));
    make_geometry();
    repeat (3) tick();
    check(!syn_tready, "TREADY low in reset");
    rst_ni = 1'b1;
    repeat (2) tick();
    check(!syn_tready && !halted && !seq_err && !overflow && last_valid == '0, "reset values");

    fork
      consume();
      monitor();
    join_none

    test_normal(200, 1'b1, 1'b0);
    test_normal(130, 1'b0, 1'b0);
    test_normal(1, 1'b1, 1'b0);
    test_normal(90, 1'b0, 1'b1);
    begin
      basis_e drawn;
      drawn = mem_basis;
      for (int memory = 0; memory < Bases; memory++) begin
        mem_basis = basis_e'(memory);
        test_errors();
        test_flag(5, basis_e'(memory), 1'b1);
        test_flag(6, basis_e'(memory), 1'b0);
        test_flag(1, basis_e'(memory), 1'b1);
        test_flag(1, basis_e'(memory), 1'b0);
      end
      mem_basis = drawn;
    end
    test_overflow();
    test_stop_edges();

    check(reports_corrected == flips_single && reports_uncorrectable == flips_double, $sformatf(
          "reports: %0d corrected for %0d single flips, %0d uncorrectable for %0d double flips",
          reports_corrected, flips_single, reports_uncorrectable, flips_double));
    $display("kao_ingress_tb: %0d single and %0d double flips injected, %0d and %0d reported",
             flips_single, flips_double, reports_corrected, reports_uncorrectable);
    check(flips_single > 0 && flips_double > 0, "flips injected");
    $display("kao_ingress_tb: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("PASS kao_ingress_tb");
    else $display("FAIL kao_ingress_tb");
    $finish;
  end

  // Watchdog, about twenty times the normal run
  initial begin
    longint unsigned limit_ns = 1000;
    void'($value$plusargs("watchdog_ns=%d", limit_ns));
    repeat (limit_ns) #1ns;
    $display("FAIL kao_ingress_tb: watchdog after %0d ns", limit_ns);
    $fatal(1, "watchdog");
  end

endmodule
