// Commit, observable projection and frame output

`include "kao_assert.svh"

module kao_commit
  import kao_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Control and configuration
    input logic       [Blocks-1:0] run_i,
    input logic                   esc_enable_i,
    input geom_t      [Bases-1:0] geom_i,
    input cfg_write_t             cfg_write_i,

    // Window results
    input  logic                result_valid_i,
    input  win_result_t         result_i,
    output logic                result_ready_o,
    output logic [Contexts-1:0] record_free_o,

    // Committed hard decision read port
    output logic                            rd_o,
    output ctx_t                            rd_ctx_o,
    output logic [     ColW-1:0]            rd_col_o,
    input  logic [WinRounds-1:0][Lanes-1:0] rd_data_i,
    input  logic                            rd_err_i,

    // Boundary patch and buffer release
    output logic                    patch_valid_o,
    output ctx_t                    patch_ctx_o,
    output logic        [ ColW-1:0] patch_col_o,
    output patch_word_t             patch_data_o,
    output logic                    release_valid_o,
    output ctx_t                    release_ctx_o,
    output logic                    release_escalate_o,
    output esc_header_t             release_header_o,
    output logic                    release_debug_o,

    // Frame streams, one per block
    output logic [Blocks-1:0]                frm_tvalid_o,
    input  logic [Blocks-1:0]                frm_tready_i,
    output logic [Blocks-1:0][FrmDataW-1:0] frm_tdata_o,
    output logic [Blocks-1:0][FrmUserW-1:0] frm_tuser_o,
    output logic [Blocks-1:0]                frm_tlast_o,

    // Status
    output logic        [Blocks-1:0]      idle_o,
    output logic        [Blocks-1:0][1:0] sram_access_o,
    output ecc_report_t                   ecc_o
);

  localparam int unsigned ObsDepth = Bases * Cols;
  localparam int unsigned ObsAddrW = $clog2(ObsDepth);
  localparam int unsigned ObsWordsW = $clog2(ObsWordsPerCol);
  localparam int unsigned CommitW = $clog2(CommitRounds);
  localparam int unsigned StatusIndexW = 10;
  localparam logic [ColW-1:0] LastCol = ColW'(Cols - 1);
  localparam int unsigned ObsSegments = (ObsWordW + EccSegmentW - 1) / EccSegmentW;
  localparam int unsigned ObsCheckW = secded_check_width(ObsWordW, EccSegmentW);

  // Read latencies, in cycles after the read cycle
  // The relay returns the committed words, already corrected, after RelayLatency.
  // The mask word leaves the table after one cycle and its correction register
  // after two. The projection waits for the later of the two.
  localparam int unsigned RelayLatency = 1;
  localparam int unsigned ObsLatency = 2;
  localparam int unsigned ProjectLatency = RelayLatency > ObsLatency ? RelayLatency : ObsLatency;
  localparam int unsigned RelayDelay = ProjectLatency - RelayLatency;
  localparam int unsigned ObsDelay = ProjectLatency - ObsLatency;
  localparam int unsigned ReleaseDelay = ProjectLatency + 1 > RelayLatency + 2 ?
      ProjectLatency + 1 : RelayLatency + 2;

  typedef enum logic [1:0] {
    StIdle,
    StRead,
    StHold
  } state_e;

  // Window being read
  state_e                                           state_q;
  state_e                                           state_d;
  win_result_t                                      result_q;
  logic                                             esc_enable_q;
  logic        [          ColW-1:0]                 col_q;
  logic        [         CommitW:0]                 hold_q;
  logic        [       CommitW-1:0]                 last_round;
  logic        [         Lanes-1:0]                 lane_mask;
  logic                                             accept;

  // Final flags
  logic                                             store_err_q;
  logic                                             store_err;
  win_flags_t                                       flags;
  win_flags_t                                       flags_q;
  logic                                             final_err_q;
  logic                                             closed_q;
  logic        [      FrmDataW-1:0]                 status_word;

  // Read pipeline
  logic                                             obs_read;
  logic                                             last_read;
  logic        [    ProjectLatency:1]               read_q;
  logic        [    ProjectLatency:1][      ColW-1:0] read_col_q;
  logic        [    ProjectLatency:0]               read_at;
  logic        [    ProjectLatency:0][      ColW-1:0] col_at;
  logic                                             relay_valid;
  logic                                             obs_valid;
  logic                                             project_valid;
  logic        [  CommitRounds-1:0][     Lanes-1:0] hard;

  // Mask word check
  logic        [ObsWordW+ObsCheckW-1:0]             obs_raw;
  logic        [      ObsWordW-1:0]                 obs_fixed;
  logic        [     ObsSegments-1:0]               obs_corrected;
  logic        [     ObsSegments-1:0]               obs_uncorrectable;
  logic        [      ObsWordW-1:0]                 obs_fixed_q;
  logic                                             obs_err_q;
  ecc_report_t                                      ecc_q;

  // Projection
  logic        [  CommitRounds-1:0][     Lanes-1:0] project_hard;
  logic                                             project_relay_err;
  logic        [      ObsWordW-1:0]                 obs_line;
  logic                                             project_obs_err;
  logic        [  CommitRounds-1:0][      ObsW-1:0] obs_acc_q;
  logic        [  CommitRounds-1:0][      ObsW-1:0] obs_sum;

  // Patch and release
  logic                                             patch_valid_q;
  logic        [          ColW-1:0]                 patch_col_q;
  patch_word_t                                      patch_data_q;
  logic        [  ReleaseDelay-1:0]                 release_pipe_q;
  logic                                             release_busy;
  logic                                             open_q;

  // Record slots, one per context
  logic        [      Contexts-1:0]                 busy;
  logic        [      Contexts-1:0]                 accept_slot;
  logic        [      Contexts-1:0]                 close_q;
  logic        [      Contexts-1:0][Cols-1:0][CommitRounds-1:0] fault_write_q;
  logic        [        Blocks-1:0]                 frames_idle;

  // Block of the window being read
  block_t                                           read_block;
  logic                                             read_run;

  // Observable table
  logic        [ObsWordsPerCol-2:0][ImageWordW-1:0] line_q;
  logic                                             cfg_obs;
  logic                                             cfg_line_done;
  logic                                             obs_req;
  logic                                             obs_we;
  logic        [      ObsAddrW-1:0]                 obs_addr;
  logic        [      ObsAddrW-1:0]                 cfg_addr;
  logic        [      ObsAddrW-1:0]                 read_addr;
  logic        [      ObsWordW-1:0]                 obs_wdata;
  logic        [     ObsCheckW-1:0]                 obs_check;
  logic        [     ObsWordsW-1:0]                 cfg_word_q;
  logic                                             unused_cfg;

  // Assemble a mask line from the image words
  assign cfg_obs = cfg_write_i.valid & (cfg_write_i.table_id == TableObs);
  assign cfg_line_done = cfg_obs & (cfg_write_i.word == ObsWordsW'(ObsWordsPerCol - 1));
  assign cfg_addr = ObsAddrW'(cfg_write_i.basis) * ObsAddrW'(Cols) + ObsAddrW'(cfg_write_i.col);

  // Ignore the fields of other tables
  assign unused_cfg = ^{cfg_write_i.set, cfg_write_i.last, result_q.store_err,
                        rd_data_i[WinRounds-1:CommitRounds]};

  always_ff @(posedge clk_i) begin
    if (cfg_obs && !cfg_line_done) begin
      line_q[cfg_write_i.word] <= cfg_write_i.data;
    end
  end

  // Share the table port with the loader
  // Loads happen only while no window runs, so the write simply takes the port.
  assign read_addr = ObsAddrW'(ctx_basis(result_q.ctx)) * ObsAddrW'(Cols) + ObsAddrW'(col_q);
  assign obs_req = cfg_line_done | obs_read;
  assign obs_we = cfg_line_done;
  assign obs_addr = cfg_line_done ? cfg_addr : read_addr;

  // Encode the line as it is written
  assign obs_wdata = ObsWordW'({cfg_write_i.data, line_q});

  kao_secded_enc #(
      .DataWidth(ObsWordW)
  ) u_obs_code (
      .data_i (obs_wdata),
      .check_o(obs_check)
  );

  kao_ram_1rw #(
      .Depth(ObsDepth),
      .Width(ObsWordW + ObsCheckW)
  ) u_obs_table (
      .clk_i  (clk_i),
      .req_i  (obs_req),
      .we_i   (obs_we),
      .addr_i (obs_addr),
      .wdata_i({obs_check, obs_wdata}),
      .rdata_o(obs_raw)
  );

  // Register the access count for the counter adder
  // A table write of the loader is counted for block 0, as the single-block
  // build counts it.
  logic [Blocks-1:0] obs_access_q;
  block_t access_block;

  assign access_block = cfg_line_done ? block_t'(0) : read_block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_access_q <= '0;
    end else begin
      for (int unsigned block = 0; block < Blocks; block++) begin
        obs_access_q[block] <= obs_req & (access_block == block_t'(block)) & ~run_i[block];
      end
    end
  end

  for (genvar block = 0; block < Blocks; block++) begin : g_access
    assign sram_access_o[block] = {1'b0, obs_access_q[block]};
  end

  // Derive the window fields
  assign read_block = ctx_block(result_q.ctx);
  assign read_run = run_i[read_block];
  assign lane_mask = geom_i[ctx_basis(result_q.ctx)].lane_mask;
  assign last_round = (result_q.window.rounds > (WinRoundW + 1)'(CommitRounds))
                    ? CommitW'(CommitRounds - 1) : CommitW'(result_q.window.rounds - 1'b1);

  // Take a window once its own context has a free slot
  assign release_busy = |release_pipe_q;
  assign result_ready_o = (state_q == StIdle) & ~release_busy & ~run_i[ctx_block(result_i.ctx)] &
      ~busy[result_i.ctx];
  assign record_free_o = ~busy;
  assign accept = result_valid_i & result_ready_o;

  // Read every column once for the projection, the patch and the record
  always_comb begin
    state_d   = state_q;
    obs_read  = 1'b0;
    last_read = 1'b0;

    case (state_q)
      StIdle: begin
        if (accept) begin
          state_d = StRead;
        end
      end

      StRead: begin
        obs_read  = 1'b1;
        last_read = col_q == LastCol;
        if (col_q == LastCol) begin
          state_d = StHold;
        end
      end

      // Stay busy for the status and round beats, as the commit did when it pushed them itself
      // This keeps the accept times, and so the deadline cuts, of the operating mode unchanged.
      StHold: begin
        if (hold_q == '0) begin
          state_d = StIdle;
        end
      end

      default: begin
        state_d = StIdle;
      end
    endcase
  end

  // Drive the relay read port
  assign rd_o = obs_read;
  assign rd_ctx_o = result_q.ctx;
  assign rd_col_o = col_q;

  // Name the stages of each read
  assign read_at = {read_q, obs_read};
  assign col_at = {read_col_q, col_q};
  assign relay_valid = read_at[RelayLatency];
  assign obs_valid = read_at[1];
  assign project_valid = read_at[ProjectLatency];

  // Drop lanes outside the code
  always_comb begin
    for (int unsigned round = 0; round < CommitRounds; round++) begin
      hard[round] = rd_data_i[round] & lane_mask;
    end
  end

  // Correct the mask word behind the table
  kao_secded_dec #(
      .DataWidth(ObsWordW)
  ) u_obs_check (
      .data_i         (obs_raw[ObsWordW-1:0]),
      .check_i        (obs_raw[ObsWordW+:ObsCheckW]),
      .data_o         (obs_fixed),
      .corrected_o    (obs_corrected),
      .uncorrectable_o(obs_uncorrectable)
  );

  always_ff @(posedge clk_i) begin
    if (obs_valid) begin
      obs_fixed_q <= obs_fixed;
    end
  end

  // Report the check of each mask read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_err_q <= 1'b0;
      ecc_q     <= '0;
    end else begin
      obs_err_q <= obs_valid && |obs_uncorrectable;
      ecc_q     <= '0;
      if (obs_valid && (|obs_corrected || |obs_uncorrectable)) begin
        ecc_q.corrected     <= EccCountW'(!(|obs_uncorrectable));
        ecc_q.uncorrectable <= EccCountW'(|obs_uncorrectable);
        ecc_q.store         <= StoreObs;
        ecc_q.ctx           <= CtxFieldW'(result_q.ctx);
        ecc_q.addr          <= EccAddrW'(ObsAddrW'(ctx_basis(result_q.ctx)) * ObsAddrW'(Cols) +
                                         ObsAddrW'(col_at[1]));
      end
    end
  end

  assign ecc_o = ecc_q;

  // Align the committed words with the corrected mask word
  // The mask word takes longer than the committed words, so only the relay path
  // is delayed, by RelayDelay stages.
  logic [RelayDelay-1:0][CommitRounds-1:0][Lanes-1:0] hard_q;
  logic [RelayDelay-1:0] err_q;

  always_ff @(posedge clk_i) begin
    hard_q[0] <= hard;
    for (int unsigned stage = 1; stage < RelayDelay; stage++) begin
      hard_q[stage] <= hard_q[stage-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q[0] <= relay_valid & rd_err_i;
      for (int unsigned stage = 1; stage < RelayDelay; stage++) begin
        err_q[stage] <= err_q[stage-1];
      end
    end
  end

  assign project_hard = hard_q[RelayDelay-1];
  assign project_relay_err = err_q[RelayDelay-1];

  assign obs_line = obs_fixed_q;
  assign project_obs_err = obs_err_q;

  `KAO_ASSERT_INIT(RelayPathDelayed, RelayDelay >= 1 && ObsDelay == 0)

  // Fold the selected mask words in pairs
  function automatic logic [ObsW-1:0] xor_tree(logic [Lanes-1:0][ObsW-1:0] terms);
    logic [Lanes-1:0][ObsW-1:0] level;
    level = terms;
    for (int unsigned width = Lanes / 2; width >= 1; width = width >> 1) begin
      for (int unsigned k = 0; k < width; k++) begin
        level[k] = level[2*k] ^ level[2*k+1];
      end
    end
    return level[0];
  endfunction

  // Project the committed rounds onto the observables
  always_comb begin
    for (int unsigned round = 0; round < CommitRounds; round++) begin
      logic [Lanes-1:0][ObsW-1:0] terms;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        terms[lane] = project_hard[round][lane] ? obs_line[lane*ObsW+:ObsW] : '0;
      end
      obs_sum[round] = obs_acc_q[round] ^ xor_tree(terms);
    end
  end

  // Decide the final flags with the last column's checks
  // A flagged window is never reported converged, and the escalation follows
  // the final unconverged flag.
  assign store_err = store_err_q | (project_valid & (project_obs_err | project_relay_err));

  always_comb begin
    flags = result_q.flags;
    if (store_err) begin
      flags.converged   = 1'b0;
      flags.unconverged = 1'b1;
    end
    flags.escalated = flags.unconverged & esc_enable_q;
  end

  assign status_word = {
    flags,
    result_q.legs,
    result_q.iterations,
    store_err,
    result_q.correlated,
    result_q.window.index[StatusIndexW-1:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      col_q          <= '0;
      hold_q         <= '0;
      read_q         <= '0;
      patch_valid_q  <= 1'b0;
      release_pipe_q <= '0;
      open_q         <= 1'b0;
      closed_q       <= 1'b0;
      store_err_q    <= 1'b0;
      flags_q        <= '0;
      final_err_q    <= 1'b0;
      cfg_word_q     <= '0;
    end else if (read_run) begin
      state_q        <= StIdle;
      col_q          <= '0;
      hold_q         <= '0;
      read_q         <= '0;
      patch_valid_q  <= 1'b0;
      release_pipe_q <= '0;
      open_q         <= 1'b0;
      closed_q       <= 1'b0;
      store_err_q    <= 1'b0;
    end else begin
      state_q        <= state_d;
      col_q          <= obs_read && !last_read ? col_q + 1'b1 : '0;
      hold_q         <= last_read ? {1'b0, last_round} + 1'b1 : hold_q - (hold_q != '0);
      read_q         <= read_at[ProjectLatency-1:0];
      patch_valid_q  <= relay_valid;
      release_pipe_q <= {release_pipe_q[ReleaseDelay-2:0], last_read};
      if (accept) begin
        open_q <= 1'b1;
      end else if (release_pipe_q[ReleaseDelay-1]) begin
        open_q <= 1'b0;
      end

      // Collect the errors of the window's reads
      if (accept) begin
        store_err_q <= result_i.store_err;
      end else if (project_valid) begin
        store_err_q <= store_err;
      end

      // Keep the final flags for the release
      if (accept) begin
        closed_q <= 1'b0;
      end else if (|close_q) begin
        closed_q    <= 1'b1;
        flags_q     <= flags;
        final_err_q <= store_err;
      end

      if (cfg_obs) begin
        cfg_word_q <= cfg_write_i.word + 1'b1;
      end
    end
  end

  // Capture the window and the read data
  always_ff @(posedge clk_i) begin
    read_col_q <= col_at[ProjectLatency-1:0];
    if (accept) begin
      result_q     <= result_i;
      esc_enable_q <= esc_enable_i;
    end
    if (accept) begin
      obs_acc_q <= '0;
    end else if (project_valid) begin
      obs_acc_q <= obs_sum;
    end
    if (relay_valid) begin
      patch_col_q <= col_at[RelayLatency];
      patch_data_q.boundary <= hard[3];
      patch_data_q.late <= hard[1] ^ hard[2] ^ hard[3];
      patch_data_q.full <= hard[0] ^ hard[1] ^ hard[2] ^ hard[3];
    end
  end

  assign patch_valid_o      = patch_valid_q;
  assign patch_ctx_o        = result_q.ctx;
  assign patch_col_o        = patch_col_q;
  assign patch_data_o       = patch_data_q;

  // Release after the record has closed and the last patch has gone
  assign release_valid_o    = release_pipe_q[ReleaseDelay-1];
  assign release_ctx_o      = result_q.ctx;
  assign release_escalate_o = flags_q.escalated;
  assign release_debug_o    = result_q.debug;

  always_comb begin
    release_header_o             = '0;
    release_header_o.store_err   = final_err_q;
    release_header_o.correlated  = result_q.correlated;
    release_header_o.flags       = flags_q;
    release_header_o.block       = BlockFieldW'(read_block);
    release_header_o.basis       = ctx_basis(result_q.ctx);
    release_header_o.iterations  = result_q.iterations;
    release_header_o.legs        = result_q.legs;
    release_header_o.rounds      = result_q.window.rounds;
    release_header_o.first_round = result_q.window.first_round;
    release_header_o.window      = result_q.window.index;
  end

  // Decode the slot writes one cycle ahead of the data
  // The fault enables are copied per round and kept apart, so that no enable
  // drives more than one round of one column.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < Contexts; slot++) begin
        close_q[slot] <= read_at[ProjectLatency-1] && col_at[ProjectLatency-1] == LastCol &&
            result_q.ctx == ctx_t'(slot) && !read_run;
      end
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_write_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < Contexts; slot++) begin
        for (int unsigned col = 0; col < Cols; col++) begin
          for (int unsigned round = 0; round < CommitRounds; round++) begin
            fault_write_q[slot][col][round] <= read_at[RelayLatency-1] && result_q.debug &&
                result_q.ctx == ctx_t'(slot) && col_at[RelayLatency-1] == ColW'(col) && !read_run;
          end
        end
      end
    end
  end

  // Hand each block's records to its own sequencer and FIFO
  for (genvar slot = 0; slot < Contexts; slot++) begin : g_accept
    assign accept_slot[slot] = accept && result_i.ctx == ctx_t'(slot);
  end

  for (genvar block = 0; block < Blocks; block++) begin : g_frames
    kao_commit_frames u_frames (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .run_i        (run_i[block]),
        .accept_i     (accept_slot[Bases*block+:Bases]),
        .close_i      (close_q[Bases*block+:Bases]),
        .status_i     (status_word),
        .first_round_i(result_q.window.first_round),
        .last_round_i (last_round),
        .debug_i      (result_q.debug),
        .obs_i        (obs_sum),
        .fault_write_i(fault_write_q[Bases*block+:Bases]),
        .fault_i      (hard),
        .busy_o       (busy[Bases*block+:Bases]),
        .frm_tvalid_o (frm_tvalid_o[block]),
        .frm_tready_i (frm_tready_i[block]),
        .frm_tdata_o  (frm_tdata_o[block]),
        .frm_tuser_o  (frm_tuser_o[block]),
        .frm_tlast_o  (frm_tlast_o[block]),
        .idle_o       (frames_idle[block])
    );

    // Report idle once the block's reads are done and its records have left
    assign idle_o[block] = frames_idle[block] &
        ~((state_q != StIdle || release_busy) && read_block == block_t'(block));
  end

  // Window hand-over and release
  `KAO_ASSERT_KNOWN(ResultValidKnown, result_valid_i)
  `KAO_ASSERT(ResultKnown, result_valid_i |-> !$isunknown(result_i))
  `KAO_ASSERT(ResultRounds, result_valid_i |-> result_i.window.rounds inside {[1 : WinRounds]})
  `KAO_ASSERT(ResultFinalFlag,
              result_valid_i |-> result_i.flags.final_window == result_i.window.final_window)
  `KAO_ASSERT(ResultHeld, result_valid_i && !result_ready_o && !run_i[ctx_block(result_i.ctx)] |=>
                          result_valid_i && $stable(result_i))
  `KAO_ASSERT(OneReleasePerWindow, release_valid_o |-> open_q)
  `KAO_ASSERT(AcceptAfterRelease, accept |-> !open_q || release_valid_o)
  `KAO_ASSERT(PatchInsideWindow, patch_valid_o |-> open_q)
  `KAO_ASSERT(RelayLanesInCode, relay_valid |-> (rd_data_i & ~{WinRounds{lane_mask}}) == '0)
  `KAO_ASSERT(RelayErrKnown, relay_valid |-> !$isunknown(rd_err_i))
  `KAO_ASSERT(ReleaseAfterClose, release_valid_o |-> closed_q)
  `KAO_ASSERT(CorrelatedNotSkipped, release_valid_o && result_q.correlated |-> !flags_q.skipped)
  `KAO_ASSERT(CorrelatedConverged,
              release_valid_o && result_q.correlated |-> flags_q.converged != final_err_q)
  `KAO_ASSERT(FlaggedUnconverged, release_valid_o && release_header_o.store_err |->
                                  release_header_o.flags.unconverged &&
                                  !release_header_o.flags.converged)

  // Read checks
  `KAO_ASSERT_KNOWN(EccKnown, ecc_o)
  `KAO_ASSERT(EccOneWord, ecc_o.corrected + ecc_o.uncorrectable <= EccCountW'(1))
  `KAO_ASSERT(EccZeroWhenClean, ecc_o.corrected == '0 && ecc_o.uncorrectable == '0 |-> ecc_o == '0)

  // Record slots
  `KAO_ASSERT(AcceptFreeSlot, accept |-> !busy[result_i.ctx])
  `KAO_ASSERT(CloseOnce, $onehot0(close_q))
  `KAO_ASSERT(ResultContextExists, result_valid_i |-> 32'(result_i.ctx) < Contexts)

  // Table loading
  `KAO_ASSERT(ObsWordOrder, cfg_obs |-> cfg_write_i.word == cfg_word_q || cfg_write_i.word == '0)
  `KAO_ASSERT_NEVER(TablePortConflict, cfg_line_done && obs_read)
  `KAO_ASSERT_INIT(LanesPowerOfTwo, Lanes == 2 ** $clog2(Lanes))
  `KAO_ASSERT_KNOWN(CfgValidKnown, cfg_write_i.valid)

endmodule
