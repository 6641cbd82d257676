// Commit unit test

`include "kao_assert.svh"

module kao_commit_tb;
  import kao_pkg::*;

  localparam int unsigned Windows = 400;
  localparam int unsigned StressWindows = 42;
  localparam int unsigned Directed = 3 * 8 + 2 * Cols;

  logic clk;
  logic rst_n;

  logic run;
  logic debug;
  logic esc_enable;
  geom_t [Bases-1:0] geom;
  cfg_write_t cfg_write;
  logic result_valid;
  win_result_t result;
  logic result_ready;
  logic [Contexts-1:0] record_free;
  logic rd;
  logic rd_ctx;
  logic [ColW-1:0] rd_col;
  logic [WinRounds-1:0][Lanes-1:0] rd_data;
  logic rd_err;
  logic patch_valid;
  logic patch_ctx;
  logic [ColW-1:0] patch_col;
  patch_word_t patch_data;
  logic release_valid;
  logic release_ctx;
  logic release_escalate;
  esc_header_t release_header;
  logic release_debug;
  logic frm_tvalid;
  logic frm_tready;
  logic [FrmDataW-1:0] frm_tdata;
  logic [FrmUserW-1:0] frm_tuser;
  logic frm_tlast;
  logic idle;
  logic [1:0] sram_access;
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
    logic ctx;
    logic [ColW-1:0] col;
    patch_word_t data;
  } patch_t;

  typedef struct packed {
    logic ctx;
    logic escalate;
    logic debug;
    esc_header_t header;
  } release_t;

  frame_t frame_queue[$];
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
  int unsigned ready_percent;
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
  logic first_ctx;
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

    frame.user = {FrameStatus, window.ctx};
    frame.data = {flags, window.legs, window.iterations, store_err, window.correlated,
                  window.window.index[9:0]};
    if (window.correlated) correlated_seen++;
    frame.care = '1;
    frame.last = 1'b0;
    frame_queue.push_back(frame);
    outstanding[window.ctx] += 1 + committed * (debug_mode ? 25 : 1);
    if (debug_mode) debug_windows++;

    for (int unsigned round = 0; round < committed; round++) begin
      logic [ObsW-1:0] update;
      update = '0;
      for (int unsigned col = 0; col < Cols; col++) begin
        for (int unsigned lane = 0; lane < lanes_in_code[window.ctx]; lane++) begin
          if (relay_store[window.ctx][col][round][lane]) begin
            update ^= obs_mask[window.ctx][col][lane];
          end
        end
      end
      frame.user = {FrameRound, window.ctx};
      frame.data = {window.window.first_round + 16'(round), update};
      frame.care = masks_unknown ? 32'hFFFF_0000 : '1;
      frame.last = !debug_mode && round == committed - 1;
      frame_queue.push_back(frame);
      if (debug_mode) begin
        for (int unsigned beat = 0; beat < 24; beat++) begin
          frame.user = {FrameCorrection, window.ctx};
          frame.care = '1;
          for (int unsigned position = 0; position < 32; position++) begin
            int unsigned fault = beat * 32 + position;
            frame.data[position] = relay_store[window.ctx][fault/64][round][fault%64];
          end
          frame.last = beat == 23 && round == committed - 1;
          frame_queue.push_back(frame);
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
    release_entry.header.basis = window.ctx;
    release_entry.header.iterations = window.iterations;
    release_entry.header.legs = window.legs;
    release_entry.header.rounds = window.window.rounds;
    release_entry.header.first_round = window.window.first_round;
    release_entry.header.window = window.window.index;
    release_queue.push_back(release_entry);
  endtask

  // Watch every handshake on the rising edge
  initial begin
    forever begin
      @(posedge clk);
      cycle++;
      if (rst_n) begin
        // Check idle and the slot flags before this cycle's handshakes are counted
        if (idle && (frame_queue.size() != 0 || release_queue.size() != 0)) begin
          fail($sformatf("idle with %0d frame beats and %0d releases outstanding",
                         frame_queue.size(), release_queue.size()));
        end
        for (int unsigned ctx = 0; ctx < Contexts; ctx++) begin
          // The sequencer may hold one beat and the FIFO 16 once the slot is free
          if (record_free[ctx] && outstanding[ctx] > 17) begin
            fail($sformatf("slot %0d free with %0d of its beats still to come", ctx,
                           outstanding[ctx]));
          end
        end
        // A window accepted while the commit is idle shows its status beat 18 cycles later
        if (first_due != 0) begin
          if (cycle < first_due && frm_tvalid) begin
            fail("frame beat before the first beat of a window accepted while idle");
          end else if (cycle == first_due) begin
            if (!frm_tvalid || frm_tuser !== {FrameStatus, first_ctx}) begin
              fail("no status beat 18 cycles after an accept while idle");
            end
            first_checked++;
            first_due = 0;
          end
        end

        // Expect one report for each mask read that meets a flipped word
        if (rd && plan[rd_ctx].flip != FlipNone && plan[rd_ctx].flip_col == int'(rd_col)) begin
          report_t entry;
          entry.due = int'(cycle) + ReportLatency;
          entry.report = '0;
          entry.report.corrected = EccCountW'(plan[rd_ctx].flip == FlipSingle);
          entry.report.uncorrectable = EccCountW'(plan[rd_ctx].flip == FlipDouble);
          entry.report.store = StoreObs;
          entry.report.addr = EccAddrW'(rd_ctx * Cols + rd_col);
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
          // A free slot waits only for the read and hold of the other basis's window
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
          if (idle) begin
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

        if (frm_tvalid && frm_tready) begin
          frame_t frame;
          frames_seen++;
          if (frame_queue.size() == 0) begin
            fail($sformatf("frame beat %h with none expected", frm_tdata));
          end else begin
            frame = frame_queue.pop_front();
            outstanding[frame.user[0]]--;
            if (frm_tuser[2:1] == FrameStatus) begin
              last_status[frm_tuser[0]] = frm_tdata;
            end
            if ({frm_tdata & frame.care, frm_tuser, frm_tlast} !==
                {frame.data & frame.care, frame.user, frame.last}) begin
              fail($sformatf(
                   "frame %h user %0d last %0d, expected %h user %0d last %0d",
                   frm_tdata,
                   frm_tuser,
                   frm_tlast,
                   frame.data,
                   frame.user,
                   frame.last
                   ));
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

        table_accesses += int'(sram_access);
      end
    end
  end

  // Random consumer and mode inputs
  always @(negedge clk) begin
    frm_tready <= ($urandom % 100) < ready_percent;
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
  endtask

  // Wait until every expected beat has left
  task automatic wait_drained();
    for (int unsigned count = 0; count < 20000 && !(idle && frame_queue.size() == 0); count++) begin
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
  task automatic offer_window(int unsigned number, int force_ctx = -1, bit stress = 1'b0,
                              int error_mode = -1, int force_final = -1);
    automatic logic ctx = force_ctx < 0 ? 1'($urandom_range(0, 1)) : 1'(force_ctx);
    win_result_t window;
    error_plan_t errors_planned;

    while (busy[ctx]) begin
      @(negedge clk);
    end

    // Undo the flip of the basis's last window, then place this window's flip
    if (flip_held[ctx]) begin
      u_dut.u_obs_table.flip(ctx * Cols + plan[ctx].flip_col, plan[ctx].flip_mask);
      flip_held[ctx] = 1'b0;
    end
    errors_planned = draw_errors(stress ? 0 : error_mode);
    if (errors_planned.flip != FlipNone) begin
      u_dut.u_obs_table.flip(ctx * Cols + errors_planned.flip_col, errors_planned.flip_mask);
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
        relay_store[ctx][col][round] = bits & geom[ctx].lane_mask;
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
    run = 1'b0;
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
    if (!idle) begin
      fail("not idle after reset");
    end

    // Load, then start a run
    load_tables();
    run = 1'b1;
    @(negedge clk);
    run = 1'b0;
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
      logic ctx;
      ctx = 1'(trial % 2);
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
        u_dut.u_obs_table.flip(ctx * Cols + plan[ctx].flip_col, plan[ctx].flip_mask);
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
        for (int unsigned count = 0; count < 2000 && !idle; count++) begin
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
    if (!idle) begin
      fail("not idle after draining");
    end
    if (frame_queue.size() != 0 || patch_queue.size() != 0 || release_queue.size() != 0) begin
      fail($sformatf(
           "left over: %0d frames, %0d patches, %0d releases",
           frame_queue.size(),
           patch_queue.size(),
           release_queue.size()
           ));
    end
    if (table_accesses != expected_accesses) begin
      fail($sformatf("%0d table accesses, expected %0d", table_accesses, expected_accesses));
    end
    if (accepted != Windows + StressWindows + Directed ||
        releases_seen != Windows + StressWindows + Directed ||
        patches_seen != (Windows + StressWindows + Directed) * Cols) begin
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
