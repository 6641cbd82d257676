// Detector FIFO proof harness

module kao_ingress_props
  import kao_pkg::*;
(
    input logic clk_i,

    input logic                  syn_tvalid_i,
    input logic   [SynDataW-1:0] syn_tdata_i,
    input logic                  syn_final_i,
    input logic                  syn_flag_i,
    input logic                  stop_i,
    input basis_e                mem_basis_i,
    input geom_t  [   Bases-1:0] geom_i,
    input logic                  fifo_rd_req_i,
    input basis_e                fifo_rd_basis_i,
    input logic   [  RoundW-1:0] fifo_rd_offset_i,
    input logic   [   Bases-1:0] fifo_free_i,
    input basis_e                watch_basis_i,
    input logic   [  RoundW-1:0] watch_round_i
);

  // Release reset after the first cycle
  logic rst_ni;
  logic reset_done_q = 1'b0;

  always_ff @(posedge clk_i) begin
    reset_done_q <= 1'b1;
  end

  assign rst_ni = reset_done_q;

  // Hold the configuration and the watched round from reset
  basis_e mem_basis_q;
  geom_t [Bases-1:0] geom_q;
  basis_e watch_basis_q;
  logic [RoundW-1:0] watch_round_q;

  always_ff @(posedge clk_i) begin
    if (!reset_done_q) begin
      mem_basis_q <= mem_basis_i;
      geom_q <= geom_i;
      watch_basis_q <= watch_basis_i;
      watch_round_q <= watch_round_i;
    end
  end

  // Send rounds in order, X then Z, or the readout beat at a round start
  // A round may carry the last-round flag on both beats, and only the readout
  // beat may follow it.
  logic [RoundW-1:0] send_round_q;
  basis_e send_basis_q;
  logic send_done_q;
  logic round_seen_q;
  logic flag_x_q;
  logic flag_done_q;
  logic [SynUserW-1:0] tuser;
  logic tlast;
  logic readout_beat;
  logic flag_beat;

  assign readout_beat = send_basis_q == BasisX && (syn_final_i || flag_done_q);
  assign flag_beat = !readout_beat && (send_basis_q == BasisX ? syn_flag_i : flag_x_q);
  assign tuser = {flag_beat, readout_beat, readout_beat ? mem_basis_q : send_basis_q, send_round_q};
  assign tlast = send_basis_q == BasisZ || readout_beat;

  logic tready;
  logic handshake;

  assign handshake = syn_tvalid_i && tready && !send_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_round_q <= '0;
      send_basis_q <= BasisX;
      send_done_q  <= 1'b0;
      round_seen_q <= 1'b0;
      flag_x_q     <= 1'b0;
      flag_done_q  <= 1'b0;
    end else if (handshake) begin
      round_seen_q <= round_seen_q || tlast;
      if (readout_beat) begin
        send_done_q <= 1'b1;
        flag_done_q <= 1'b0;
      end else if (send_basis_q == BasisZ) begin
        send_basis_q <= BasisX;
        send_round_q <= send_round_q + RoundW'(1);
        flag_done_q  <= flag_beat;
      end else begin
        send_basis_q <= BasisZ;
        flag_x_q     <= flag_beat;
      end
    end
  end

  // Count words sent, arrived and freed per basis
  logic [Bases-1:0][RoundW-1:0] sent_q;
  logic [Bases-1:0][RoundW-1:0] arrived_q;
  logic [Bases-1:0][RoundW-1:0] freed_q;
  basis_e sent_basis;

  assign sent_basis = basis_e'(tuser[RoundW]);

  logic arrive_valid;
  basis_e arrive_basis;
  logic [RoundW-1:0] arrive_round;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
      arrived_q <= '0;
      freed_q <= '0;
    end else begin
      for (int unsigned basis = 0; basis < Bases; basis++) begin
        if (handshake && sent_basis == basis_e'(basis)) begin
          sent_q[basis] <= sent_q[basis] + RoundW'(1);
        end
        if (arrive_valid && arrive_basis == basis_e'(basis)) begin
          arrived_q[basis] <= arrived_q[basis] + RoundW'(1);
        end
        if (fifo_free_i[basis]) begin
          freed_q[basis] <= freed_q[basis] + RoundW'(1);
        end
      end
    end
  end

  // Expect the flag to set the last round of the other basis only
  basis_e other_basis;
  logic stop_seen_q;
  logic flag_hit_q;
  logic [RoundW-1:0] flag_round_q;

  assign other_basis = basis_e'(!mem_basis_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_seen_q  <= 1'b0;
      flag_hit_q   <= 1'b0;
      flag_round_q <= '0;
    end else begin
      if (stop_i) begin
        stop_seen_q <= 1'b1;
      end
      if (handshake && flag_beat && sent_basis == other_basis && !stop_seen_q && !flag_hit_q) begin
        flag_hit_q   <= 1'b1;
        flag_round_q <= send_round_q;
      end
    end
  end

  // Expect STOP to set the last round received in each basis that has none yet
  // A beat accepted together with STOP counts as received.
  logic [Bases-1:0] sent_now;
  logic [Bases-1:0] stop_applies;
  logic [Bases-1:0] any_sent_q;
  logic [Bases-1:0] stop_set_q;
  logic [Bases-1:0] stop_empty_q;
  logic [Bases-1:0][RoundW-1:0] stop_round_q;
  logic [Bases-1:0] last_valid;

  for (genvar basis = 0; basis < Bases; basis++) begin : g_stop
    assign sent_now[basis] = handshake && sent_basis == basis_e'(basis);
    assign stop_applies[basis] = stop_i && !last_valid[basis] && !(handshake && readout_beat) &&
        !(sent_now[basis] && flag_beat && basis_e'(basis) == other_basis);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        any_sent_q[basis] <= 1'b0;
        stop_set_q[basis] <= 1'b0;
        stop_empty_q[basis] <= 1'b0;
        stop_round_q[basis] <= '0;
      end else begin
        if (sent_now[basis]) begin
          any_sent_q[basis] <= 1'b1;
        end
        if (stop_applies[basis]) begin
          stop_set_q[basis] <= 1'b1;
          stop_empty_q[basis] <= !any_sent_q[basis] && !sent_now[basis];
          stop_round_q[basis] <= sent_q[basis] + RoundW'(sent_now[basis]) - RoundW'(1);
        end
      end
    end
  end

  // Read and free only arrived rounds, as the window does
  logic [RoundW-1:0] read_round;

  assign read_round = freed_q[fifo_rd_basis_i] + fifo_rd_offset_i;

  always_comb begin
    if (rst_ni) begin
      for (int unsigned basis = 0; basis < Bases; basis++) begin
        assume (!fifo_free_i[basis] || arrived_q[basis] != freed_q[basis]);
      end
      assume (!fifo_rd_req_i ||
              fifo_rd_offset_i < arrived_q[fifo_rd_basis_i] - freed_q[fifo_rd_basis_i]);
      assume (!syn_final_i || send_round_q != '0);
    end
  end

  logic fifo_rd_gnt;
  logic [DetW-1:0] fifo_rd_data;
  logic fifo_rd_err;
  ecc_report_t ecc;
  logic [Bases-1:0] last_empty;
  logic [Bases-1:0][RoundW-1:0] last_round;
  logic readout;
  logic [Bases-1:0][FifoLevelW-1:0] fifo_level;
  logic backpressure;
  logic overflow;
  logic seq_err;
  logic halted;
  logic round_done;
  logic [3:0] sram_access;

  kao_ingress u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .syn_tvalid_i   (syn_tvalid_i && !send_done_q),
      .syn_tready_o   (tready),
      .syn_tdata_i    (syn_tdata_i),
      .syn_tuser_i    (tuser),
      .syn_tlast_i    (tlast),
      .run_i          (1'b0),
      .stop_i         (stop_i),
      .running_i      (1'b1),
      .nostall_i      (1'b0),
      .mem_basis_i    (mem_basis_q),
      .geom_i         (geom_q),
      .arrive_valid_o (arrive_valid),
      .arrive_basis_o (arrive_basis),
      .arrive_round_o (arrive_round),
      .last_valid_o   (last_valid),
      .last_empty_o   (last_empty),
      .last_round_o   (last_round),
      .readout_o      (readout),
      .fifo_rd_req_i  (fifo_rd_req_i),
      .fifo_rd_basis_i(fifo_rd_basis_i),
      .fifo_rd_round_i(read_round),
      .fifo_rd_gnt_o  (fifo_rd_gnt),
      .fifo_rd_data_o (fifo_rd_data),
      .fifo_rd_err_o  (fifo_rd_err),
      .fifo_free_i    (fifo_free_i),
      .fifo_level_o   (fifo_level),
      .backpressure_o (backpressure),
      .overflow_o     (overflow),
      .seq_err_o      (seq_err),
      .halted_o       (halted),
      .round_done_o   (round_done),
      .sram_access_o  (sram_access),
      .ecc_o          (ecc)
  );

  // Record the word written for the watched round
  // Its read data comes out of the check stage two cycles after the grant.
  localparam int unsigned CheckW = secded_check_width(DetW, EccSegmentW);

  logic watch_written_q;
  logic [DetW-1:0] watch_word_q;
  logic [CheckW-1:0] watch_check;
  logic watch_grant_q;
  logic watch_read_q;

  kao_secded_enc #(
      .DataWidth(DetW)
  ) u_watch_check (
      .data_i (watch_word_q),
      .check_o(watch_check)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_written_q <= 1'b0;
      watch_word_q <= '0;
      watch_grant_q <= 1'b0;
      watch_read_q <= 1'b0;
    end else begin
      if (u_dut.ram_write && u_dut.hold_basis_q == watch_basis_q &&
          u_dut.hold_round_q == watch_round_q) begin
        watch_written_q <= 1'b1;
        watch_word_q <= u_dut.hold_data_q;
      end
      watch_grant_q <= fifo_rd_gnt && fifo_rd_basis_i == watch_basis_q &&
          read_round == watch_round_q;
      watch_read_q <= watch_grant_q;
    end
  end

  // Check the FIFO
  logic [Bases-1:0][RoundW-1:0] level;

  always_comb begin
    for (int unsigned basis = 0; basis < Bases; basis++) begin
      level[basis] = sent_q[basis] - freed_q[basis];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned basis = 0; basis < Bases; basis++) begin
        // LevelInRange in the RTL
        assert (level[basis] <= RoundW'(FifoRounds));
        assert (fifo_level[basis] == FifoLevelW'(level[basis]));
        // No RTL counterpart: words arrive in order, none lost or repeated
        assert (sent_q[basis] - arrived_q[basis] <= RoundW'(2));
        assert (arrived_q[basis] - freed_q[basis] <= level[basis]);
        if (arrive_valid && arrive_basis == basis_e'(basis)) begin
          assert (arrive_round == arrived_q[basis]);
        end
      end
      // No RTL counterpart: the flag sets the last round of the other basis
      if (flag_hit_q) begin
        flag_sets_other :
        assert (last_valid[other_basis] && !last_empty[other_basis] &&
                last_round[other_basis] == flag_round_q);
      end
      // MemoryLastNotFlagged in the RTL, no counterpart for the other basis
      if (!stop_seen_q && !send_done_q) begin
        flag_spares_memory : assert (!last_valid[mem_basis_q]);
        if (!flag_hit_q) begin
          flag_only_sets : assert (!last_valid[other_basis]);
        end
      end
      // No RTL counterpart: STOP sets the rounds received
      for (int unsigned basis = 0; basis < Bases; basis++) begin
        if (stop_set_q[basis]) begin
          assert (last_valid[basis] && last_empty[basis] == stop_empty_q[basis] &&
                  last_round[basis] == stop_round_q[basis]);
        end
      end
      // StallOverflow in the RTL
      no_overflow : assert (!overflow);
      no_sequence_error : assert (!seq_err);
      // No RTL counterpart: the watched round reads back as written
      watch_read_back :
      assert (!(watch_read_q && watch_written_q) || fifo_rd_data == watch_word_q && !fifo_rd_err);
    end
  end

  // Strengthen the induction with the ingress state
  localparam int unsigned FifoAddrFullW = FifoAddrW + 1;

  logic [FifoAddrFullW-1:0] watch_addr;
  logic watch_stored;

  assign watch_addr = {watch_basis_q, watch_round_q[FifoAddrW-1:0]};
  assign watch_stored = watch_round_q - freed_q[watch_basis_q] <
      u_dut.stored_q[watch_basis_q] - freed_q[watch_basis_q];

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      expect_matches :
      assert (u_dut.expect_round_q == send_round_q + RoundW'(send_done_q) &&
                               u_dut.expect_basis_q == send_basis_q &&
                               u_dut.first_round_q == !round_seen_q &&
                               u_dut.readout_seen_q == send_done_q && !u_dut.halted_q);
      flag_matches : assert (u_dut.flag_x_q == flag_x_q && u_dut.flag_seen_q == flag_done_q);
      for (int unsigned basis = 0; basis < Bases; basis++) begin
        assert (u_dut.accepted_q[basis] == sent_q[basis]);
        assert (u_dut.freed_q[basis] == freed_q[basis]);
        // LevelMatches
        assert (u_dut.level_q[basis] == FifoLevelW'(sent_q[basis] - freed_q[basis]));
        assert (u_dut.stored_q[basis] == arrived_q[basis] +
                RoundW'(arrive_valid && arrive_basis == basis_e'(basis)));
        assert (sent_q[basis] == u_dut.stored_q[basis] +
                RoundW'(u_dut.hold_valid_q && u_dut.hold_basis_q == basis_e'(basis)));
      end
      sent_x_counted :
      assert (sent_q[BasisX] == send_round_q + RoundW'(send_basis_q == BasisZ) +
                               RoundW'(send_done_q && mem_basis_q == BasisX));
      sent_z_counted :
      assert (sent_q[BasisZ] == send_round_q + RoundW'(send_done_q && mem_basis_q == BasisZ));
      first_round_counted : assert (round_seen_q || (send_round_q == '0 && !send_done_q));
      done_at_start : assert (!send_done_q || send_basis_q == BasisX);
      any_round_matches : assert (u_dut.any_round_q == any_sent_q);
      hold_is_next :
      assert (!u_dut.hold_valid_q || u_dut.hold_round_q == u_dut.stored_q[u_dut.hold_basis_q]);
      arrival_is_last :
      assert (!arrive_valid || arrive_round + RoundW'(1) == u_dut.stored_q[arrive_basis]);
      watch_in_ram :
      assert (!(watch_written_q && watch_stored) ||
                             u_dut.u_fifo.g_flops.mem_q[watch_addr] == {watch_check, watch_word_q});
      watch_in_check :
      assert (!(watch_grant_q && watch_written_q) ||
                              u_dut.u_fifo.g_flops.rdata_q == {watch_check, watch_word_q});
      watch_not_early : assert (watch_written_q || !watch_stored);
    end
  end

endmodule
