// Window unit test

module kao_window_tb;

  import kao_pkg::*;

  localparam int unsigned MaxRounds = 66_000;
  localparam int unsigned MaxWindows = MaxRounds / CommitRounds + 2;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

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
  basis_e mem_basis;
  geom_t [Bases-1:0] geom;
  base_table_t [Bases-1:0] base_table;
  logic [DeadlineW-1:0] deadline;
  logic [BlockW:0] running_blocks;
  logic esc_ready;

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

  logic [Bases-1:0] win_valid;
  window_t [Bases-1:0] win;
  logic [Bases-1:0] win_ready;
  logic [Bases-1:0][WinRounds-1:0] round_nonzero;
  logic [Bases-1:0] deadline_hit;
  logic syn_rd;
  logic syn_rd_ctx;
  logic [LayerW-1:0] syn_rd_layer;
  logic [Lanes-1:0] syn_rd_data;
  logic patch_valid;
  logic patch_ctx;
  logic [ColW-1:0] patch_col;
  patch_word_t patch_data;
  logic release_valid;
  logic release_ctx;
  logic release_escalate;
  esc_header_t release_header;
  logic release_debug;
  esc_beat_t esc;
  logic latency_valid;
  logic [TimeW-1:0] latency;
  logic drained;

  // Place both units in the last block, so that the block field is nonzero in a
  // build of several blocks
  localparam block_t TestBlock = block_t'(Blocks - 1);

  kao_ingress #(
      .Block(TestBlock)
  ) u_ingress (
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
      .nostall_i      (1'b0),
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

  kao_window #(
      .Block(TestBlock)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .run_i             (run),
      .mem_basis_i       (mem_basis),
      .geom_i            (geom),
      .table_i           (base_table),
      .deadline_i        (deadline),
      .running_blocks_i  (running_blocks),
      .esc_enable_i      (1'b1),
      .arrive_valid_i    (arrive_valid),
      .arrive_basis_i    (arrive_basis),
      .arrive_round_i    (arrive_round),
      .last_valid_i      (last_valid),
      .last_empty_i      (last_empty),
      .last_round_i      (last_round),
      .readout_i         (readout),
      .fifo_rd_req_o     (fifo_rd_req),
      .fifo_rd_basis_o   (fifo_rd_basis),
      .fifo_rd_round_o   (fifo_rd_round),
      .fifo_rd_gnt_i     (fifo_rd_gnt),
      .fifo_rd_data_i    (fifo_rd_data),
      .fifo_rd_err_i     (fifo_rd_err),
      .fifo_free_o       (fifo_free),
      .win_valid_o       (win_valid),
      .win_o             (win),
      .win_ready_i       (win_ready),
      .round_nonzero_o   (round_nonzero),
      .deadline_hit_o    (deadline_hit),
      .syn_rd_i          (syn_rd),
      .syn_rd_ctx_i      (syn_rd_ctx),
      .syn_rd_layer_i    (syn_rd_layer),
      .syn_rd_data_o     (syn_rd_data),
      .patch_valid_i     (patch_valid),
      .patch_ctx_i       (patch_ctx),
      .patch_col_i       (patch_col),
      .patch_data_i      (patch_data),
      .release_valid_i   (release_valid),
      .release_ctx_i     (release_ctx),
      .release_escalate_i(release_escalate),
      .release_header_i  (release_header),
      .release_debug_i   (release_debug),
      .esc_o             (esc),
      .esc_ready_i       (esc_ready),
      .latency_valid_o   (latency_valid),
      .latency_o         (latency),
      .drained_o         (drained)
  );

  // Test state
  int unsigned seed;
  int unsigned experiments;
  int unsigned rounds_total;
  bit use_readout;
  int release_offset;
  bit release_waiting;
  int unsigned slow;
  int unsigned checks;
  int unsigned errors;
  int unsigned cycle;
  int unsigned hits_seen;
  int unsigned escalations_seen;
  int unsigned patched_rounds;
  bit quiet;
  bit directed;

  // Coverage of the forward and deadline cases, each must be reached
  typedef enum int {
    CovForwardFirstMemory,
    CovForwardFirstOther,
    CovForwardRowMask,
    CovForwardZeroRow,
    CovForwardLateEntry,
    CovForwardOtherMasked,
    CovForwardRepeat,
    CovForwardSmallZ,
    CovForwardWakes,
    CovConvergedWalk,
    CovFinalUnconverged,
    CovFlaggedForward,
    CovFlaggedFinal,
    CovDeadlineNone,
    CovDeadlineOne,
    CovDeadlineTwo,
    CovDeadlineClipped,
    CovDeadlineAheadDebug,
    CovStoreErr,
    CovStoreErrBoth,
    CovDeadlineShared,
    CovEscHeld,
    CovReleaseAfterKnown,
    CovCount
  } cov_e;
  int unsigned coverage[CovCount];
  int unsigned forwards_seen;
  int unsigned walk_longest;

  logic [DetW-1:0] measure[Bases][MaxRounds];
  logic [DetW-1:0] detector[Bases][MaxRounds];
  bit round_failed[Bases][MaxRounds];
  int unsigned flips_single;
  int unsigned flips_double;
  int last_of[Bases];
  bit empty_of[Bases];
  logic [CommitRounds-1:0][Cols-1:0][Lanes-1:0] hard_sent[Bases][MaxWindows];
  logic [DetW-1:0] correction[Bases][MaxWindows];
  bit final_taken[Bases][MaxWindows];
  bit deadline_seen[Bases][MaxWindows];
  int arrival_cycle[Bases][MaxRounds];
  int known_cycle[Bases];
  bit ahead_debug[Bases];
  int next_window[Bases];
  int released[Bases];
  int watch_window[Bases];
  int watch_start[Bases];
  int watch_arrivals[Bases];
  bit watch_decoding[Bases];

  // Handed-over windows waiting for the engine model
  int queue_ctx[$];
  int queue_index[$];

  // Released windows whose escalation record is due, per basis
  int esc_expect[Bases][$];
  int unsigned esc_mode;
  int unsigned esc_held_cycles;

  always @(posedge clk_i) cycle <= cycle + 1;

  // Report a mismatch
  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("FAIL %s (cycle %0d)", what, cycle);
    end
  endfunction

  function automatic logic [Lanes-1:0] rand_lanes();
    return {$urandom, $urandom};
  endfunction

  // Boundary patch model, written from the permutation directly
  function automatic logic [DetW-1:0] patch_of(int basis, int index);
    logic [DetW-1:0] result = '0;
    int l = int'(geom[basis].l);
    int m = int'(geom[basis].m);
    int z = int'(geom[basis].z);
    if (index == 0) return result;
    for (int row = 0; row < Rows; row++) begin
      for (int beat = 0; beat < MaxBeats; beat++) begin
        for (int slot = 0; slot < Slots; slot++) begin
          entry_t entry = base_table[basis][row][beat][slot];
          if (entry.valid && entry.offset) begin
            int a = int'(entry.shift_x) / m;
            int b = int'(entry.shift_y);
            for (int lane = 0; lane < z; lane++) begin
              int target = ((lane / m + a) % l) * m + ((lane % m + b) % m);
              result[row*Lanes+lane] ^= hard_sent[basis][index-1][3][entry.col][target];
            end
          end
        end
      end
    end
    return result;
  endfunction

  // Patched round q of window k, zero past the window
  function automatic logic [DetW-1:0] expected_round(int basis, int index, int position);
    int round = 4 * index + position;
    if (round > last_of[basis]) return '0;
    if (position == 0) return detector[basis][round] ^ correction[basis][index];
    return detector[basis][round];
  endfunction

  // Tell whether layer (row, q) of window k is in the iteration order
  function automatic bit layer_in_order(int basis, int index, int row, int position);
    if (4 * index + position > last_of[basis]) return 1'b0;
    if (geom[basis].row_beats[row] == '0) return 1'b0;
    if (index == 0 && position == 0 &&
        (basis != int'(mem_basis) || !geom[basis].first_row_mask[row])) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Residual forward model, written from the residual sum per lane
  function automatic logic [DetW-1:0] forward_of(int basis, int index);
    logic [DetW-1:0] result = '0;
    int l = int'(geom[basis].l);
    int m = int'(geom[basis].m);
    int z = int'(geom[basis].z);
    for (int row = 0; row < Rows; row++) begin
      for (int position = 0; position < CommitRounds; position++) begin
        logic [DetW-1:0] syndrome;
        if (!layer_in_order(basis, index, row, position)) continue;
        syndrome = expected_round(basis, index, position);
        for (int lane = 0; lane < z; lane++) begin
          logic residual = syndrome[row*Lanes+lane];
          for (int beat = 0; beat < MaxBeats; beat++) begin
            for (int slot = 0; slot < Slots; slot++) begin
              entry_t entry = base_table[basis][row][beat][slot];
              int fault = position - int'(entry.offset);
              int a = int'(entry.shift_x) / m;
              int b = int'(entry.shift_y);
              int target = ((lane / m + a) % l) * m + ((lane % m + b) % m);
              if (!entry.valid || fault < 0) continue;
              if (use_readout && basis == int'(mem_basis) && 4 * index + fault == last_of[basis] &&
                  !geom[basis].final_col_mask[entry.col]) begin
                continue;
              end
              residual ^= hard_sent[basis][index][fault][entry.col][target];
            end
          end
          result[row*Lanes+lane] ^= residual;
        end
      end
    end
    return result;
  endfunction

  // Count walked entries of a release
  function automatic int walk_entries(int basis, bit forward);
    int count = 0;
    for (int row = 0; row < Rows; row++) begin
      for (int beat = 0; beat < MaxBeats; beat++) begin
        for (int slot = 0; slot < Slots; slot++) begin
          entry_t entry = base_table[basis][row][beat][slot];
          if (entry.valid && (entry.offset || forward)) count++;
        end
      end
    end
    return count;
  endfunction

  // Note which special cases a forward of window k exercises
  task automatic cover_forward(int basis, int index);
    bit repeat_col = 1'b0;
    bit late_entry = 1'b0;
    bit other_masked = 1'b0;
    forwards_seen++;
    for (int row = 0; row < Rows; row++) begin
      bit [Cols-1:0] used = '0;
      for (int beat = 0; beat < MaxBeats; beat++) begin
        for (int slot = 0; slot < Slots; slot++) begin
          entry_t entry = base_table[basis][row][beat][slot];
          if (!entry.valid) continue;
          if (used[entry.col]) repeat_col = 1'b1;
          used[entry.col] = 1'b1;
          if (!entry.offset && !layer_in_order(basis, index, row, 0)) late_entry = 1'b1;
          // The row mask bit must not bring round 0 back in the other basis
          if (!entry.offset && index == 0 && basis != int'(mem_basis) &&
              geom[basis].first_row_mask[row]) begin
            other_masked = 1'b1;
          end
        end
      end
    end
    if (index == 0 && basis == int'(mem_basis)) coverage[CovForwardFirstMemory]++;
    if (index == 0 && basis != int'(mem_basis)) coverage[CovForwardFirstOther]++;
    if (index == 0 && basis == int'(mem_basis) &&
        (geom[basis].first_row_mask & {geom[basis].row_beats[1] != '0,
                                       geom[basis].row_beats[0] != '0}) !=
        {geom[basis].row_beats[1] != '0, geom[basis].row_beats[0] != '0}) begin
      coverage[CovForwardRowMask]++;
    end
    if (geom[basis].row_beats[0] == '0 || geom[basis].row_beats[1] == '0) begin
      coverage[CovForwardZeroRow]++;
    end
    if (late_entry) coverage[CovForwardLateEntry]++;
    if (other_masked) coverage[CovForwardOtherMasked]++;
    if (repeat_col) coverage[CovForwardRepeat]++;
    if (geom[basis].z < ZW'(Lanes)) coverage[CovForwardSmallZ]++;
  endtask

  function automatic int window_rounds(int basis, int index);
    int remaining = last_of[basis] - 4 * index + 1;
    return remaining < 8 ? remaining : 8;
  endfunction

  // Build a random code description per basis
  // Entries lie only in the beats of their row, as the image checker demands, and
  // one basis has a row without beats.
  task automatic make_config(int unsigned experiment);
    int shapes[4][2] = '{'{8, 8}, '{6, 10}, '{1, 64}, '{5, 7}};
    int empty_row = $urandom_range(0, 1);
    // Fill every fifth table up to the entry limit
    int density = experiment % 5 == 4 ? 4 : 1;
    mem_basis = directed ? basis_e'(experiment % 2) : basis_e'($urandom_range(0, 1));
    case (experiment % 3)
      0: deadline = 16'($urandom_range(60, 170));
      // Add the share of the other running blocks to keep later windows uncut
      1: deadline = 16'($urandom_range(700, 1500) + int'(ShareAllowance) * (int'(running_blocks) - 1));
      default: deadline = 16'($urandom_range(60, 1500));
    endcase
    base_table = '0;
    for (int basis = 0; basis < Bases; basis++) begin
      int shape = $urandom_range(0, 3);
      int l = shapes[shape][0];
      int m = shapes[shape][1];
      int entries = 0;
      geom[basis]   = '0;
      geom[basis].l = ZW'(l);
      geom[basis].m = ZW'(m);
      geom[basis].z = ZW'(l * m);
      for (int row = 0; row < Rows; row++) begin
        geom[basis].row_beats[row] = basis == 1 && row == empty_row ? 3'd0 :
            3'($urandom_range(1, MaxBeats));
      end
      geom[basis].first_row_mask = 2'($urandom_range(0, 3));
      // Set the mask bit of exactly one row with beats
      if (directed) begin
        int row = geom[basis].row_beats[0] == '0 ? 1
                : geom[basis].row_beats[1] == '0 ? 0 : $urandom_range(
            0, 1
        );
        geom[basis].first_row_mask = 2'(1 << row);
      end
      geom[basis].final_col_mask = 12'($urandom);
      for (int lane = 0; lane < Lanes; lane++) begin
        geom[basis].lane_col[lane]  = LaneW'(lane % m);
        geom[basis].lane_mask[lane] = lane < l * m;
      end
      for (int row = 0; row < Rows; row++) begin
        int first_col = -1;
        for (int beat = 0; beat < int'(geom[basis].row_beats[row]); beat++) begin
          for (int slot = 0; slot < Slots; slot++) begin
            if ($urandom_range(0, 3) < density && entries < int'(MaxRoundEntries)) begin
              int a = $urandom_range(0, l - 1);
              int col = $urandom_range(0, Cols - 1);
              // Repeat the first column of the row now and then
              if (first_col >= 0 && $urandom_range(0, 3) == 0) col = first_col;
              if (first_col < 0) first_col = col;
              base_table[basis][row][beat][slot].valid = 1'b1;
              base_table[basis][row][beat][slot].offset = 1'($urandom_range(0, 1));
              base_table[basis][row][beat][slot].col = ColW'(col);
              base_table[basis][row][beat][slot].shift_x = LaneW'(a * m);
              base_table[basis][row][beat][slot].shift_y = LaneW'($urandom_range(0, m - 1));
              entries++;
            end
          end
        end
      end
    end
  endtask

  // Detector model
  task automatic make_stream();
    for (int round = 0; round < int'(rounds_total); round++) begin
      for (int basis = 0; basis < Bases; basis++) begin
        logic [DetW-1:0] word = quiet ? '0 : {$urandom, $urandom, $urandom, $urandom};
        logic [DetW-1:0] value;
        if (use_readout && round == int'(rounds_total) - 1 && basis != int'(mem_basis)) begin
          continue;
        end
        measure[basis][round] = word;
        if (round == 0) begin
          value = basis == int'(mem_basis) ? word : '0;
        end else begin
          value = word ^ measure[basis][round-1];
        end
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
    for (int basis = 0; basis < Bases; basis++) begin
      last_of[basis] = int'(rounds_total) - 1;
      if (use_readout && basis != int'(mem_basis)) last_of[basis] = int'(rounds_total) - 2;
      empty_of[basis] = last_of[basis] < 0;
    end
  endtask

  // Send one beat and wait for it to be taken
  task automatic send_beat(int basis, int round, bit final_beat, bit last_beat);
    while ($urandom_range(
        0, 3
    ) == 0) begin
      @(negedge clk_i);
      #2;
    end
    syn_tvalid = 1'b1;
    syn_tdata  = measure[basis][round];
    syn_tuser  = {1'b0, final_beat, 1'(basis), RoundW'(round)};
    syn_tlast  = last_beat;
    #1;
    while (!syn_tready) begin
      @(negedge clk_i);
      #3;
    end
    @(negedge clk_i);
    #2;
    syn_tvalid = 1'b0;
  endtask

  task automatic drive_stream();
    for (int round = 0; round < int'(rounds_total); round++) begin
      if (use_readout && round == int'(rounds_total) - 1) begin
        send_beat(int'(mem_basis), round, 1'b1, 1'b1);
      end else begin
        send_beat(0, round, 1'b0, 1'b0);
        send_beat(1, round, 1'b0, 1'b1);
      end
    end
    if (!use_readout) begin
      repeat ($urandom_range(0, 20)) @(negedge clk_i);
      #2;
      // Send STOP only once the window that holds L waits for it
      if (release_offset >= 0) begin
        while (!release_waiting) begin
          @(negedge clk_i);
          #2;
        end
      end
      stop = 1'b1;
      @(negedge clk_i);
      #2;
      stop = 1'b0;
      running = 1'b0;
    end
  endtask

  // Expect the store error flag of a window from its failing rounds
  function automatic bit window_failed(int basis, int index, int rounds);
    for (int position = 0; position < rounds; position++) begin
      if (round_failed[basis][4*index+position]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Flip stored FIFO words through the RAM backdoor as they arrive
  // A single flip may hit any bit and is corrected. A double flip hits two
  // check bits of one segment, so every read of the round is uncorrectable
  // while the detector data, and with it the rest of the model, is unchanged.
  task automatic inject_flips();
    localparam int unsigned CheckW = secded_check_width(DetW, EccSegmentW);
    localparam int unsigned SegmentCheckW = secded_check_width(EccSegmentW, EccSegmentW);
    forever begin
      @(negedge clk_i);
      #1;
      if (arrive_valid && running && $urandom_range(0, 5) == 0) begin
        int unsigned address = int'(arrive_basis) * FifoRounds + int'(arrive_round) % FifoRounds;
        logic [DetW+CheckW-1:0] mask = '0;
        if ($urandom_range(0, 1) == 0) begin
          mask[$urandom_range(0, DetW + CheckW - 1)] = 1'b1;
          flips_single++;
        end else begin
          int unsigned segment = $urandom_range(0, DetW / EccSegmentW - 1);
          int unsigned first = $urandom_range(0, SegmentCheckW - 1);
          int unsigned second = $urandom_range(0, SegmentCheckW - 2);
          if (second >= first) second++;
          mask[DetW+segment*SegmentCheckW+first] = 1'b1;
          mask[DetW+segment*SegmentCheckW+second] = 1'b1;
          round_failed[arrive_basis][arrive_round] = 1'b1;
          flips_double++;
        end
        u_ingress.u_fifo.flip(address, mask);
      end
    end
  endtask

  // Take offered windows and check their descriptors
  task automatic take_windows();
    forever begin
      @(negedge clk_i);
      #2;
      win_ready = '0;
      for (int basis = 0; basis < Bases; basis++) begin
        if (win_valid[basis] && $urandom_range(0, 2) == 0) begin
          int index = next_window[basis];
          int rounds = last_valid[basis] ? window_rounds(basis, index) : 8;
          bit final_window = last_valid[basis] && index == last_of[basis] / 4;
          check(win[basis].index == WindowW'(index), $sformatf(
                "window index b%0d k%0d", basis, index));
          check(win[basis].first_round == RoundW'(4 * index), "window first round");
          check(int'(win[basis].rounds) == rounds, $sformatf(
                "window rounds b%0d k%0d got %0d", basis, index, win[basis].rounds));
          check(win[basis].first_window == (index == 0), "first window flag");
          check(win[basis].store_err == window_failed(basis, index, rounds), $sformatf(
                "store error flag b%0d k%0d", basis, index));
          if (win[basis].store_err) begin
            coverage[CovStoreErr]++;
            // A failing round also held by the window before flags both
            for (int position = 4; position < rounds; position++) begin
              if (round_failed[basis][4*index+position]) coverage[CovStoreErrBoth]++;
            end
          end
          check(win[basis].final_window == final_window, $sformatf(
                "final window flag b%0d k%0d", basis, index));
          // The final-round column mask applies to the readout round only
          if (last_valid[basis] && last_of[basis] - 4 * index < 8 && use_readout &&
              basis == int'(mem_basis)) begin
            check(
                win[basis].has_last_round && int'(win[basis].last_round) ==
                  last_of[basis] - 4 * index,
                "last round of window");
          end else begin
            check(!win[basis].has_last_round, "no readout round in window");
          end
          for (int position = 0; position < WinRounds; position++) begin
            bit nonzero = position < rounds && expected_round(basis, index, position) != '0;
            check(round_nonzero[basis][position] == nonzero, $sformatf(
                  "round nonzero b%0d k%0d q%0d", basis, index, position));
          end
          if (patch_of(basis, index) != '0) patched_rounds++;
          if (index > 0 && correction[basis][index] != patch_of(
                  basis, index
              ) && (detector[basis][4*index] ^ patch_of(
                  basis, index
              )) == '0) begin
            coverage[CovForwardWakes]++;
          end
          final_taken[basis][index] = final_window;
          win_ready[basis] = 1'b1;
          queue_ctx.push_back(basis);
          queue_index.push_back(index);
          next_window[basis]++;
        end
      end
    end
  endtask

  // Engine and commit model: read layers, send patch words, release
  task automatic run_engine();
    forever begin
      int basis;
      int index;
      int rounds;
      bit escalate;
      int outcome;
      bit unconverged;
      bit final_window;
      bit forward;
      @(negedge clk_i);
      #2;
      if (queue_ctx.size() == 0) continue;
      basis  = queue_ctx.pop_front();
      index  = queue_index.pop_front();
      rounds = window_rounds(basis, index);
      for (int layer = 0; layer < Layers; layer++) begin
        int position = layer % WinRounds;
        int row = layer / WinRounds;
        if (position >= rounds) continue;
        syn_rd = 1'b1;
        syn_rd_ctx = 1'(basis);
        syn_rd_layer = LayerW'(layer);
        @(negedge clk_i);
        #2;
        syn_rd = 1'b0;
        check(syn_rd_data == expected_round(basis, index, position) [row*Lanes+:Lanes], $sformatf(
              "syndrome b%0d k%0d q%0d row %0d", basis, index, position, row));
      end
      repeat ($urandom_range(0, slow)) @(negedge clk_i);
      #2;

      // Pick the outcome, half of the windows unconverged
      // Outcome 6 is a window flagged STORE_ERR at its commit, unconverged by its flags.
      outcome = directed && index == 0 ? 0 : $urandom_range(0, 6);
      final_window = final_taken[basis][index];
      // Flag the first unconverged final window, which the grant delays make rare
      if (final_window && outcome < 3 && coverage[CovFlaggedFinal] == 0) outcome = 6;
      unconverged = outcome < 3 || outcome == 6;
      forward = unconverged && !final_window;

      // Commit random rounds with junk above Z, leaving whole rounds empty on a quiet stream
      for (int position = 0; position < CommitRounds; position++) begin
        bit empty = quiet && $urandom_range(0, 1) == 1;
        for (int col = 0; col < Cols; col++) begin
          logic [Lanes-1:0] bits = rand_lanes();
          if (quiet) bits = empty ? '0 : bits & rand_lanes() & rand_lanes();
          hard_sent[basis][index][position][col] = bits;
        end
      end

      // Send the patch words as the commit unit forms them, before the forward is known
      for (int col = 0; col < Cols; col++) begin
        patch_word_t word;
        word.boundary = hard_sent[basis][index][3][col];
        word.late = hard_sent[basis][index][1][col] ^ hard_sent[basis][index][2][col] ^
            hard_sent[basis][index][3][col];
        word.full = word.late ^ hard_sent[basis][index][0][col];
        patch_valid = 1'b1;
        patch_ctx   = 1'(basis);
        patch_col   = ColW'(col);
        patch_data  = word;
        @(negedge clk_i);
        #2;
      end
      patch_valid = 1'b0;

      // Expect the patch and the forward in round 0 of the next window
      if (index + 1 < MaxWindows) begin
        correction[basis][index+1] = patch_of(basis, index + 1);
        if (forward) begin
          correction[basis][index+1] ^= forward_of(basis, index);
          cover_forward(basis, index);
        end
      end
      if (unconverged && final_window) coverage[CovFinalUnconverged]++;
      if (outcome == 6 && !final_window) coverage[CovFlaggedForward]++;
      if (outcome == 6 && final_window) coverage[CovFlaggedFinal]++;
      if (!unconverged && !final_window) coverage[CovConvergedWalk]++;

      // Hold the window that holds L until STOP makes L known, then release it a set
      // number of cycles later
      if (release_offset >= 0 && !use_readout && 4 * index + 7 == int'(rounds_total) - 1) begin
        release_waiting = 1'b1;
        while (!last_valid[basis]) begin
          @(negedge clk_i);
          #2;
        end
        release_waiting = 1'b0;
        repeat (release_offset) @(negedge clk_i);
        #2;
        if (cycle == known_cycle[basis] + 1) coverage[CovReleaseAfterKnown]++;
      end

      escalate = $urandom_range(0, 1);
      release_valid = 1'b1;
      release_ctx = 1'(basis);
      release_escalate = escalate;
      release_header = '0;
      release_header.basis = 1'(basis);
      release_header.window = WindowW'(index);
      release_header.rounds = 4'(rounds);
      release_header.flags.unconverged = unconverged;
      release_header.flags.converged = outcome inside {3, 4};
      release_header.flags.skipped = outcome == 5;
      release_header.flags.final_window = final_window;
      release_header.flags.escalated = escalate;
      release_debug = 1'($urandom_range(0, 1));
      release_header.store_err = outcome == 6;
      fork
        check_walk(basis, index, forward);
      join_none
      if (escalate) esc_expect[basis].push_back(index);
      @(negedge clk_i);
      #2;
      release_valid = 1'b0;
      released[basis]++;
    end
  endtask

  // Check the walk length after a release
  // A window without a forward must walk exactly as long as the patch alone.
  task automatic check_walk(int basis, int index, bit forward);
    int entries = walk_entries(basis, forward);
    int expect_cycles = entries > 0 ? entries + 3 : forward ? 2 : 0;
    int busy = 0;
    @(negedge clk_i);
    #3;
    while (!u_dut.walk_done[basis] && busy < 200) begin
      busy++;
      @(negedge clk_i);
      #3;
    end
    if (busy > int'(walk_longest)) walk_longest = busy;
    check(busy == expect_cycles, $sformatf(
          "walk after b%0d k%0d (%0d entries, forward %0d) took %0d cycles, expected %0d",
          basis,
          index,
          entries,
          forward,
          busy,
          expect_cycles
          ));
  endtask

  // Model the kao_dma grant
  // Between records the grant comes and goes at random, and once a record has
  // started it stays up through the last beat.
  task automatic drive_grant();
    bit in_record = 1'b0;
    bit fired = 1'b0;
    bit fired_first = 1'b0;
    bit fired_last = 1'b0;
    forever begin
      @(negedge clk_i);
      #1;
      if (fired && fired_first) in_record = 1'b1;
      if (fired && fired_last) in_record = 1'b0;
      case (esc_mode)
        0: esc_ready = 1'b1;
        1: esc_ready = in_record || $urandom_range(0, 3) == 0;
        default: esc_ready = in_record || $urandom_range(0, 60) == 0;
      endcase
      #1;
      fired = esc.valid && esc_ready;
      fired_first = esc.first;
      fired_last = esc.last;
    end
  endtask

  // Check every escalation record against the released window it belongs to
  // A record has 8 beats back to back, and beats never show without the grant.
  task automatic watch_escalation();
    int basis = 0;
    int index = 0;
    int position = -1;
    forever begin
      @(negedge clk_i);
      #2;
      check(!esc.valid || esc_ready, "escalation beat only under the grant");
      if (u_dut.esc_active_q && !esc.valid) begin
        esc_held_cycles++;
        coverage[CovEscHeld]++;
      end
      if (position >= 0) begin
        check(esc.valid && !esc.first, $sformatf(
              "escalation beat %0d of b%0d k%0d follows at once", position, basis, index));
      end else if (esc.valid) begin
        check(esc.first, "escalation record starts with its first beat");
        basis = int'(esc.header.basis);
        position = 0;
        if (esc_expect[basis].size() == 0) begin
          check(1'b0, $sformatf("escalation record of b%0d without a release", basis));
          index = -1;
        end else begin
          index = esc_expect[basis].pop_front();
        end
      end
      if (position >= 0 && esc.valid) begin
        check(esc.header.window == WindowW'(index), $sformatf(
              "escalation header window b%0d k%0d", basis, index));
        check(int'(esc.header.block) == int'(TestBlock), $sformatf(
              "escalation header block %0d, expected %0d", esc.header.block, TestBlock));
        check(esc.last == (position == WinRounds - 1), "escalation framing");
        if (index >= 0) begin
          check(esc.data == expected_round(basis, index, position), $sformatf(
                "escalation data b%0d k%0d q%0d", basis, index, position));
        end
        if (position == WinRounds - 1) begin
          escalations_seen++;
          position = -1;
        end else begin
          position++;
        end
      end else if (position >= 0) begin
        position = -1;
      end
    end
  endtask

  task automatic check_latency(int basis, int index, int expect_latency);
    fork
      begin
        @(negedge clk_i);
        #3;
        check(latency_valid && int'(latency) == expect_latency, $sformatf(
              "latency b%0d k%0d got %0d expected %0d", basis, index, latency, expect_latency));
      end
    join_none
  endtask

  // Arrival times, deadline and latency checks
  task automatic watch_times();
    forever begin
      @(negedge clk_i);
      #3;
      if (arrive_valid) begin
        check(arrive_round == RoundW'(watch_arrivals[arrive_basis]), "arrival order");
        arrival_cycle[arrive_basis][watch_arrivals[arrive_basis]] = cycle;
        watch_arrivals[arrive_basis]++;
      end
      for (int basis = 0; basis < Bases; basis++) begin
        if (last_valid[basis] && known_cycle[basis] < 0) known_cycle[basis] = cycle;
      end
      for (int basis = 0; basis < Bases; basis++) begin
        if (watch_decoding[basis]) begin
          int index = watch_window[basis];
          int reference;
          int later;
          int allowance;
          int due;
          bit evaluated = 1'b0;
          int last = 4 * index + 7;
          bit holds_last = last_valid[basis] && last_of[basis] <= last;
          if (holds_last) begin
            last = last_of[basis];
            reference = arrival_cycle[basis][last];
            if (known_cycle[basis] > reference) reference = known_cycle[basis];
          end else begin
            reference = arrival_cycle[basis][last];
          end
          later = !last_valid[basis] ? 0 : last_of[basis] / 4 - index;
          if (later > 2) later = 2;
          // Take the share of the other running blocks off the whole budget first
          allowance = int'(deadline) - int'(ShareAllowance) * (int'(running_blocks) - 1);
          if (allowance < 0) allowance = 0;
          allowance -= later * (int'(deadline) / 4 + int'(ForwardAllowance) +
                                (ahead_debug[basis] ? int'(RecordAllowance) : 0));
          if (allowance < 0) allowance = 0;
          due = reference + allowance;
          if (deadline_hit[basis]) hits_seen++;
          if (deadline_hit[basis] && cycle > known_cycle[basis] + 4) begin
            check(cycle >= due, $sformatf(
                  "deadline early b%0d k%0d at %0d due %0d", basis, index, cycle, due));
            evaluated = 1'b1;
          end else if (!deadline_hit[basis] && cycle >= due + 4 && cycle > known_cycle[basis] + 4 &&
                       cycle > watch_start[basis] + 4) begin
            check(1'b0, $sformatf("deadline missed b%0d k%0d due %0d", basis, index, due));
          end else if (!deadline_hit[basis] && cycle > known_cycle[basis] + 4 &&
                       cycle > watch_start[basis] + 4) begin
            evaluated = 1'b1;
          end
          // Count each window once per allowance case
          if (evaluated && !deadline_seen[basis][index]) begin
            deadline_seen[basis][index] = 1'b1;
            if (allowance == 0 && later > 0) coverage[CovDeadlineClipped]++;
            else if (later == 0) coverage[CovDeadlineNone]++;
            else if (later == 1) coverage[CovDeadlineOne]++;
            else coverage[CovDeadlineTwo]++;
            if (allowance != 0 && later > 0 && ahead_debug[basis]) coverage[CovDeadlineAheadDebug]++;
            if (allowance != 0 && running_blocks > 1) coverage[CovDeadlineShared]++;
          end
          // A window released in the cycle in which L becomes known keeps its arrival
          if (release_valid && int'(release_ctx) == basis) begin
            if (holds_last && cycle == known_cycle[basis]) reference = arrival_cycle[basis][last];
            check_latency(basis, index, cycle - reference);
          end
        end
        if (win_valid[basis] && win_ready[basis]) begin
          watch_decoding[basis] = 1'b1;
          watch_window[basis] = next_window[basis] - 1;
          watch_start[basis] = cycle;
        end
        // Take the DEBUG sample of the released window for the next deadline
        if (release_valid && int'(release_ctx) == basis) begin
          watch_decoding[basis] = 1'b0;
          ahead_debug[basis] = release_debug;
        end
      end
    end
  endtask

  // Clear the expected state of one experiment
  task automatic reset_expected();
    next_window = '{0, 0};
    released = '{0, 0};
    known_cycle = '{-1, -1};
    ahead_debug = '{0, 0};
    watch_window = '{0, 0};
    watch_start = '{0, 0};
    watch_arrivals = '{0, 0};
    watch_decoding = '{0, 0};
    for (int basis = 0; basis < Bases; basis++) begin
      for (int round = 0; round < MaxRounds; round++) begin
        round_failed[basis][round] = 1'b0;
      end
      for (int index = 0; index < MaxWindows; index++) begin
        correction[basis][index] = '0;
        final_taken[basis][index] = 1'b0;
        deadline_seen[basis][index] = 1'b0;
      end
    end
  endtask

  // Run one experiment from RUN to drain and check its windows
  task automatic run_experiment(int unsigned experiment, int unsigned rounds_first);
    // Keep the first three experiments long enough for two later windows
    rounds_total = experiment == 0 ? rounds_first :
        experiment < 3 ? $urandom_range(12, 160) : $urandom_range(1, 160);
    use_readout = $urandom_range(0, 1);
    slow = $urandom_range(0, 1) ? 300 : 10;
    quiet = experiment == 1 || (experiment > 2 && $urandom_range(0, 3) == 0);
    // Direct the first window of the first experiments into a forward
    directed = experiment < 3;
    // Stop a 16-round stream while the window of rounds 8 to 15 waits to be released
    if (release_offset >= 0) begin
      rounds_total = 16;
      use_readout  = 1'b0;
    end

    // Pick the running block count and the grant pattern of the escalation queue
    // The first experiment runs its block alone under a constant grant, the second
    // shares the engine with every other block under a grant that comes rarely.
    // Both follow from the seed without a draw, so the stream of every experiment
    // stays the one of the single-block bench.
    running_blocks = experiment == 0 ? 1 : experiment == 1 ? (BlockW + 1)'(Blocks) :
        (BlockW + 1)'(1 + (seed + experiment) % Blocks);
    esc_mode = experiment < 2 ? experiment * 2 : (seed + experiment) % 3;
    make_config(experiment);
    $display(
        "kao_window_tb: experiment %0d, %0d rounds, %s, %s, engine delay up to %0d, deadline %0d, %0d blocks running, grant mode %0d",
        experiment, rounds_total, use_readout ? "readout" : "stop", quiet ? "quiet" : "dense",
        slow, deadline, running_blocks, esc_mode);
    make_stream();

    // Pulse RUN, then clear the expected state, because the end-of-stream
    // outputs of the previous experiment stay up until RUN
    repeat (2) @(negedge clk_i);
    #2;
    run = 1'b1;
    @(negedge clk_i);
    #2;
    run = 1'b0;
    running = 1'b1;
    reset_expected();

    drive_stream();
    $display("kao_window_tb: experiment %0d stream sent, waiting for drain", experiment);

    begin
      int waited;
      waited = 0;
      while (!drained && waited < 200000) begin
        @(negedge clk_i);
        #2;
        waited++;
      end
      check(drained, "drained");
    end
    repeat (40) @(negedge clk_i);
    #2;

    for (int basis = 0; basis < Bases; basis++) begin
      int windows;
      windows = empty_of[basis] ? 0 : last_of[basis] / 4 + 1;
      check(next_window[basis] == windows, $sformatf(
            "windows of basis %0d: %0d of %0d", basis, next_window[basis], windows));
      check(fifo_level[basis] == '0, $sformatf("FIFO %0d empty at the end", basis));
    end
    check(queue_ctx.size() == 0, "every window released");
    for (int basis = 0; basis < Bases; basis++) begin
      check(esc_expect[basis].size() == 0, $sformatf(
            "%0d escalation records of basis %0d never sent", esc_expect[basis].size(), basis));
    end
    check(!seq_err && !overflow && !halted, "no stream error");
    running = 1'b0;
  endtask

  initial begin
    int unsigned rounds_first;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("experiments=%d", experiments)) experiments = 5;
    if (!$value$plusargs("rounds=%d", rounds_first)) rounds_first = $urandom_range(12, 160);
    $display("kao_window_tb: seed %0d, %0d experiments after one reset", seed, experiments);
    checks = 0;
    errors = 0;
    hits_seen = 0;
    escalations_seen = 0;
    patched_rounds = 0;
    forwards_seen = 0;
    walk_longest = 0;
    flips_single = 0;
    flips_double = 0;
    coverage = '{default: 0};
    release_offset = -1;
    release_waiting = 1'b0;
    cycle = 0;
    syn_tvalid = 1'b0;
    syn_tdata = '0;
    syn_tuser = '0;
    syn_tlast = 1'b0;
    run = 1'b0;
    stop = 1'b0;
    running = 1'b0;
    win_ready = '0;
    syn_rd = 1'b0;
    syn_rd_ctx = 1'b0;
    syn_rd_layer = '0;
    patch_valid = 1'b0;
    patch_ctx = 1'b0;
    patch_col = '0;
    patch_data = '0;
    release_valid = 1'b0;
    release_ctx = 1'b0;
    release_escalate = 1'b0;
    release_header = '0;
    release_debug = 1'b0;
    running_blocks = 1;
    esc_ready = 1'b1;
    esc_mode = 0;
    esc_held_cycles = 0;
    reset_expected();

    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    fork
      take_windows();
      run_engine();
      watch_times();
      inject_flips();
    join_none

    // Run the experiments back to back without a reset
    for (int unsigned experiment = 0; experiment < experiments; experiment++) begin
      run_experiment(experiment, rounds_first);
    end

    // Release the window that holds L in the cycle in which L becomes known and 1 and 2
    // cycles later
    for (int offset = 0; offset < 3; offset++) begin
      release_offset = offset;
      run_experiment(experiments + offset, rounds_first);
    end
    release_offset = -1;

    $display("kao_window_tb: %0d deadline-hit cycles, %0d escalations, %0d patched windows",
             hits_seen, escalations_seen, patched_rounds);
    $display("kao_window_tb: %0d forwards, longest walk %0d cycles", forwards_seen, walk_longest);
    $display("kao_window_tb: %0d cycles of a record held back by the grant", esc_held_cycles);
    $display("kao_window_tb: %0d single and %0d double flips injected", flips_single,
             flips_double);

    // Fail on a case that was never reached
    for (int item = 0; item < CovCount; item++) begin
      $display("kao_window_tb: coverage %s %0d", cov_e'(item), coverage[item]);
      // A single-block build never runs beside another block
      if (Blocks == 1 && item == CovDeadlineShared) continue;
      check(coverage[item] != 0, $sformatf("case %s reached", cov_e'(item)));
    end
    $display("kao_window_tb: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("PASS kao_window_tb");
    else $display("FAIL kao_window_tb");
    $finish;
  end

  // Start the grant model and the record check apart from the stimulus
  // They draw from a generator of their own, so the streams and settings of every
  // experiment stay those of the same seed without the grant.
  initial begin
    @(posedge rst_ni);
    void'($urandom(seed + 1));
    fork
      drive_grant();
      watch_escalation();
    join_none
  end

  // Watchdog, about twenty times the normal run
  initial begin
    longint unsigned limit_ns;
    int unsigned count;
    if (!$value$plusargs("experiments=%d", count)) count = 5;
    limit_ns = 2000 * longint'(count);
    void'($value$plusargs("watchdog_ns=%d", limit_ns));
    repeat (limit_ns) #1ns;
    $display("FAIL kao_window_tb: watchdog after %0d ns", limit_ns);
    $fatal(1, "watchdog");
  end

endmodule
