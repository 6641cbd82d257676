// Commit unit test

`include "kao_assert.svh"

module kao_commit_tb;
  import kao_pkg::*;

  localparam int unsigned Windows = 400;
  localparam int unsigned StressWindows = 42;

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
      .sram_access_o     (sram_access)
  );

  // Expected traffic
  typedef struct packed {
    logic [FrmUserW-1:0] user;
    logic [FrmDataW-1:0] data;
    logic last;
  } frame_t;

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
    end else begin
      for (int unsigned round = 0; round < WinRounds; round++) begin
        rd_data[round] <= {$urandom, $urandom};
      end
    end
  end

  // Build the expected frames, patches and release of an accepted window
  task automatic expect_window(win_result_t window, logic debug_mode, logic esc_mode);
    int unsigned committed;
    logic escalate;
    win_flags_t flags;
    frame_t frame;
    patch_t patch;
    release_t release_entry;
    bit forward;

    committed = int'(window.window.rounds);
    if (committed > CommitRounds) begin
      committed = CommitRounds;
    end
    escalate = window.flags.unconverged & esc_mode;
    flags = window.flags;
    flags.escalated = escalate;

    frame.user = {FrameStatus, window.ctx};
    frame.data = {flags, window.legs, window.iterations, window.window.index[11:0]};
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
      frame.last = !debug_mode && round == committed - 1;
      frame_queue.push_back(frame);
      if (debug_mode) begin
        for (int unsigned beat = 0; beat < 24; beat++) begin
          frame.user = {FrameCorrection, window.ctx};
          for (int unsigned position = 0; position < 32; position++) begin
            int unsigned fault = beat * 32 + position;
            frame.data[position] = relay_store[window.ctx][fault/64][round][fault%64];
          end
          frame.last = beat == 23 && round == committed - 1;
          frame_queue.push_back(frame);
        end
      end
    end

    // Send round 3 for the patch, and the round sums when the window forwards
    forward = window.flags.unconverged && !window.flags.final_window;
    if (forward) forwards_seen++;
    for (int unsigned col = 0; col < Cols; col++) begin
      patch.ctx  = window.ctx;
      patch.col  = ColW'(col);
      patch.data = '0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (forward) begin
          for (int unsigned round = 0; round < CommitRounds; round++) begin
            patch.data.word[lane] ^= relay_store[window.ctx][col][round][lane];
            if (round > 0) patch.data.late[lane] ^= relay_store[window.ctx][col][round][lane];
          end
        end else begin
          patch.data.word[lane] = relay_store[window.ctx][col][CommitRounds-1][lane];
        end
      end
      patch_queue.push_back(patch);
    end

    release_entry.ctx = window.ctx;
    release_entry.escalate = escalate;
    release_entry.debug = debug_mode;
    release_entry.header = '0;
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
        // A window accepted while the commit is idle shows its status beat 17 cycles later
        if (first_due != 0) begin
          if (cycle < first_due && frm_tvalid) begin
            fail("frame beat before the first beat of a window accepted while idle");
          end else if (cycle == first_due) begin
            if (!frm_tvalid || frm_tuser !== {FrameStatus, first_ctx}) begin
              fail("no status beat 17 cycles after an accept while idle");
            end
            first_checked++;
            first_due = 0;
          end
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
            first_due = cycle + 17;
            first_ctx = result.ctx;
          end
          expect_window(result, result.debug, esc_enable);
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
                   "patch ctx %0d col %0d word %h late %h, expected ctx %0d col %0d word %h late %h",
                   patch_ctx,
                   patch_col,
                   patch_data.word,
                   patch_data.late,
                   patch.ctx,
                   patch.col,
                   patch.data.word,
                   patch.data.late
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
            if ({frm_tdata, frm_tuser, frm_tlast} !== {frame.data, frame.user, frame.last}) begin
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

        table_accesses += int'(sram_access);
      end
    end
  end

  // Random consumer and mode inputs
  always @(negedge clk) begin
    frm_tready <= ($urandom % 100) < ready_percent;
    debug      <= 1'($urandom_range(0, 1));
    esc_enable <= 1'($urandom_range(0, 1));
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

  // Offer one window result and wait for its acceptance
  task automatic offer_window(int unsigned number, int force_ctx = -1, bit stress = 1'b0);
    automatic logic ctx = force_ctx < 0 ? 1'($urandom_range(0, 1)) : 1'(force_ctx);
    win_result_t window;

    while (busy[ctx]) begin
      @(negedge clk);
    end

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
    window.window.final_window = 1'($urandom_range(0, 1));
    window.iterations = IterW'($urandom);
    window.legs = LegW'($urandom);
    window.flags = win_flags_t'($urandom);
    window.flags.escalated = 1'b0;
    window.flags.final_window = window.window.final_window;
    window.debug = stress ? 1'b1 : debug;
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
    for (int unsigned count = 0; count < 20000 && !(idle && frame_queue.size() == 0); count++) begin
      @(negedge clk);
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
    for (int unsigned count = 0; count < 20000 && !(idle && frame_queue.size() == 0); count++) begin
      @(negedge clk);
    end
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
    if (accepted != Windows + StressWindows || releases_seen != Windows + StressWindows ||
        patches_seen != (Windows + StressWindows) * Cols) begin
      fail($sformatf(
           "%0d accepted, %0d released, %0d patch beats", accepted, releases_seen, patches_seen));
    end
    if (frames_seen < Windows * 2) begin
      fail($sformatf("only %0d frame beats", frames_seen));
    end
    if (forwards_seen == 0 || forwards_seen == Windows) begin
      fail($sformatf("%0d of %0d windows forwarded, both kinds are needed", forwards_seen, Windows
           ));
    end

    if (errors != 0) begin
      $display("FAIL kao_commit_tb: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS kao_commit_tb: %0d windows (%0d forwarding), %0d frame beats, %0d patch beats",
             accepted, forwards_seen, frames_seen, patches_seen);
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
