// Commit unit test

`include "kao_assert.svh"

module kao_commit_tb;
  import kao_pkg::*;

  localparam int unsigned Windows = 400;
  localparam int unsigned StressWindows = 42;
  localparam int unsigned Directed = 3 * 8 + 2 * Cols;

  logic clk;
  logic rst_n;

  logic [Blocks-1:0] run;
  logic debug;
  logic esc_enable;
  geom_t [Bases-1:0] geom;
  cfg_write_t cfg_write;
  logic result_valid;
  win_result_t result;
  logic result_ready;
  logic [Contexts-1:0] record_free;
  logic rd;
  ctx_t rd_ctx;
  logic [ColW-1:0] rd_col;
  logic [WinRounds-1:0][Lanes-1:0] rd_data;
  logic rd_err;
  logic patch_valid;
  ctx_t patch_ctx;
  logic [ColW-1:0] patch_col;
  patch_word_t patch_data;
  logic release_valid;
  ctx_t release_ctx;
  logic release_escalate;
  esc_header_t release_header;
  logic release_debug;
  logic [Blocks-1:0] frm_tvalid;
  logic [Blocks-1:0] frm_tready;
  logic [Blocks-1:0][FrmDataW-1:0] frm_tdata;
  logic [Blocks-1:0][FrmUserW-1:0] frm_tuser;
  logic [Blocks-1:0] frm_tlast;
  logic [Blocks-1:0] idle;
  logic [Blocks-1:0][1:0] sram_access;
  ecc_report_t ecc;

  kao_commit u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .run_i             (run),
      .esc_enable_i      (esc_enable),
      .geom_i            (geom),
      .cfg_write_i       (cfg_write),
      .result_valid_i    (result_valid),
      .result_i          (result),
      .result_ready_o    (result_ready),
      .record_free_o     (record_free),
      .rd_o              (rd),
      .rd_ctx_o          (rd_ctx),
      .rd_col_o          (rd_col),
      .rd_data_i         (rd_data),
      .rd_err_i          (rd_err),
      .patch_valid_o     (patch_valid),
      .patch_ctx_o       (patch_ctx),
      .patch_col_o       (patch_col),
      .patch_data_o      (patch_data),
      .release_valid_o   (release_valid),
      .release_ctx_o     (release_ctx),
      .release_escalate_o(release_escalate),
      .release_header_o  (release_header),
      .release_debug_o   (release_debug),
      .frm_tvalid_o      (frm_tvalid),
      .frm_tready_i      (frm_tready),
      .frm_tdata_o       (frm_tdata),
      .frm_tuser_o       (frm_tuser),
      .frm_tlast_o       (frm_tlast),
      .idle_o            (idle),
      .sram_access_o     (sram_access),
      .ecc_o             (ecc)
  );

  // Layout of a mask word in the table, check bits above the data
  localparam int unsigned ObsSegments = ObsWordW / EccSegmentW;
  localparam int unsigned ObsCheckW = secded_check_width(ObsWordW, EccSegmentW);
  localparam int unsigned ObsRamW = ObsWordW + ObsCheckW;
  localparam int unsigned SegmentCheckW = ObsCheckW / ObsSegments;
  localparam int unsigned ReportLatency = 2;

  // Store errors of one window
  typedef enum int {
    FlipNone,
    FlipSingle,
    FlipDouble
  } flip_e;

  typedef struct {
    bit result_err;
    bit relay_err[Cols];
    flip_e flip;
    int unsigned flip_col;
    logic [ObsRamW-1:0] flip_mask;
  } error_plan_t;

  // Expected traffic
  typedef struct packed {
    logic [FrmUserW-1:0] user;
    logic [FrmDataW-1:0] data;
    logic [FrmDataW-1:0] care;
    logic last;
  } frame_t;

  typedef struct packed {
    int unsigned due;
    ecc_report_t report;
  } report_t;

  typedef struct packed {
    ctx_t ctx;
    logic [ColW-1:0] col;
    patch_word_t data;
  } patch_t;

  typedef struct packed {
    ctx_t ctx;
    logic escalate;
    logic debug;
    esc_header_t header;
  } release_t;

  frame_t frame_queue[Blocks][$];
  patch_t patch_queue[$];
  release_t release_queue[$];
  report_t report_queue[$];
  error_plan_t plan[Contexts];
  error_plan_t next_plan;
  bit flip_held[Contexts];
  int esc_force;
  int unsigned flagged_seen;
  int unsigned correlated_seen;
  int unsigned flagged_final_seen;
  int unsigned flagged_ring_off_seen;
  int unsigned corrected_seen;
  int unsigned reports_seen;
  int unsigned late_flag_checked;
  int unsigned clean_after_checked;
  logic [FrmDataW-1:0] last_status[Contexts];

  // Model state
  logic [ObsW-1:0] obs_mask[Bases][Cols][Lanes];
  logic [WinRounds-1:0][Lanes-1:0] relay_store[Contexts][Cols];
  logic [Contexts-1:0] busy;
  int unsigned lanes_in_code[Bases];
  int unsigned errors;
  int unsigned frames_seen;
  int unsigned patches_seen;
  int unsigned forwards_seen;
  int unsigned releases_seen;
  int unsigned accepted;
  int unsigned table_accesses;
  int unsigned expected_accesses;
  int unsigned block_accesses[Blocks];
  int unsigned block_expected[Blocks];
  int unsigned releases_due[Blocks];
  int unsigned ready_percent;
  bit stall[Blocks];
  bit gating_watch;
  ctx_t gated_ctx;
  int unsigned gated_reads;
  int unsigned block_windows;
  int unsigned seed;
  longint unsigned cycle;
  longint unsigned accept_cycle[Contexts];
  longint unsigned offer_cycle;
  bit offered;
  bit free_at_offer;
  bit measure_wait;
  int unsigned outstanding[Contexts];
  int unsigned longest_wait;
  int unsigned waits_seen;
  int unsigned other_waits;
  int unsigned debug_windows;
  longint unsigned first_due;
  ctx_t first_ctx;
  int unsigned first_checked;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Report a mismatch
  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("FAIL kao_commit_tb at %0t: %s", $time, what);
    end
  endtask

  // Relay read port model, random data when no read was made
  always @(posedge clk) begin
    if (rd) begin
      rd_data <= relay_store[rd_ctx][rd_col];
      rd_err  <= plan[rd_ctx].relay_err[rd_col];
    end else begin
      for (int unsigned round = 0; round < WinRounds; round++) begin
        rd_data[round] <= {$urandom, $urandom};
      end
      rd_err <= 1'($urandom);
    end
  end


  // Build the expected frames, patches and release of an accepted window
  task automatic expect_window(win_result_t window, logic debug_mode, logic esc_mode,
                               error_plan_t errors_planned);
    int unsigned committed;
    logic escalate;
    logic store_err;
    bit masks_unknown;
    win_flags_t flags;
    frame_t frame;
    patch_t patch;
    release_t release_entry;
    bit forward;
    int unsigned block;
    int unsigned basis;

    block = int'(ctx_block(window.ctx));
    basis = int'(ctx_basis(window.ctx));
    committed = int'(window.window.rounds);
    if (committed > CommitRounds) begin
      committed = CommitRounds;
    end

    // A flagged window is unconverged, never converged, and escalated with the ring on
    store_err = window.store_err || errors_planned.flip == FlipDouble;
    for (int unsigned col = 0; col < Cols; col++) begin
      if (errors_planned.relay_err[col]) store_err = 1'b1;
    end
    masks_unknown = errors_planned.flip == FlipDouble;
    flags = window.flags;
    if (store_err) begin
      flags.converged = 1'b0;
      flags.unconverged = 1'b1;
      flagged_seen++;
      if (window.window.final_window) flagged_final_seen++;
      if (!esc_mode) flagged_ring_off_seen++;
    end
    escalate = flags.unconverged & esc_mode;
    flags.escalated = escalate;

    frame.user = {FrameStatus, 1'(basis)};
    frame.data = {flags, window.legs, window.iterations, store_err, window.correlated,
                  window.window.index[9:0]};
    if (window.correlated) correlated_seen++;
    frame.care = '1;
    frame.last = 1'b0;
    frame_queue[block].push_back(frame);
    outstanding[window.ctx] += 1 + committed * (debug_mode ? 25 : 1);
    if (debug_mode) debug_windows++;

    for (int unsigned round = 0; round < committed; round++) begin
      logic [ObsW-1:0] update;
      update = '0;
      for (int unsigned col = 0; col < Cols; col++) begin
        for (int unsigned lane = 0; lane < lanes_in_code[basis]; lane++) begin
          if (relay_store[window.ctx][col][round][lane]) begin
            update ^= obs_mask[basis][col][lane];
          end
        end
      end
      frame.user = {FrameRound, 1'(basis)};
      frame.data = {window.window.first_round + 16'(round), update};
      frame.care = masks_unknown ? 32'hFFFF_0000 : '1;
      frame.last = !debug_mode && round == committed - 1;
      frame_queue[block].push_back(frame);
      if (debug_mode) begin
        for (int unsigned beat = 0; beat < 24; beat++) begin
          frame.user = {FrameCorrection, 1'(basis)};
          frame.care = '1;
          for (int unsigned position = 0; position < 32; position++) begin
            int unsigned fault = beat * 32 + position;
            frame.data[position] = relay_store[window.ctx][fault/64][round][fault%64];
          end
          frame.last = beat == 23 && round == committed - 1;
          frame_queue[block].push_back(frame);
        end
      end
    end

    // Send round 3 and both round sums, the window side picks them at release
    // The window forwards when its final flags say unconverged and not final.
    forward = flags.unconverged && !flags.final_window;
    if (forward) forwards_seen++;
    for (int unsigned col = 0; col < Cols; col++) begin
      patch.ctx  = window.ctx;
      patch.col  = ColW'(col);
      patch.data = '0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        patch.data.boundary[lane] = relay_store[window.ctx][col][CommitRounds-1][lane];
        for (int unsigned round = 0; round < CommitRounds; round++) begin
          patch.data.full[lane] ^= relay_store[window.ctx][col][round][lane];
          if (round > 0) patch.data.late[lane] ^= relay_store[window.ctx][col][round][lane];
        end
      end
      patch_queue.push_back(patch);
    end

    release_entry.ctx = window.ctx;
    release_entry.escalate = escalate;
    release_entry.debug = debug_mode;
    release_entry.header = '0;
    release_entry.header.store_err = store_err;
    release_entry.header.correlated = window.correlated;
    release_entry.header.flags = flags;
    release_entry.header.block = BlockFieldW'(block);
    release_entry.header.basis = 1'(basis);
    release_entry.header.iterations = window.iterations;
    release_entry.header.legs = window.legs;
    release_entry.header.rounds = window.window.rounds;
    release_entry.header.first_round = window.window.first_round;
    release_entry.header.window = window.window.index;
    release_queue.push_back(release_entry);
    releases_due[block]++;
    block_expected[block] += Cols;
  endtask

  // Watch every handshake on the rising edge
  initial begin
    forever begin
      @(posedge clk);
      cycle++;
      if (rst_n) begin
        // Check idle and the slot flags before this cycle's handshakes are counted
        for (int unsigned block = 0; block < Blocks; block++) begin
          if (idle[block] && (frame_queue[block].size() != 0 || releases_due[block] != 0)) begin
            fail($sformatf("block %0d idle with %0d frame beats and %0d releases outstanding",
                           block, frame_queue[block].size(), releases_due[block]));
          end
        end
        for (int unsigned ctx = 0; ctx < Contexts; ctx++) begin
          // The sequencer may hold one beat and the FIFO 16 once the slot is free
          if (record_free[ctx] && outstanding[ctx] > 17) begin
            fail($sformatf("slot %0d free with %0d of its beats still to come", ctx,
                           outstanding[ctx]));
          end
        end
        // A window accepted while its block is idle shows its status beat 18 cycles later
        if (first_due != 0) begin
          int unsigned block;
          block = int'(ctx_block(first_ctx));
          if (cycle < first_due && frm_tvalid[block]) begin
            fail("frame beat before the first beat of a window accepted while idle");
          end else if (cycle == first_due) begin
            if (!frm_tvalid[block] || frm_tuser[block] !== {FrameStatus, ctx_basis(first_ctx)})
            begin
              fail("no status beat 18 cycles after an accept while idle");
            end
            first_checked++;
            first_due = 0;
          end
        end

        // Count reads made for a window whose slot is not free
        if (gating_watch && rd && rd_ctx == gated_ctx) begin
          gated_reads++;
        end

        // Expect one report for each mask read that meets a flipped word
        if (rd && plan[rd_ctx].flip != FlipNone && plan[rd_ctx].flip_col == int'(rd_col)) begin
          report_t entry;
          entry.due = int'(cycle) + ReportLatency;
          entry.report = '0;
          entry.report.corrected = EccCountW'(plan[rd_ctx].flip == FlipSingle);
          entry.report.uncorrectable = EccCountW'(plan[rd_ctx].flip == FlipDouble);
          entry.report.store = StoreObs;
          entry.report.ctx = CtxFieldW'(rd_ctx);
          entry.report.addr = EccAddrW'(int'(ctx_basis(rd_ctx)) * Cols + rd_col);
          report_queue.push_back(entry);
        end

        if (result_valid && !offered) begin
          offered = 1'b1;
          offer_cycle = cycle;
          free_at_offer = record_free[result.ctx];
        end

        if (result_valid && result_ready) begin
          int unsigned wait_cycles;
          wait_cycles = int'(cycle - offer_cycle);
          accepted++;
          offered = 1'b0;
          if (!record_free[result.ctx]) begin
            fail($sformatf("ctx %0d accepted while its slot was busy", result.ctx));
          end
          // A free slot waits only for the read and hold of another context's window
          if (free_at_offer && wait_cycles > 14 + CommitRounds) begin
            fail($sformatf("ctx %0d waited %0d cycles with its slot free", result.ctx,
                           wait_cycles));
          end
          if (free_at_offer && wait_cycles > 0) other_waits++;
          if (measure_wait) begin
            if (wait_cycles > longest_wait) longest_wait = wait_cycles;
            if (!free_at_offer) waits_seen++;
          end
          accept_cycle[result.ctx] = cycle;
          if (idle[ctx_block(result.ctx)] && first_due == 0) begin
            first_due = cycle + 18;
            first_ctx = result.ctx;
          end
          plan[result.ctx] = next_plan;
          expect_window(result, result.debug, esc_enable, next_plan);
        end

        if (patch_valid) begin
          patch_t patch;
          patches_seen++;
          if (patch_queue.size() == 0) begin
            fail("patch beat with none expected");
          end else begin
            patch = patch_queue.pop_front();
            if ({patch_ctx, patch_col, patch_data} !== {patch.ctx, patch.col, patch.data}) begin
              fail($sformatf(
                   "patch ctx %0d col %0d words %h, expected ctx %0d col %0d words %h",
                   patch_ctx,
                   patch_col,
                   patch_data,
                   patch.ctx,
                   patch.col,
                   patch.data
                   ));
            end
          end
        end

        if (release_valid) begin
          release_t release_entry;
          releases_seen++;
          if (release_queue.size() == 0) begin
            fail("release with none expected");
          end else begin
            release_entry = release_queue.pop_front();
            releases_due[ctx_block(release_entry.ctx)]--;
            if (patch_queue.size() != 0) begin
              fail("release before the last patch beat");
            end
            if (release_ctx !== release_entry.ctx || release_escalate !== release_entry.escalate ||
                  release_debug !== release_entry.debug || release_header !== release_entry.header) begin
              fail($sformatf(
                   "release %h/%0d/%0d/%0d expected %h/%0d/%0d/%0d",
                   release_header,
                   release_ctx,
                   release_escalate,
                   release_debug,
                   release_entry.header,
                   release_entry.ctx,
                   release_entry.escalate,
                   release_entry.debug
                   ));
            end
            busy[release_entry.ctx] = 1'b0;
            if (cycle - accept_cycle[release_ctx] != 15) begin
              fail($sformatf("release %0d cycles after the accept, expected 15",
                             cycle - accept_cycle[release_ctx]));
            end
          end
        end

        for (int unsigned block = 0; block < Blocks; block++) begin
          if (frm_tvalid[block] && frm_tready[block]) begin
            frame_t frame;
            frames_seen++;
            if (stall[block]) begin
              fail($sformatf("block %0d frame beat taken while its consumer stalls", block));
            end
            if (frame_queue[block].size() == 0) begin
              fail($sformatf("block %0d frame beat %h with none expected", block,
                             frm_tdata[block]));
            end else begin
              frame = frame_queue[block].pop_front();
              outstanding[block_ctx(block_t'(block), basis_e'(frame.user[0]))]--;
              if (frm_tuser[block][2:1] == FrameStatus) begin
                last_status[block_ctx(block_t'(block), basis_e'(frm_tuser[block][0]))] =
                    frm_tdata[block];
              end
              if ({frm_tdata[block] & frame.care, frm_tuser[block], frm_tlast[block]} !==
                  {frame.data & frame.care, frame.user, frame.last}) begin
                fail($sformatf(
                     "block %0d frame %h user %0d last %0d, expected %h user %0d last %0d",
                     block,
                     frm_tdata[block],
                     frm_tuser[block],
                     frm_tlast[block],
                     frame.data,
                     frame.user,
                     frame.last
                     ));
              end
            end
          end
        end

        // Compare the read checks with the expected reports, zero in every other cycle
        if (report_queue.size() != 0 && report_queue[0].due == int'(cycle)) begin
          report_t entry;
          entry = report_queue.pop_front();
          reports_seen++;
          if (entry.report.corrected != '0) corrected_seen++;
          if (ecc !== entry.report) begin
            fail($sformatf("read check %h, expected %h", ecc, entry.report));
          end
        end else if (ecc !== '0) begin
          fail($sformatf("read check %h with no failing read", ecc));
        end

        for (int unsigned block = 0; block < Blocks; block++) begin
          table_accesses += int'(sram_access[block]);
          block_accesses[block] += int'(sram_access[block]);
        end
      end
    end
  end

  // Random consumer and mode inputs
  always @(negedge clk) begin
    for (int unsigned block = 0; block < Blocks; block++) begin
      frm_tready[block] <= ($urandom % 100) < ready_percent && !stall[block];
    end
    debug      <= 1'($urandom_range(0, 1));
    esc_enable <= esc_force < 0 ? 1'($urandom_range(0, 1)) : 1'(esc_force);
  end

  // Load the observable table, with other tables interleaved
  task automatic load_tables();
    for (int unsigned basis = 0; basis < Bases; basis++) begin
      for (int unsigned col = 0; col < Cols; col++) begin
        for (int unsigned word = 0; word < ObsWordsPerCol; word++) begin
          logic [ImageWordW-1:0] data;
          data = {$urandom, $urandom};
          for (int unsigned quarter = 0; quarter < 4; quarter++) begin
            obs_mask[basis][col][word*4+quarter] = data[quarter*16+:16];
          end
          @(negedge clk);
          cfg_write = '0;
          cfg_write.valid = 1'b1;
          cfg_write.table_id = TableObs;
          cfg_write.basis = basis_e'(basis);
          cfg_write.col = ColW'(col);
          cfg_write.word = 4'(word);
          cfg_write.data = data;
          if ($urandom_range(0, 3) == 0) begin
            @(negedge clk);
            cfg_write.table_id = TablePrior;
            cfg_write.word = 4'($urandom_range(0, 7));
            cfg_write.data = {$urandom, $urandom};
          end
        end
      end
    end
    @(negedge clk);
    cfg_write = '0;
    expected_accesses += Bases * Cols;
    block_expected[0] += Bases * Cols;
  endtask

  // Tell whether every block is idle with nothing expected
  function automatic bit all_drained();
    for (int unsigned block = 0; block < Blocks; block++) begin
      if (!idle[block] || frame_queue[block].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Wait until every expected beat has left
  task automatic wait_drained();
    for (int unsigned count = 0; count < 20000 && !all_drained(); count++) begin
      @(negedge clk);
    end
    repeat (5) @(negedge clk);
  endtask

  // Draw the store errors of one window
  // Mode -1 draws one at random. Modes 0 to 5 are no error, the result's flag, a
  // relay error in one column, a single flip, a double flip and a double flip in
  // the last column's mask word.
  function automatic error_plan_t draw_errors(int mode);
    error_plan_t drawn;
    int unsigned segment;
    int unsigned first;
    int unsigned second;
    if (mode < 0) begin
      int unsigned draw = $urandom_range(0, 99);
      mode = draw < 70 ? 0 : draw < 75 ? 1 : draw < 80 ? 2 : draw < 90 ? 3 : 4;
    end
    drawn.result_err = mode == 1;
    drawn.relay_err = '{default: 1'b0};
    drawn.flip = FlipNone;
    drawn.flip_col = $urandom_range(0, Cols - 1);
    drawn.flip_mask = '0;
    case (mode)
      2: drawn.relay_err[$urandom_range(0, Cols - 1)] = 1'b1;
      3: begin
        drawn.flip = FlipSingle;
        drawn.flip_mask[$urandom_range(0, ObsRamW - 1)] = 1'b1;
      end
      4, 5: begin
        // Two bits of one segment, data or check bits
        drawn.flip = FlipDouble;
        if (mode == 5) drawn.flip_col = Cols - 1;
        segment = $urandom_range(0, ObsSegments - 1);
        first = $urandom_range(0, EccSegmentW + SegmentCheckW - 1);
        do begin
          second = $urandom_range(0, EccSegmentW + SegmentCheckW - 1);
        end while (second == first);
        for (int unsigned pick = 0; pick < 2; pick++) begin
          int unsigned position = pick == 0 ? first : second;
          if (position < EccSegmentW) begin
            drawn.flip_mask[segment*EccSegmentW+position] = 1'b1;
          end else begin
            drawn.flip_mask[ObsWordW+segment*SegmentCheckW+position-EccSegmentW] = 1'b1;
          end
        end
      end
      default: ;
    endcase
    return drawn;
  endfunction

  // Offer one window result and wait for its acceptance
  // With wait_free set the offer waits for a free slot, as the scheduler does.
  task automatic offer_window(int unsigned number, int force_ctx = -1, bit stress = 1'b0,
                              int error_mode = -1, int force_final = -1, bit wait_free = 1'b0);
    automatic ctx_t ctx = force_ctx < 0 ? ctx_t'($urandom_range(0, 1)) : ctx_t'(force_ctx);
    automatic int unsigned basis = int'(ctx_basis(ctx));
    win_result_t window;
    error_plan_t errors_planned;

    while (busy[ctx] || (wait_free && !record_free[ctx])) begin
      @(negedge clk);
    end

    // Undo the flip of the context's last window, then place this window's flip
    if (flip_held[ctx]) begin
      u_dut.u_obs_table.flip(basis * Cols + plan[ctx].flip_col, plan[ctx].flip_mask);
      flip_held[ctx] = 1'b0;
    end
    errors_planned = draw_errors(stress ? 0 : error_mode);
    if (errors_planned.flip != FlipNone) begin
      u_dut.u_obs_table.flip(basis * Cols + errors_planned.flip_col, errors_planned.flip_mask);
      flip_held[ctx] = 1'b1;
    end
    next_plan = errors_planned;

    // Committed hard decision of the window, lanes outside the code zero
    for (int unsigned col = 0; col < Cols; col++) begin
      for (int unsigned round = 0; round < WinRounds; round++) begin
        logic [Lanes-1:0] bits;
        bits = {$urandom, $urandom};
        if ($urandom_range(0, 2) == 0) begin
          bits = bits & {$urandom, $urandom} & {$urandom, $urandom};
        end
        relay_store[ctx][col][round] = bits & geom[basis].lane_mask;
      end
    end

    window = '0;
    window.ctx = ctx;
    window.window.index = WindowW'({$urandom} + number);
    window.window.first_round = 16'($urandom);
    window.window.rounds = (WinRoundW + 1)'($urandom_range(stress ? CommitRounds : 1, WinRounds));
    window.window.final_window = force_final < 0 ? 1'($urandom_range(0, 1)) : 1'(force_final);
    window.iterations = IterW'($urandom);
    window.legs = LegW'($urandom);
    window.flags = win_flags_t'($urandom);
    window.flags.escalated = 1'b0;
    window.flags.final_window = window.window.final_window;
    window.debug = stress ? 1'b1 : debug;
    window.store_err = errors_planned.result_err;

    // Give a phase-2 decision the flags that its commit brings
    window.correlated = $urandom_range(0, 3) == 0;
    if (window.correlated) begin
      window.flags.converged = 1'b1;
      window.flags.unconverged = 1'b0;
      window.flags.skipped = 1'b0;
      window.flags.watermark_cut = 1'b0;
      window.flags.deadline_cut = 1'b0;
    end
    busy[ctx] = 1'b1;

    @(negedge clk);
    result_valid = 1'b1;
    result = window;
    @(posedge clk);
    while (!result_ready) begin
      @(posedge clk);
    end
    @(negedge clk);
    result_valid = 1'b0;
    result = win_result_t'({$urandom, $urandom, $urandom});
  endtask

  // Count the frame beats still expected
  function automatic int unsigned frames_left();
    int unsigned total = 0;
    for (int unsigned block = 0; block < Blocks; block++) begin
      total += frame_queue[block].size();
    end
    return total;
  endfunction

  // Offer a window of one of the given blocks, no mask flips
  task automatic offer_block_window(logic [Blocks-1:0] blocks, bit allow_debug);
    int unsigned block;
    int unsigned ctx;
    do begin
      block = $urandom_range(0, Blocks - 1);
    end while (!blocks[block]);
    ctx = int'(block_ctx(block_t'(block), basis_e'($urandom_range(0, 1))));
    offer_window(Windows + StressWindows + Directed + block_windows, int'(ctx),
                 allow_debug && block == 0, $urandom_range(0, 2), -1, 1'b1);
    block_windows++;
  endtask

  // Cases with several blocks
  task automatic blocks_cases();
    int unsigned accepted_before;
    logic [Blocks-1:0] others;

    // Stall block 1 with both slots full, then stream the other blocks
    // Block 0 runs in debug mode, so its records are the longest.
    $display("kao_commit_tb: block 1 stalled while the other blocks stream");
    ready_percent = 100;
    stall[1] = 1'b1;
    offer_window(Windows + StressWindows + Directed + block_windows,
                 int'(block_ctx(block_t'(1), BasisX)), 1'b1, 0, 0, 1'b1);
    block_windows++;
    offer_window(Windows + StressWindows + Directed + block_windows,
                 int'(block_ctx(block_t'(1), BasisZ)), 1'b1, 0, 0, 1'b1);
    block_windows++;
    others = '1;
    others[1] = 1'b0;
    for (int unsigned number = 0; number < 60; number++) begin
      offer_block_window(others, 1'b1);
    end
    for (int unsigned count = 0; count < 20000; count++) begin
      bit done = 1'b1;
      for (int unsigned block = 0; block < Blocks; block++) begin
        if (block != 1 && (!idle[block] || frame_queue[block].size() != 0)) done = 1'b0;
      end
      if (done) break;
      @(negedge clk);
    end
    repeat (5) @(negedge clk);
    for (int unsigned block = 0; block < Blocks; block++) begin
      if (block != 1 && (!idle[block] || frame_queue[block].size() != 0)) begin
        fail($sformatf("block %0d not drained while block 1 stalls, %0d beats left", block,
                       frame_queue[block].size()));
      end
    end
    if (idle[1] || frame_queue[1].size() == 0 || record_free[2] || record_free[3]) begin
      fail("block 1 shows no stalled records");
    end
    $display("kao_commit_tb: blocks 0, 2 and 3 drained with block 1 holding %0d beats",
             frame_queue[1].size());

    // Present a block 1 window while its slot is busy
    // It must not be accepted nor read until the stall ends and the slot drains.
    $display("kao_commit_tb: window offered to a busy slot");
    accepted_before = accepted;
    gated_ctx = block_ctx(block_t'(1), BasisX);
    gated_reads = 0;
    gating_watch = 1'b1;
    fork
      begin
        offer_window(Windows + StressWindows + Directed + block_windows, int'(gated_ctx), 1'b0,
                     0, 0, 1'b0);
        block_windows++;
      end
      begin
        repeat (300) @(negedge clk);
        if (accepted != accepted_before || gated_reads != 0 || result_ready) begin
          fail($sformatf("busy slot: %0d accepts and %0d reads while the consumer stalls",
                         accepted - accepted_before, gated_reads));
        end
        stall[1] = 1'b0;
      end
    join
    wait_drained();
    gating_watch = 1'b0;
    if (gated_reads != Cols) begin
      fail($sformatf("%0d reads for the gated window, expected %0d", gated_reads, Cols));
    end

    // Offer windows of every block to consumers of random speed
    $display("kao_commit_tb: random windows of %0d blocks", Blocks);
    ready_percent = 40;
    for (int unsigned number = 0; number < 200; number++) begin
      repeat ($urandom_range(0, 2)) @(negedge clk);
      offer_block_window('1, 1'b1);
    end
    ready_percent = 100;
    wait_drained();
    $display("kao_commit_tb: %0d windows of several blocks, %0d errors", block_windows, errors);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    frames_seen = 0;
    patches_seen = 0;
    forwards_seen = 0;
    releases_seen = 0;
    accepted = 0;
    table_accesses = 0;
    expected_accesses = 0;
    ready_percent = 100;
    stall = '{default: 1'b0};
    gating_watch = 1'b0;
    gated_ctx = '0;
    gated_reads = 0;
    block_windows = 0;
    block_accesses = '{default: 0};
    block_expected = '{default: 0};
    releases_due = '{default: 0};
    busy = '0;
    cycle = 0;
    offered = 1'b0;
    measure_wait = 1'b0;
    longest_wait = 0;
    waits_seen = 0;
    other_waits = 0;
    debug_windows = 0;
    first_due = 0;
    first_checked = 0;
    esc_force = -1;
    flagged_seen = 0;
    correlated_seen = 0;
    flagged_final_seen = 0;
    flagged_ring_off_seen = 0;
    corrected_seen = 0;
    reports_seen = 0;
    late_flag_checked = 0;
    clean_after_checked = 0;
    flip_held = '{default: 1'b0};
    last_status = '{default: '0};
    for (int unsigned ctx = 0; ctx < Contexts; ctx++) begin
      plan[ctx] = draw_errors(0);
    end
    next_plan = plan[0];
    outstanding = '{default: 0};
    accept_cycle = '{default: 0};
    rst_n = 1'b0;
    run = '0;
    cfg_write = '0;
    result_valid = 1'b0;
    result = '0;

    // Random code sizes per basis
    geom = '0;
    for (int unsigned basis = 0; basis < Bases; basis++) begin
      lanes_in_code[basis] = basis == 0 ? Lanes : $urandom_range(1, Lanes);
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        geom[basis].lane_mask[lane] = lane < lanes_in_code[basis];
      end
    end
    $display("kao_commit_tb: seed %0d, Z = %0d and %0d, %0d windows", seed, lanes_in_code[0],
             lanes_in_code[1], Windows);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    if (idle != '1) begin
      fail("not idle after reset");
    end

    // Load, then start a run
    load_tables();
    run = '1;
    @(negedge clk);
    run = '0;
    $display("kao_commit_tb: tables loaded");

    // Offer windows under changing back-pressure
    for (int unsigned number = 0; number < Windows; number++) begin
      case ((number / 50) % 4)
        0: ready_percent = 100;
        1: ready_percent = 50;
        2: ready_percent = 5;
        default: ready_percent = 80;
      endcase
      repeat ($urandom_range(0, 4)) @(negedge clk);
      offer_window(number);
      if (number % 100 == 99) begin
        $display("kao_commit_tb: %0d windows offered, %0d frame beats checked, %0d errors",
                 number + 1, frames_seen, errors);
      end
    end

    // Drain
    ready_percent = 60;
    wait_drained();
    $display("kao_commit_tb: %0d flagged windows, %0d corrected mask reads in the random run",
             flagged_seen, corrected_seen);

    // Flag the window whose last mask word fails, not the next one of its basis
    // The ring is off, so only status bit 11 shows the error.
    $display("kao_commit_tb: late mask errors with the escalation ring off");
    ready_percent = 100;
    esc_force = 0;
    for (int unsigned trial = 0; trial < 8; trial++) begin
      ctx_t ctx;
      ctx = ctx_t'(trial % 2);
      offer_window(Windows + StressWindows + 3 * trial, int'(ctx), 1'b0, 5, 0);
      wait_drained();
      if (!last_status[ctx][11] || !last_status[ctx][26] || last_status[ctx][25] ||
          last_status[ctx][31]) begin
        fail($sformatf("status %h of a window with a late mask error", last_status[ctx]));
      end
      late_flag_checked++;
      offer_window(Windows + StressWindows + 3 * trial + 1, int'(ctx), 1'b0, 0, 0);
      wait_drained();
      if (last_status[ctx][11]) begin
        fail($sformatf("status %h of the clean window after a late mask error",
                       last_status[ctx]));
      end
      clean_after_checked++;

      // Flag a final window through a relay error, which then walks no forward
      offer_window(Windows + StressWindows + 3 * trial + 2, int'(ctx), 1'b0, 2, 1);
      wait_drained();
    end
    esc_force = -1;

    // Correct a single flip in every column's mask word
    $display("kao_commit_tb: single flips in mask words");
    for (int unsigned trial = 0; trial < 2 * Cols; trial++) begin
      offer_window(Windows + StressWindows + 24 + trial, int'(trial % 2), 1'b0, 3);
    end
    wait_drained();
    for (int unsigned ctx = 0; ctx < Contexts; ctx++) begin
      if (flip_held[ctx]) begin
        u_dut.u_obs_table.flip(int'(ctx_basis(ctx_t'(ctx))) * Cols + plan[ctx].flip_col,
                               plan[ctx].flip_mask);
        flip_held[ctx] = 1'b0;
      end
    end
    repeat (5) @(negedge clk);

    // Offer debug windows back to back to an always-ready consumer
    // From idle, a window of the other basis goes first, then two windows of one basis, so
    // the second of these waits for a record that sits behind the other basis's record.
    $display("kao_commit_tb: back-to-back debug windows");
    ready_percent = 100;
    measure_wait = 1'b1;
    for (int unsigned number = 0; number < StressWindows; number++) begin
      if (number % 3 == 0) begin
        for (int unsigned count = 0; count < 2000 && !idle[0]; count++) begin
          @(negedge clk);
        end
      end
      offer_window(Windows + number, number % 3 == 0 ? int'(number / 3 % 2) :
                   int'(number / 3 % 2 == 0), 1'b1);
    end
    wait_drained();
    measure_wait = 1'b0;
    repeat (5) @(negedge clk);
    $display("kao_commit_tb: longest wait at accept %0d cycles, %0d waits for a slot",
             longest_wait, waits_seen);
    if (longest_wait > RecordAllowance) begin
      fail($sformatf("wait of %0d cycles above the record allowance of %0d", longest_wait,
                     RecordAllowance));
    end
    if (waits_seen == 0) begin
      fail("no window waited for its slot");
    end

    // Run the cases of several blocks
    if (Blocks > 1) begin
      blocks_cases();
    end

    expected_accesses += accepted * Cols;
    if (first_checked == 0) begin
      fail("no window was accepted while the commit was idle");
    end
    if (other_waits == 0) begin
      fail("no window waited for the read of the other basis");
    end
    if (debug_windows == 0 || debug_windows == accepted) begin
      fail($sformatf("%0d of %0d windows in debug mode, both kinds are needed", debug_windows,
                     accepted));
    end
    if (idle != '1) begin
      fail("not idle after draining");
    end
    if (frames_left() != 0 || patch_queue.size() != 0 || release_queue.size() != 0) begin
      fail($sformatf(
           "left over: %0d frames, %0d patches, %0d releases",
           frames_left(),
           patch_queue.size(),
           release_queue.size()
           ));
    end
    if (table_accesses != expected_accesses) begin
      fail($sformatf("%0d table accesses, expected %0d", table_accesses, expected_accesses));
    end
    for (int unsigned block = 0; block < Blocks; block++) begin
      if (block_accesses[block] != block_expected[block]) begin
        fail($sformatf("%0d table accesses for block %0d, expected %0d", block_accesses[block],
                       block, block_expected[block]));
      end
    end
    if (accepted != Windows + StressWindows + Directed + block_windows ||
        releases_seen != Windows + StressWindows + Directed + block_windows ||
        patches_seen != (Windows + StressWindows + Directed + block_windows) * Cols) begin
      fail($sformatf(
           "%0d accepted, %0d released, %0d patch beats", accepted, releases_seen, patches_seen));
    end
    if (frames_seen < Windows * 2) begin
      fail($sformatf("only %0d frame beats", frames_seen));
    end
    if (flagged_seen == 0 || flagged_final_seen == 0 || flagged_ring_off_seen == 0) begin
      fail($sformatf("%0d flagged windows, %0d final and %0d with the ring off", flagged_seen,
                     flagged_final_seen, flagged_ring_off_seen));
    end
    if (late_flag_checked != 8 || clean_after_checked != 8) begin
      fail("late mask error cases not all checked");
    end
    if (corrected_seen < 2 * Cols || report_queue.size() != 0) begin
      fail($sformatf("%0d corrected reads reported, %0d reports left", corrected_seen,
                     report_queue.size()));
    end
    if (correlated_seen == 0 || correlated_seen == Windows) begin
      fail($sformatf("%0d of %0d windows correlated, both kinds are needed", correlated_seen,
                     Windows));
    end
    if (forwards_seen == 0 || forwards_seen == Windows) begin
      fail($sformatf("%0d of %0d windows forwarded, both kinds are needed", forwards_seen, Windows
           ));
    end

    if (errors != 0) begin
      $display("FAIL kao_commit_tb: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS kao_commit_tb: %0d windows (%0d forwarding, %0d flagged), %0d frame beats, %0d patch beats, %0d read checks",
             accepted, forwards_seen, flagged_seen, frames_seen, patches_seen, reports_seen);
    $finish;
  end

  // Relay reads only for a window that is still open
  `KAO_ASSERT_CLK(ReadOpenWindow, rd |-> busy[rd_ctx], clk, rst_n)

  // Watchdog, about twenty times the normal run
  initial begin
    longint unsigned limit_ns = 20000;
    void'($value$plusargs("watchdog_ns=%d", limit_ns));
    repeat (limit_ns) #1ns;
    $display("FAIL kao_commit_tb: watchdog after %0d ns", limit_ns);
    $fatal(1, "watchdog");
  end

endmodule
