// Window buffer ownership proof harness

module kao_window_props
  import kao_pkg::*;
(
    input logic clk_i,

    input logic                                    run_i,
    input basis_e                                  mem_basis_i,
    input geom_t       [    Bases-1:0]             geom_i,
    input base_table_t [    Bases-1:0]             table_i,
    input logic        [DeadlineW-1:0]             deadline_i,
    input logic                                    esc_enable_i,
    input logic        [   BlockW:0]               running_blocks_i,
    input logic                                    esc_ready_i,
    input logic                                    arrive_valid_i,
    input basis_e                                  arrive_basis_i,
    input logic        [    Bases-1:0]             last_set_i,
    input logic        [    Bases-1:0]             last_empty_i,
    input logic        [    Bases-1:0][RoundW-1:0] last_round_i,
    input logic                                    readout_i,
    input logic                                    fifo_rd_gnt_i,
    input logic        [     DetW-1:0]             fifo_rd_data_i,
    input logic                                    fifo_rd_err_i,
    input logic        [    Bases-1:0]             win_ready_i,
    input logic                                    syn_rd_i,
    input logic                                    syn_rd_ctx_i,
    input logic        [   LayerW-1:0]             syn_rd_layer_i,
    input logic                                    patch_valid_i,
    input logic                                    patch_ctx_i,
    input logic        [     ColW-1:0]             patch_col_i,
    input patch_word_t                             patch_data_i,
    input logic                                    release_valid_i,
    input logic                                    release_ctx_i,
    input logic                                    release_escalate_i,
    input esc_header_t                             release_header_i,
    input logic                                    release_debug_i
);

  // Release reset after the first cycle
  logic rst_ni;
  logic reset_done_q = 1'b0;

  always_ff @(posedge clk_i) begin
    reset_done_q <= 1'b1;
  end

  assign rst_ni = reset_done_q;

  // Hold the configuration from reset
  basis_e mem_basis_q;
  geom_t [Bases-1:0] geom_q;
  base_table_t [Bases-1:0] table_q;

  always_ff @(posedge clk_i) begin
    if (!reset_done_q) begin
      mem_basis_q <= mem_basis_i;
      geom_q <= geom_i;
      table_q <= table_i;
    end
  end

  // Deliver rounds in order per basis, as the ingress does
  logic [Bases-1:0][RoundW-1:0] arrived_q;
  logic [Bases-1:0][RoundW-1:0] freed_q;
  logic [Bases-1:0] last_valid_q;
  logic [Bases-1:0] last_empty_q;
  logic [Bases-1:0][RoundW-1:0] last_round_q;
  logic [Bases-1:0] fifo_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
      freed_q <= '0;
      last_valid_q <= '0;
      last_empty_q <= '0;
      last_round_q <= '0;
    end else if (run_i) begin
      arrived_q <= '0;
      freed_q <= '0;
      last_valid_q <= '0;
      last_empty_q <= '0;
      last_round_q <= '0;
    end else begin
      for (int unsigned basis = 0; basis < Bases; basis++) begin
        if (arrive_valid_i && arrive_basis_i == basis_e'(basis)) begin
          arrived_q[basis] <= arrived_q[basis] + RoundW'(1);
        end
        if (fifo_free[basis]) begin
          freed_q[basis] <= freed_q[basis] + RoundW'(1);
        end
        // Set the last round once and hold it until the next run
        if (last_set_i[basis] && !last_valid_q[basis]) begin
          last_valid_q[basis] <= 1'b1;
          last_empty_q[basis] <= last_empty_i[basis];
          last_round_q[basis] <= last_round_i[basis];
        end
      end
    end
  end

  // Track the window each ctx holds
  logic [Bases-1:0] owned_q;
  logic [Bases-1:0] owned_buffer_q;
  logic [Bases-1:0] win_valid;
  window_t [Bases-1:0] win;
  logic [Bases-1:0] handover;

  assign handover = win_valid & win_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      owned_buffer_q <= '0;
    end else if (run_i) begin
      owned_q <= '0;
    end else begin
      for (int unsigned ctx = 0; ctx < Bases; ctx++) begin
        if (handover[ctx]) begin
          owned_q[ctx] <= 1'b1;
          owned_buffer_q[ctx] <= win[ctx].index[0];
        end else if (release_valid_i && release_ctx_i == ctx[0]) begin
          owned_q[ctx] <= 1'b0;
        end
      end
    end
  end

  logic fifo_rd_req;
  basis_e fifo_rd_basis;
  logic [RoundW-1:0] fifo_rd_round;
  logic [Bases-1:0][WinRounds-1:0] round_nonzero;
  logic [Bases-1:0] deadline_hit;
  logic [Lanes-1:0] syn_rd_data;
  esc_beat_t esc;
  logic latency_valid;
  logic [TimeW-1:0] latency;
  logic drained;

  kao_window u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .run_i             (run_i),
      .mem_basis_i       (mem_basis_q),
      .geom_i            (geom_q),
      .table_i           (table_q),
      .deadline_i        (deadline_i),
      .running_blocks_i  (running_blocks_i),
      .esc_enable_i      (esc_enable_i),
      .arrive_valid_i    (arrive_valid_i),
      .arrive_basis_i    (arrive_basis_i),
      .arrive_round_i    (arrived_q[arrive_basis_i]),
      .last_valid_i      (last_valid_q),
      .last_empty_i      (last_empty_q),
      .last_round_i      (last_round_q),
      .readout_i         (readout_i),
      .fifo_rd_req_o     (fifo_rd_req),
      .fifo_rd_basis_o   (fifo_rd_basis),
      .fifo_rd_round_o   (fifo_rd_round),
      .fifo_rd_gnt_i     (fifo_rd_gnt_i),
      .fifo_rd_data_i    (fifo_rd_data_i),
      .fifo_rd_err_i     (fifo_rd_err_i),
      .fifo_free_o       (fifo_free),
      .win_valid_o       (win_valid),
      .win_o             (win),
      .win_ready_i       (win_ready_i),
      .round_nonzero_o   (round_nonzero),
      .deadline_hit_o    (deadline_hit),
      .syn_rd_i          (syn_rd_i),
      .syn_rd_ctx_i      (syn_rd_ctx_i),
      .syn_rd_layer_i    (syn_rd_layer_i),
      .syn_rd_data_o     (syn_rd_data),
      .patch_valid_i     (patch_valid_i),
      .patch_ctx_i       (patch_ctx_i),
      .patch_col_i       (patch_col_i),
      .patch_data_i      (patch_data_i),
      .release_valid_i   (release_valid_i),
      .release_ctx_i     (release_ctx_i),
      .release_escalate_i(release_escalate_i),
      .release_header_i  (release_header_i),
      .release_debug_i   (release_debug_i),
      .esc_o             (esc),
      .esc_ready_i       (esc_ready_i),
      .latency_valid_o   (latency_valid),
      .latency_o         (latency),
      .drained_o         (drained)
  );

  // Constrain the ingress and commit side to their handshakes
  always_comb begin
    if (rst_ni) begin
      assume (!fifo_rd_gnt_i || fifo_rd_req);
      // The ingress holds at most FifoRounds unfreed rounds per basis
      assume (!arrive_valid_i ||
              arrived_q[arrive_basis_i] - freed_q[arrive_basis_i] < RoundW'(FifoRounds));
      assume (!release_valid_i || owned_q[release_ctx_i]);
      assume (!release_valid_i || !run_i);
      assume (!patch_valid_i || u_dut.walk_done[patch_ctx_i]);
      assume (!syn_rd_i || owned_q[syn_rd_ctx_i]);
    end
  end

  // Check buffer ownership and FIFO use
  // LoadWhileDecoding, PatchWhileDecoding and ReturnWhileDecoding in
  // kao_window_store check the same against the window's own state; here the
  // owner is the consumer.
  for (genvar basis = 0; basis < Bases; basis++) begin : g_check
    logic load_write;
    logic patch_write;
    logic return_write;

    assign load_write = u_dut.write_pending_q && u_dut.write_basis_q == basis_e'(basis) &&
        u_dut.write_buffer_q == owned_buffer_q[basis];
    assign patch_write = u_dut.walk_apply_valid[basis] &&
        u_dut.walk_target[basis] == owned_buffer_q[basis];
    assign return_write = u_dut.g_basis[basis].u_store.return_now &&
        u_dut.return_buffer[basis] == owned_buffer_q[basis];

    always_ff @(posedge clk_i) begin
      if (rst_ni && !run_i) begin
        if (owned_q[basis]) begin
          no_load : assert (!load_write);
          no_patch : assert (!patch_write);
          no_return : assert (!return_write);
        end
        // ReleaseAfterReturn in kao_window_store
        return_before_release :
        assert (!(release_valid_i && release_ctx_i == basis[0] && u_dut.return_pending[basis]));
        // FreeAhead and FreeAfterLoad in the RTL
        free_after_arrival : assert (!fifo_free[basis] || arrived_q[basis] != freed_q[basis]);
      end
    end
  end

  // Strengthen the induction with the window and buffer state
  // Each assertion names its RTL counterpart in kao_window or kao_window_store.
  // The ones on owned_q, arrived_q and freed_q tie harness state to the block
  // and have none.
  localparam logic [RoundW-1:0] RoundHalf = RoundW'(1) << (RoundW - 1);

  for (genvar basis = 0; basis < Bases; basis++) begin : g_strengthen
    logic [WindowW-1:0] window;
    logic current;
    logic offer;
    logic decoding;
    logic return_pending;
    logic return_buffer;
    logic [RoundW-1:0] free_round;
    logic [WindowW-1:0] other_window;

    assign window = u_dut.window_q[basis];
    assign current = window[0];
    assign offer = u_dut.offer_q[basis];
    assign decoding = u_dut.decoding_q[basis];
    assign return_pending = u_dut.return_pending[basis];
    assign return_buffer = u_dut.return_buffer[basis];
    assign free_round = u_dut.free_round_q[basis];
    assign other_window = return_pending ? window - WindowW'(1) : window + WindowW'(1);

    always_ff @(posedge clk_i) begin
      if (rst_ni && !run_i) begin
        // No RTL counterpart
        owned_is_decoding : assert (owned_q[basis] == decoding);
        owned_buffer_current : assert (!decoding || owned_buffer_q[basis] == current);
        freed_matches : assert (free_round == freed_q[basis]);
        arrived_matches :
        assert (u_dut.arrived_any_q[basis] ?
                u_dut.arrived_last_q[basis] + RoundW'(1) == arrived_q[basis] :
                arrived_q[basis] == '0 && freed_q[basis] == '0);
        arrived_bounded : assert (arrived_q[basis] - freed_q[basis] <= RoundW'(FifoRounds));

        // OfferWhileDecoding
        assert (!(offer && decoding));
        // CurrentBufferWindow and OtherBufferWindow
        assert (u_dut.buffer_window[basis][current] == window);
        assert (u_dut.buffer_window[basis][!current] == other_window);
        // WalkIntoNextWindow
        assert (u_dut.walk_done[basis] ||
                (u_dut.walk_target[basis] == current && !offer && !decoding));
        // ReturnOfOtherBuffer
        assert (!return_pending || (return_buffer != current && !offer && !decoding));
        // LoadWhileDecoding
        assert (!(u_dut.load_pending_q && u_dut.load_basis_q == basis_e'(basis) &&
                  (offer || decoding) && u_dut.load_buffer_q == current));
        assert (!(u_dut.write_pending_q && u_dut.write_basis_q == basis_e'(basis) &&
                  (offer || decoding) && u_dut.write_buffer_q == current));
        // FreeInsideWindow and FreeBeforeReturn
        assert ({window, 2'b00} + RoundW'(WinRounds) - free_round < RoundHalf);
        assert (!return_pending || {window + WindowW'(1), 2'b00} - free_round < RoundHalf);
        // OfferedWindowLoaded
        assert (!(offer || decoding) || u_dut.loaded[basis][current] != '0);
        // FreeNearWindow
        assert (free_round + RoundW'(FifoRounds + CommitRounds) - {window, 2'b00} < RoundHalf);
        // FreeCompareBelowHalf, which also shows that the free test gives the
        // same result with <= in place of its < RoundHalf
        free_compare : assert (!u_dut.arrived_any_q[basis] ||
                               u_dut.arrived_last_q[basis] - free_round != RoundHalf);
        for (int unsigned index = 0; index < 2; index++) begin
          // AssignedUnlessReturning
          assert (u_dut.assigned[basis][index] == !(return_pending && return_buffer == index[0]));
          // NextRoundMatches and LoadedAtMostWindow
          assert (u_dut.next_round[basis][index] ==
                  {u_dut.buffer_window[basis][index], 2'b00} + RoundW'(u_dut.loaded[basis][index]));
          assert (u_dut.loaded[basis][index] <= 4'(WinRounds));
          // FreeBehindLoad
          assert (u_dut.next_round[basis][index] - free_round < RoundHalf);
          // LoadedArrived
          assert (u_dut.loaded[basis][index] == '0 ||
                  arrived_q[basis] - u_dut.next_round[basis][index] < RoundHalf);
        end
      end
    end
  end

  // ReadStoredRound in the ingress checks the same
  always_ff @(posedge clk_i) begin
    if (rst_ni && !run_i) begin
      read_arrived :
      assert (!fifo_rd_req || fifo_rd_round - freed_q[fifo_rd_basis] <
                             arrived_q[fifo_rd_basis] - freed_q[fifo_rd_basis]);
    end
  end

endmodule
