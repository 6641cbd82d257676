// Commit, observable projection and frame output

`include "kao_assert.svh"

module kao_commit
  import kao_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Control and configuration
    input logic                   run_i,
    input logic                   debug_i,
    input logic                   esc_enable_i,
    input geom_t      [Bases-1:0] geom_i,
    input cfg_write_t             cfg_write_i,

    // Window results
    input  logic        result_valid_i,
    input  win_result_t result_i,
    output logic        result_ready_o,

    // Committed hard decision read port
    output logic                            rd_o,
    output logic                            rd_ctx_o,
    output logic [     ColW-1:0]            rd_col_o,
    input  logic [WinRounds-1:0][Lanes-1:0] rd_data_i,

    // Boundary patch and buffer release
    output logic                    patch_valid_o,
    output logic                    patch_ctx_o,
    output logic        [ ColW-1:0] patch_col_o,
    output patch_word_t             patch_data_o,
    output logic                    release_valid_o,
    output logic                    release_ctx_o,
    output logic                    release_escalate_o,
    output esc_header_t             release_header_o,

    // Frame stream
    output logic                frm_tvalid_o,
    input  logic                frm_tready_i,
    output logic [FrmDataW-1:0] frm_tdata_o,
    output logic [FrmUserW-1:0] frm_tuser_o,
    output logic                frm_tlast_o,

    // Status
    output logic       idle_o,
    output logic [1:0] sram_access_o
);

  localparam int unsigned ObsAddrW = $clog2(BankDepth);
  localparam int unsigned ObsWordsW = $clog2(ObsWordsPerCol);
  localparam int unsigned CommitW = $clog2(CommitRounds);
  localparam int unsigned HalfW = FrmDataW;
  localparam int unsigned LowLanes = (Lanes < HalfW) ? Lanes : HalfW;
  localparam int unsigned StatusIndexW = 12;
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned FifoPtrW = $clog2(FifoDepth);
  localparam int unsigned FifoCountW = FifoPtrW + 1;
  localparam logic [ColW-1:0] LastCol = ColW'(Cols - 1);

  typedef enum logic [2:0] {
    StIdle,
    StRead,
    StStatus,
    StRound,
    StCorrRead,
    StCorrLow,
    StCorrHigh
  } state_e;

  // Frame stream entry
  typedef struct packed {
    logic                last;
    logic [FrmUserW-1:0] user;
    logic [FrmDataW-1:0] data;
  } frame_t;

  // Window in progress
  state_e                                           state_q;
  state_e                                           state_d;
  win_result_t                                      result_q;
  logic                                             debug_q;
  logic                                             escalate_q;
  logic        [          ColW-1:0]                 col_q;
  logic        [          ColW-1:0]                 col_d;
  logic        [       CommitW-1:0]                 round_q;
  logic        [       CommitW-1:0]                 round_d;
  logic        [       CommitW-1:0]                 last_round;
  logic        [         Lanes-1:0]                 lane_mask;
  win_flags_t                                       flags;
  logic                                             accept;

  // Relay reads
  logic                                             obs_read;
  logic                                             corr_read;
  logic                                             last_read;
  logic                                             obs_data_q;
  logic        [          ColW-1:0]                 data_col_q;
  logic        [         HalfW-1:0]                 corr_high_q;
  logic        [     WinRounds-1:0][     Lanes-1:0] hard;

  // Projection
  logic        [      ObsWordW-1:0]                 obs_line;
  logic        [  CommitRounds-1:0][      ObsW-1:0] obs_acc_q;
  logic        [  CommitRounds-1:0][      ObsW-1:0] obs_sum;

  // Patch and release
  logic                                             patch_valid_q;
  logic        [          ColW-1:0]                 patch_col_q;
  patch_word_t                                      patch_data_q;
  logic                                             forward;
  logic        [               2:0]                 release_pipe_q;
  logic                                             release_busy;
  logic                                             open_q;

  // Frame FIFO
  logic                                             push;
  frame_t                                           push_frame;
  logic                                             pop;
  frame_t                                           fifo_q                   [FifoDepth];
  logic        [      FifoPtrW-1:0]                 write_ptr_q;
  logic        [      FifoPtrW-1:0]                 read_ptr_q;
  logic        [    FifoCountW-1:0]                 count_q;
  logic                                             has_room;
  logic                                             has_pair_room;
  logic                                             has_pair_room_after_push;
  frame_t                                           head;

  // Observable table
  logic        [ObsWordsPerCol-2:0][ImageWordW-1:0] line_q;
  logic                                             cfg_obs;
  logic                                             cfg_line_done;
  logic                                             obs_req;
  logic                                             obs_we;
  logic        [      ObsAddrW-1:0]                 obs_addr;
  logic        [      ObsAddrW-1:0]                 cfg_addr;
  logic        [      ObsAddrW-1:0]                 read_addr;
  logic        [     ObsWordsW-1:0]                 cfg_word_q;
  logic                                             unused_cfg;

  // Assemble a mask line from the image words
  assign cfg_obs = cfg_write_i.valid & (cfg_write_i.table_id == TableObs);
  assign cfg_line_done = cfg_obs & (cfg_write_i.word == ObsWordsW'(ObsWordsPerCol - 1));
  assign cfg_addr = ObsAddrW'(cfg_write_i.basis) * ObsAddrW'(Cols) + ObsAddrW'(cfg_write_i.col);

  // Ignore the fields of other tables
  assign unused_cfg = ^{cfg_write_i.set, cfg_write_i.last};

  always_ff @(posedge clk_i) begin
    if (cfg_obs && !cfg_line_done) begin
      line_q[cfg_write_i.word] <= cfg_write_i.data;
    end
  end

  // Share the table port with the loader
  // Loads happen only while no window runs, so the write simply takes the port.
  assign read_addr = ObsAddrW'(result_q.ctx) * ObsAddrW'(Cols) + ObsAddrW'(col_q);
  assign obs_req = cfg_line_done | obs_read;
  assign obs_we = cfg_line_done;
  assign obs_addr = cfg_line_done ? cfg_addr : read_addr;

  kao_ram_1rw #(
      .Depth(BankDepth),
      .Width(ObsWordW)
  ) u_obs_table (
      .clk_i  (clk_i),
      .req_i  (obs_req),
      .we_i   (obs_we),
      .addr_i (obs_addr),
      .wdata_i(ObsWordW'({cfg_write_i.data, line_q})),
      .rdata_o(obs_line)
  );

  // Register the access count for the counter adder
  logic obs_access_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_access_q <= 1'b0;
    end else begin
      obs_access_q <= obs_req & ~run_i;
    end
  end

  assign sram_access_o = {1'b0, obs_access_q};

  // Derive the window fields
  assign lane_mask = geom_i[result_q.ctx].lane_mask;
  assign last_round = (result_q.window.rounds > (WinRoundW + 1)'(CommitRounds))
                    ? CommitW'(CommitRounds - 1) : CommitW'(result_q.window.rounds - 1'b1);

  always_comb begin
    flags = result_q.flags;
    flags.escalated = escalate_q;
  end

  // Forward the residual of an unconverged window that has a successor
  assign forward = result_q.flags.unconverged & ~result_q.flags.final_window;

  // Count the FIFO room without this cycle's pop
  // Ignoring the pop keeps TREADY out of the read and push logic.
  assign has_room = count_q < FifoCountW'(FifoDepth);
  assign has_pair_room = count_q <= FifoCountW'(FifoDepth - 2);
  assign has_pair_room_after_push = count_q <= FifoCountW'(FifoDepth - 3);

  assign release_busy = |release_pipe_q;
  assign result_ready_o = (state_q == StIdle) & ~release_busy & ~run_i;
  assign accept = result_valid_i & result_ready_o;

  // Sequence the reads and frame beats of one window
  always_comb begin
    state_d    = state_q;
    col_d      = col_q;
    round_d    = round_q;
    obs_read   = 1'b0;
    corr_read  = 1'b0;
    last_read  = 1'b0;
    push       = 1'b0;
    push_frame = '0;

    case (state_q)
      StIdle: begin
        if (accept) begin
          state_d = StRead;
          col_d   = '0;
          round_d = '0;
        end
      end

      // Read every column once for the projection and the patch
      StRead: begin
        obs_read = 1'b1;
        col_d    = col_q + 1'b1;
        if (col_q == LastCol) begin
          last_read = ~debug_q;
          col_d     = '0;
          state_d   = StStatus;
        end
      end

      StStatus: begin
        if (has_room) begin
          push = 1'b1;
          push_frame.user = {FrameStatus, result_q.ctx};
          push_frame.data = {
            flags, result_q.legs, result_q.iterations, result_q.window.index[StatusIndexW-1:0]
          };
          state_d = StRound;
        end
      end

      StRound: begin
        if (has_room) begin
          push = 1'b1;
          push_frame.user = {FrameRound, result_q.ctx};
          push_frame.data = {result_q.window.first_round + RoundW'(round_q), obs_acc_q[round_q]};
          if (debug_q) begin
            state_d = StCorrRead;
          end else if (round_q == last_round) begin
            push_frame.last = 1'b1;
            state_d = StIdle;
          end else begin
            round_d = round_q + 1'b1;
          end
        end
      end

      // Read the column again for its fault bits
      StCorrRead: begin
        if (has_pair_room) begin
          corr_read = 1'b1;
          last_read = (col_q == LastCol) & (round_q == last_round);
          state_d   = StCorrLow;
        end
      end

      StCorrLow: begin
        push = 1'b1;
        push_frame.user = {FrameCorrection, result_q.ctx};
        push_frame.data = HalfW'(hard[round_q][LowLanes-1:0]);
        state_d = StCorrHigh;
      end

      StCorrHigh: begin
        push = 1'b1;
        push_frame.user = {FrameCorrection, result_q.ctx};
        push_frame.data = corr_high_q;
        col_d = col_q + 1'b1;
        if (col_q != LastCol) begin
          // Overlap the next read with this push when the FIFO allows
          if (has_pair_room_after_push) begin
            corr_read = 1'b1;
            last_read = (col_d == LastCol) & (round_q == last_round);
            state_d   = StCorrLow;
          end else begin
            state_d = StCorrRead;
          end
        end else if (round_q == last_round) begin
          push_frame.last = 1'b1;
          col_d = '0;
          state_d = StIdle;
        end else begin
          col_d   = '0;
          round_d = round_q + 1'b1;
          state_d = StRound;
        end
      end

      default: begin
        state_d = StIdle;
      end
    endcase
  end

  // Drive the relay read port
  assign rd_o = obs_read | corr_read;
  assign rd_ctx_o = result_q.ctx;
  assign rd_col_o = corr_read && (state_q == StCorrHigh) ? col_q + 1'b1 : col_q;

  // Drop lanes outside the code
  always_comb begin
    for (int unsigned round = 0; round < WinRounds; round++) begin
      hard[round] = rd_data_i[round] & lane_mask;
    end
  end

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
        terms[lane] = hard[round][lane] ? obs_line[lane*ObsW+:ObsW] : '0;
      end
      obs_sum[round] = obs_acc_q[round] ^ xor_tree(terms);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      col_q          <= '0;
      round_q        <= '0;
      obs_data_q     <= 1'b0;
      patch_valid_q  <= 1'b0;
      release_pipe_q <= '0;
      open_q         <= 1'b0;
      cfg_word_q     <= '0;
    end else if (run_i) begin
      state_q        <= StIdle;
      col_q          <= '0;
      round_q        <= '0;
      obs_data_q     <= 1'b0;
      patch_valid_q  <= 1'b0;
      release_pipe_q <= '0;
      open_q         <= 1'b0;
    end else begin
      state_q        <= state_d;
      col_q          <= col_d;
      round_q        <= round_d;
      obs_data_q     <= obs_read;
      patch_valid_q  <= obs_data_q;
      release_pipe_q <= {release_pipe_q[1:0], last_read};
      if (accept) begin
        open_q <= 1'b1;
      end else if (release_pipe_q[2]) begin
        open_q <= 1'b0;
      end
      if (cfg_obs) begin
        cfg_word_q <= cfg_write_i.word + 1'b1;
      end
    end
  end

  // Capture the window and the read data
  always_ff @(posedge clk_i) begin
    if (accept) begin
      result_q   <= result_i;
      debug_q    <= debug_i;
      escalate_q <= result_i.flags.unconverged & esc_enable_i;
    end
    if (accept) begin
      obs_acc_q <= '0;
    end else if (obs_data_q) begin
      obs_acc_q <= obs_sum;
    end
    if (obs_read) begin
      data_col_q <= col_q;
    end
    if (obs_data_q) begin
      patch_col_q <= data_col_q;
      patch_data_q.word <= forward ? hard[0] ^ hard[1] ^ hard[2] ^ hard[3] : hard[3];
      patch_data_q.late <= forward ? hard[1] ^ hard[2] ^ hard[3] : '0;
    end
    if (state_q == StCorrLow) begin
      corr_high_q <= HalfW'((2 * HalfW)'(hard[round_q]) >> HalfW);
    end
  end

  assign patch_valid_o      = patch_valid_q;
  assign patch_ctx_o        = result_q.ctx;
  assign patch_col_o        = patch_col_q;
  assign patch_data_o       = patch_data_q;

  // Release after the last read has landed and the last patch has gone
  assign release_valid_o    = release_pipe_q[2];
  assign release_ctx_o      = result_q.ctx;
  assign release_escalate_o = escalate_q;

  always_comb begin
    release_header_o             = '0;
    release_header_o.flags       = flags;
    release_header_o.basis       = result_q.ctx;
    release_header_o.iterations  = result_q.iterations;
    release_header_o.legs        = result_q.legs;
    release_header_o.rounds      = result_q.window.rounds;
    release_header_o.first_round = result_q.window.first_round;
    release_header_o.window      = result_q.window.index;
  end

  // Write and read the frame FIFO
  assign pop  = frm_tvalid_o & frm_tready_i;
  assign head = fifo_q[read_ptr_q];

  always_ff @(posedge clk_i) begin
    if (push) begin
      fifo_q[write_ptr_q] <= push_frame;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (run_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + FifoCountW'(push) - FifoCountW'(pop);
    end
  end

  assign frm_tvalid_o = count_q != '0;
  assign frm_tdata_o = head.data;
  assign frm_tuser_o = head.user;
  assign frm_tlast_o = head.last;

  assign idle_o = (state_q == StIdle) & ~release_busy & (count_q == '0);

  // Frame stream rules
  `KAO_ASSERT_KNOWN(TreadyKnown, frm_tready_i)
  `KAO_ASSERT_KNOWN(TvalidKnown, frm_tvalid_o)
  `KAO_ASSERT(FrameKnown, frm_tvalid_o |-> !$isunknown({frm_tdata_o, frm_tuser_o, frm_tlast_o}))
  `KAO_ASSERT(TvalidHeld, frm_tvalid_o && !frm_tready_i && !run_i |=> frm_tvalid_o)
  `KAO_ASSERT(FrameStable, frm_tvalid_o && !frm_tready_i && !run_i |=> $stable
                           ({frm_tdata_o, frm_tuser_o, frm_tlast_o}))
  `KAO_ASSERT(FifoNoOverflow, push |-> count_q < FifoCountW'(FifoDepth))
  `KAO_ASSERT(FifoCountRange, count_q <= FifoCountW'(FifoDepth))

  // Window hand-over and release
  `KAO_ASSERT_KNOWN(ResultValidKnown, result_valid_i)
  `KAO_ASSERT(ResultKnown, result_valid_i |-> !$isunknown(result_i))
  `KAO_ASSERT(ResultRounds, result_valid_i |-> result_i.window.rounds inside {[1 : WinRounds]})
  `KAO_ASSERT(ResultFinalFlag,
              result_valid_i |-> result_i.flags.final_window == result_i.window.final_window)
  `KAO_ASSERT(ResultHeld, result_valid_i && !result_ready_o && !run_i |=> result_valid_i && $stable
                          (result_i))
  `KAO_ASSERT(OneReleasePerWindow, release_valid_o |-> open_q)
  `KAO_ASSERT(AcceptAfterRelease, accept |-> !open_q || release_valid_o)
  `KAO_ASSERT(PatchInsideWindow, patch_valid_o |-> open_q)
  `KAO_ASSERT(
      RelayLanesInCode,
      state_q inside {StCorrLow} || obs_data_q |-> (rd_data_i & ~{WinRounds{lane_mask}}) == '0)

  // Table loading
  `KAO_ASSERT(ObsWordOrder, cfg_obs |-> cfg_write_i.word == cfg_word_q || cfg_write_i.word == '0)
  `KAO_ASSERT_NEVER(TablePortConflict, cfg_line_done && obs_read)
  `KAO_ASSERT_INIT(LanesPowerOfTwo, Lanes == 2 ** $clog2(Lanes))
  `KAO_ASSERT_KNOWN(CfgValidKnown, cfg_write_i.valid)

endmodule
