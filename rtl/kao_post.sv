// Posterior banks and edge datapath

`include "kao_assert.svh"

module kao_post
  import kao_pkg::*;
  import kao_post_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input geom_t [     Bases-1:0] geom_i,
    input logic  [BeatCountW-1:0] max_beats_i,

    // Issue, stage 0
    input beat_t beat_i,

    // Layer syndrome read port
    output logic              syn_rd_o,
    output ctx_t              syn_rd_ctx_o,
    output logic [LayerW-1:0] syn_rd_layer_o,
    input  logic [ Lanes-1:0] syn_rd_data_i,

    // Old messages, stage 1
    input cmsg_word_t msg_rd_data_i,

    // Injection operands, stage 1
    input logic [   PriorWordW-1:0]            inj_prior_i,
    input logic [   PriorWordW-1:0]            inj_prior1_i,
    input logic [        Slots-1:0][Lanes-1:0] inj_cond_i,
    input logic [StrengthWordW-1:0]            inj_strength_i,

    // Check-node unit
    output cnu_in_t  cnu_o,
    input  cnu_out_t cnu_i,

    // Convergence
    output parity_ev_t                parity_o,
    output write_ev_t                 write_o,
    input  logic       [Contexts-1:0] drop_i,

    // Hard decisions of pass beats
    output hard_beat_t hard_o,

    // Read checks
    output ecc_report_t                ecc_o,
    output logic        [Contexts-1:0] store_err_o,

    // Activity, by the block of each access's beat
    output logic [Blocks-1:0][4:0] sram_access_o
);

  // Store words with even parity per 64 data bits above the data
  localparam int unsigned BankParityW = (PostWordW + EccSegmentW - 1) / EccSegmentW;
  localparam int unsigned BankWordW = PostWordW + BankParityW;
  localparam int unsigned LinePostDataW = $bits(post_beat_t);
  localparam int unsigned LinePostParityW = (LinePostDataW + EccSegmentW - 1) / EccSegmentW;
  localparam int unsigned LinePostWordW = LinePostDataW + LinePostParityW;
  localparam int unsigned LineMsgDataW = $bits(edge_line_t);
  localparam int unsigned LineMsgParityW = (LineMsgDataW + EccSegmentW - 1) / EccSegmentW;
  localparam int unsigned LineMsgWordW = LineMsgDataW + LineMsgParityW;

  // Beat positions after stage 5
  // late_q[k] holds the beat in stage k and tail_q[k] the beat in stage W - k.
  localparam int unsigned LateFirst = StageCnuBeat;
  localparam int unsigned LateLast = WriteLatencyMax - TailLast - 1;
  localparam int unsigned TapFirst = WriteLatencyMax - MaxBeats + 1 - TailLast - 1;
  localparam int unsigned StageCnuOut = StageQ + 1 + CnuLatency;

  // Decode the write latency into a tap
  logic [WriteLatencyW-1:0] write_latency_cfg;
  logic [LateLast:TapFirst] tap_select;

  assign write_latency_cfg = write_latency(max_beats_i);

  for (genvar stage = TapFirst; stage <= LateLast; stage++) begin : g_tap
    assign tap_select[stage] = write_latency_cfg == WriteLatencyW'(stage + TailLast + 1);
  end

  // Beat descriptors
  late_t late_first;
  late_t [LateLast:LateFirst+1] late_q;
  late_t [LateLast:LateFirst] late_stage;
  late_t late_tap;
  tail_t tail_q;

  // Issue bank and syndrome reads in stage 0
  // The beat arrives late from kao_sched, so a candidate address is formed for
  // every context and kind first, each a constant added to the column, and the
  // context and kind only select among them.
  logic [Slots-1:0] bank_read;
  logic [Slots-1:0][BankAddrW-1:0] bank_raddr;
  logic [Slots-1:0][PostWordW-1:0] bank_rdata;
  logic [Slots-1:0] bank_write;
  logic [Slots-1:0][BankAddrW-1:0] bank_waddr_q;
  post_beat_t write_data;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      logic [1:0][Contexts-1:0][BankAddrW-1:0] address;
      for (int unsigned ctx = 0; ctx < Contexts; ctx++) begin
        address[0][ctx] = bank_address(CtxW'(ctx), beat_i.col);
        address[1][ctx] = bank_address(CtxW'(ctx), beat_i.slot[slot].col);
      end
      bank_read[slot] = beat_i.valid && beat_i.slot[slot].valid &&
          !(beat_i.kind == BeatInject && !beat_i.restart);
      bank_raddr[slot] = address[is_layer(beat_i.kind)][beat_i.ctx];
    end
  end

  assign syn_rd_o       = beat_i.valid && is_layer(beat_i.kind) && beat_i.first;
  assign syn_rd_ctx_o   = beat_i.ctx;
  assign syn_rd_layer_o = beat_i.layer;

  // Run the forward path, stages 1 to 5
  logic line_p_write_ahead;
  logic line_r_write_ahead;
  post_beat_t line_p_wdata;
  edge_line_t line_r_wdata;

  kao_post_fwd u_fwd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .geom_i        (geom_i),
      .beat_i        (beat_i),
      .bank_rdata_i  (bank_rdata),
      .msg_rd_data_i (msg_rd_data_i),
      .syn_rd_data_i (syn_rd_data_i),
      .inj_prior_i   (inj_prior_i),
      .inj_prior1_i  (inj_prior1_i),
      .inj_cond_i    (inj_cond_i),
      .inj_strength_i(inj_strength_i),
      .line_p_write_o(line_p_write_ahead),
      .line_p_wdata_o(line_p_wdata),
      .line_r_write_o(line_r_write_ahead),
      .line_r_wdata_o(line_r_wdata),
      .cnu_o         (cnu_o),
      .parity_o      (parity_o),
      .hard_o        (hard_o),
      .late_o        (late_first)
  );

  assign late_stage = {late_q, late_first};

  // Address the line stores by a free-running index
  // A beat writes at the index of its stage 2 and reads the old message back
  // in stage W-6 and the old posterior in stage W-3. The stores register their
  // controls, so every enable and address below is formed one cycle early.
  logic [LineAddrW-1:0] line_index_q;
  logic [LineAddrW-1:0] line_index_next;
  logic [LineAddrW-1:0] line_r_raddr_ahead;
  logic [LineAddrW-1:0] line_p_raddr_ahead;
  logic line_r_read_ahead;
  logic line_p_read_ahead;
  logic [Blocks-1:0][2:0] line_count_d;
  logic [Blocks-1:0][2:0] line_count_q;
  post_beat_t line_p_rdata;
  edge_line_t line_r_rdata;
  logic [LinePostWordW-1:0] line_p_rword;
  logic [LineMsgWordW-1:0] line_r_rword;
  logic [LinePostParityW-1:0] line_p_wparity;
  logic [LineMsgParityW-1:0] line_r_wparity;
  logic [LinePostParityW-1:0] line_p_rparity;
  logic [LineMsgParityW-1:0] line_r_rparity;

  assign line_index_next    = line_index_q + LineAddrW'(1);
  assign line_r_raddr_ahead = line_index_q - (write_latency_cfg - WriteLatencyW'(9));
  assign line_p_raddr_ahead = line_index_q - (write_latency_cfg - WriteLatencyW'(6));

  // Store parity above the data of both line stores
  kao_parity #(
      .DataWidth   (LinePostDataW),
      .SegmentWidth(EccSegmentW)
  ) u_line_post_wparity (
      .data_i  (line_p_wdata),
      .parity_o(line_p_wparity)
  );

  kao_parity #(
      .DataWidth   (LineMsgDataW),
      .SegmentWidth(EccSegmentW)
  ) u_line_msg_wparity (
      .data_i  (line_r_wdata),
      .parity_o(line_r_wparity)
  );

  kao_ram_1r1w #(
      .Depth          (LineDepth),
      .Width          (LinePostWordW),
      .RegisterControl(1'b1)
  ) u_line_post (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (line_p_read_ahead),
      .raddr_i(line_p_raddr_ahead),
      .rdata_o(line_p_rword),
      .we_i   (line_p_write_ahead),
      .waddr_i(line_index_next),
      .wdata_i({line_p_wparity, line_p_wdata})
  );

  kao_ram_1r1w #(
      .Depth          (LineDepth),
      .Width          (LineMsgWordW),
      .RegisterControl(1'b1)
  ) u_line_msg (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (line_r_read_ahead),
      .raddr_i(line_r_raddr_ahead),
      .rdata_o(line_r_rword),
      .we_i   (line_r_write_ahead),
      .waddr_i(line_index_next),
      .wdata_i({line_r_wparity, line_r_wdata})
  );

  assign line_p_rdata = line_p_rword[LinePostDataW-1:0];
  assign line_r_rdata = line_r_rword[LineMsgDataW-1:0];

  // Recompute the parity of both read words
  kao_parity #(
      .DataWidth   (LinePostDataW),
      .SegmentWidth(EccSegmentW)
  ) u_line_post_rparity (
      .data_i  (line_p_rdata),
      .parity_o(line_p_rparity)
  );

  kao_parity #(
      .DataWidth   (LineMsgDataW),
      .SegmentWidth(EccSegmentW)
  ) u_line_msg_rparity (
      .data_i  (line_r_rdata),
      .parity_o(line_r_rparity)
  );

  // Tap the beat in stage W-6, and its valid, kind and context in stage W-7
  logic tap_layer_ahead;
  ctx_t tap_ctx_ahead;

  always_comb begin
    late_tap = '0;
    tap_layer_ahead = 1'b0;
    tap_ctx_ahead = '0;
    for (int unsigned stage = TapFirst; stage <= LateLast; stage++) begin
      if (tap_select[stage]) begin
        late_tap = late_stage[stage];
        tap_layer_ahead = late_stage[stage-1].valid && is_layer(late_stage[stage-1].kind);
        tap_ctx_ahead = late_stage[stage-1].ctx;
      end
    end
  end

  // Enable the reads of stages W-6 and W-3 a cycle ahead
  assign line_r_read_ahead = tap_layer_ahead;
  assign line_p_read_ahead = tail_q[4].valid && writes_back(tail_q[4].kind);

  // Queue the new messages for stage W-4
  logic fifo_pop;
  logic head_valid;
  ctx_t head_ctx;
  logic [LayerW-1:0] head_layer;
  cmsg_word_t head_msg;

  assign fifo_pop = tail_q[4].valid && is_layer(tail_q[4].kind) && tail_q[4].last;

  // Push on the expected arrival of the message, with the layer from the beat
  // The valid, context and layer of kao_cnu also drive the message store
  // macros and arrive late, so they are left to the assertions.
  logic cnu_due;
  cnu_out_t fifo_push;

  assign cnu_due = late_stage[StageCnuOut].valid && is_layer(
      late_stage[StageCnuOut].kind
  ) && late_stage[StageCnuOut].last;

  always_comb begin
    fifo_push       = cnu_i;
    fifo_push.valid = cnu_due;
    fifo_push.ctx   = late_stage[StageCnuOut].ctx;
    fifo_push.layer = late_stage[StageCnuOut].layer;
  end

  kao_post_fifo u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (fifo_push),
      .pop_i       (fifo_pop),
      .head_valid_o(head_valid),
      .head_ctx_o  (head_ctx),
      .head_layer_o(head_layer),
      .head_msg_o  (head_msg)
  );

  // Run the write-back path, stages W-5 to W-1
  kao_post_back u_back (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .geom_i        (geom_i),
      .tail_i        (tail_q),
      .head_msg_i    (head_msg),
      .line_r_rdata_i(line_r_rdata),
      .line_p_rdata_i(line_p_rdata),
      .write_data_o  (write_data),
      .write_o       (write_o)
  );

  // Write the banks in stage W
  // The slots and addresses are registered in stage W-1. drop_i is sampled in
  // the write cycle, so a verdict that sets it drops the next write-back of the
  // context already.
  logic [Slots-1:0] write_slot_d;
  logic [Slots-1:0] write_slot_q;
  logic [Slots-1:0][BankAddrW-1:0] bank_waddr_d;
  logic [3:0] write_count_d;
  logic [3:0] write_count_q;
  logic write_drop;

  always_comb begin
    write_count_d = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      write_slot_d[slot] = tail_q[1].valid && tail_q[1].slot[slot].valid &&
          !tail_q[1].slot[slot].merge_next && writes_back(tail_q[1].kind);
      bank_waddr_d[slot] = bank_address(
          tail_q[1].ctx, is_layer(tail_q[1].kind) ? tail_q[1].slot[slot].col : tail_q[1].col);
      write_count_d = write_count_d + 4'(write_slot_d[slot]);
    end
  end

  always_ff @(posedge clk_i) begin
    bank_waddr_q <= bank_waddr_d;
  end

  assign write_drop = is_layer(tail_q[0].kind) && drop_i[tail_q[0].ctx];
  assign bank_write = write_slot_q & {Slots{!write_drop}};

  // Instantiate the posterior banks with parity above the data
  logic [Slots-1:0][BankParityW-1:0] bank_wparity;
  logic [Slots-1:0][BankParityW-1:0] bank_rparity;
  logic [Slots-1:0][BankWordW-1:0] bank_rword;
  logic [Slots-1:0][BankParityW-1:0] bank_mismatch;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_bank
    kao_parity #(
        .DataWidth   (PostWordW),
        .SegmentWidth(EccSegmentW)
    ) u_wparity (
        .data_i  (write_data[slot]),
        .parity_o(bank_wparity[slot])
    );

    kao_ram_1r1w #(
        .Depth(BankDepth),
        .Width(BankWordW)
    ) u_bank (
        .clk_i  (clk_i),
        .re_i   (bank_read[slot]),
        .raddr_i(bank_raddr[slot]),
        .rdata_o(bank_rword[slot]),
        .we_i   (bank_write[slot]),
        .waddr_i(bank_waddr_q[slot]),
        .wdata_i({bank_wparity[slot], write_data[slot]})
    );

    assign bank_rdata[slot] = bank_rword[slot][PostWordW-1:0];

    kao_parity #(
        .DataWidth   (PostWordW),
        .SegmentWidth(EccSegmentW)
    ) u_rparity (
        .data_i  (bank_rdata[slot]),
        .parity_o(bank_rparity[slot])
    );

    assign bank_mismatch[slot] = bank_rparity[slot] ^ bank_rword[slot][BankWordW-1:PostWordW];
  end

  // Check every read in the cycle after its data
  // The data path takes each word as read. The mismatch of every parity segment
  // is registered beside it with the context and address of the read, and the
  // report follows one cycle later. Banks report in stage 3, R_old in W - 3 and
  // P_old in W. Every register below is reloaded in every engine cycle, and the
  // engine clock runs at least 4 cycles past the last write-back, so the report
  // and store_err_o are zero whenever that clock stops.
  logic [Slots-1:0] bank_data_valid_q;
  logic [Slots-1:0][BankAddrW-1:0] bank_data_addr_q;
  ctx_t bank_data_ctx_q;
  logic line_p_access_q;
  logic line_p_data_valid_q;
  logic line_r_access_q;
  logic line_r_data_valid_q;
  logic [LineAddrW-1:0] line_p_access_addr_q;
  logic [LineAddrW-1:0] line_p_data_addr_q;
  logic [LineAddrW-1:0] line_r_access_addr_q;
  logic [LineAddrW-1:0] line_r_data_addr_q;

  logic [Slots-1:0][BankParityW-1:0] bank_fail_q;
  logic [Slots-1:0][BankAddrW-1:0] bank_fail_addr_q;
  ctx_t bank_fail_ctx_q;
  logic [LinePostParityW-1:0] line_p_fail_q;
  logic [LineAddrW-1:0] line_p_fail_addr_q;
  logic [LineMsgParityW-1:0] line_r_fail_q;
  logic [LineAddrW-1:0] line_r_fail_addr_q;

  // Follow every read to its data cycle, then register its mismatches
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_data_valid_q   <= '0;
      line_p_access_q     <= 1'b0;
      line_p_data_valid_q <= 1'b0;
      line_r_access_q     <= 1'b0;
      line_r_data_valid_q <= 1'b0;
      bank_fail_q         <= '0;
      line_p_fail_q       <= '0;
      line_r_fail_q       <= '0;
    end else begin
      bank_data_valid_q   <= bank_read;
      line_p_access_q     <= line_p_read_ahead;
      line_p_data_valid_q <= line_p_access_q;
      line_r_access_q     <= line_r_read_ahead;
      line_r_data_valid_q <= line_r_access_q;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        bank_fail_q[slot] <= bank_data_valid_q[slot] ? bank_mismatch[slot] : '0;
      end
      line_p_fail_q <= line_p_data_valid_q ? line_p_rparity ^
          line_p_rword[LinePostWordW-1:LinePostDataW] : '0;
      line_r_fail_q <= line_r_data_valid_q ? line_r_rparity ^
          line_r_rword[LineMsgWordW-1:LineMsgDataW] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    bank_data_addr_q     <= bank_raddr;
    bank_data_ctx_q      <= beat_i.ctx;
    line_p_access_addr_q <= line_p_raddr_ahead;
    line_p_data_addr_q   <= line_p_access_addr_q;
    line_r_access_addr_q <= line_r_raddr_ahead;
    line_r_data_addr_q   <= line_r_access_addr_q;
    bank_fail_addr_q     <= bank_data_addr_q;
    bank_fail_ctx_q      <= bank_data_ctx_q;
    line_p_fail_addr_q   <= line_p_data_addr_q;
    line_r_fail_addr_q   <= line_r_data_addr_q;
  end

  // Count the failing words and describe one
  // The lowest failing bank is described first, then P_old, then R_old, each
  // with the context of its beat. A bank word address carries the bank number
  // in its top three bits. The R_old word belongs to the beat in stage W - 4
  // and the P_old word to the beat in stage W - 1.
  logic [Slots-1:0] bank_failed;
  logic line_p_failed;
  logic line_r_failed;
  ecc_report_t report_d;
  logic [Contexts-1:0] store_err_d;

  // Hold the line store failures until the write cycle of their beat
  // A dropped write-back belongs to an abandoned iteration, whose line store
  // words cannot reach the window, so their failures are counted but flag no
  // context. The drop is known only in stage W, so these flags pulse in W + 1.
  // line_r_flag_q[k] holds the failure of the beat in stage W - k.
  logic [3:0] line_r_flag_q;
  logic line_p_flag_q;
  logic line_flag;

  assign line_flag = (line_r_flag_q[0] || line_p_flag_q) && !write_drop;

  always_comb begin
    report_d = '0;
    store_err_d = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      bank_failed[slot] = |bank_fail_q[slot];
      report_d.uncorrectable = report_d.uncorrectable + EccCountW'(bank_failed[slot]);
    end
    line_p_failed = |line_p_fail_q;
    line_r_failed = |line_r_fail_q;
    report_d.uncorrectable = report_d.uncorrectable + EccCountW'(line_p_failed) +
        EccCountW'(line_r_failed);

    if (line_r_failed) begin
      report_d.store = StoreLineMsg;
      report_d.ctx   = CtxFieldW'(tail_q[4].ctx);
      report_d.addr  = EccAddrW'(line_r_fail_addr_q);
    end
    if (line_p_failed) begin
      report_d.store = StoreLinePost;
      report_d.ctx   = CtxFieldW'(tail_q[1].ctx);
      report_d.addr  = EccAddrW'(line_p_fail_addr_q);
    end
    if (line_flag) begin
      store_err_d[tail_q[0].ctx] = 1'b1;
    end
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (bank_failed[slot]) begin
        report_d.store = StorePost;
        report_d.ctx = CtxFieldW'(bank_fail_ctx_q);
        report_d.addr = EccAddrW'(bank_fail_addr_q[slot]);
        report_d.addr[EccAddrW-1-:SlotW] = SlotW'(slot);
        store_err_d[bank_fail_ctx_q] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_r_flag_q <= '0;
      line_p_flag_q <= 1'b0;
      ecc_o         <= '0;
      store_err_o   <= '0;
    end else begin
      line_r_flag_q <= {line_r_failed, line_r_flag_q[3:1]};
      line_p_flag_q <= line_p_failed;
      ecc_o         <= report_d;
      store_err_o   <= store_err_d;
    end
  end

  // Advance the beat descriptors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = LateFirst + 1; stage <= LateLast; stage++) begin
        late_q[stage] <= '0;
      end
      for (int unsigned stage = 0; stage <= TailLast; stage++) begin
        tail_q[stage] <= '0;
      end
      line_index_q  <= '0;
      line_count_q  <= '0;
      write_slot_q  <= '0;
      write_count_q <= '0;
    end else begin
      late_q[LateFirst+1] <= late_first;
      for (int unsigned stage = LateFirst + 2; stage <= LateLast; stage++) begin
        late_q[stage] <= late_q[stage-1];
      end
      tail_q[TailLast] <= late_tap;
      for (int unsigned stage = 0; stage < TailLast; stage++) begin
        tail_q[stage] <= tail_q[stage+1];
      end
      line_index_q <= line_index_next;
      line_count_q  <= line_count_d;
      write_slot_q <= write_slot_d;
      write_count_q <= write_count_d;
    end
  end

  // Count the RAM enables of this cycle by block
  // The line store and bank write counts are registered a cycle early, so
  // only the bank reads are counted from the incoming beat. The P_old read is
  // enabled for the beat in stage W - 4, the R_old read for the beat in stage
  // W - 7, both line store writes for the beat in stage 1 and the bank writes
  // for the beat in stage W.
  localparam int unsigned AccessPorts = 2 * Slots + 4;
  localparam int unsigned AccessW = $clog2(AccessPorts + 1);

  logic [Blocks-1:0][AccessW-1:0] access_count;
  logic [Blocks-1:0][AccessW-1:0] access_count_q;
  logic read_pass;
  logic [3:0] read_slots;
  logic [Blocks-1:0] read_block;
  logic [Blocks-1:0] write_block;
  logic [Blocks-1:0] line_p_read_block;
  logic [Blocks-1:0] line_r_read_block;
  logic [Blocks-1:0] line_write_block;

  assign read_pass = beat_i.valid && !(beat_i.kind == BeatInject && !beat_i.restart);
  assign read_block = block_select(beat_i.ctx);
  assign write_block = block_select(tail_q[0].ctx);
  assign line_p_read_block = block_select(tail_q[4].ctx);
  assign line_r_read_block = block_select(tap_ctx_ahead);
  assign line_write_block = block_select(bank_data_ctx_q);

  always_comb begin
    read_slots = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      read_slots = read_slots + 4'(beat_i.slot[slot].valid);
    end
    for (int unsigned block = 0; block < Blocks; block++) begin
      line_count_d[block] = 3'(line_p_read_ahead && line_p_read_block[block]) +
          3'(line_p_write_ahead && line_write_block[block]) +
          3'(line_r_read_ahead && line_r_read_block[block]) +
          3'(line_r_write_ahead && line_write_block[block]);
      access_count[block] = (read_pass && read_block[block] ? AccessW'(read_slots) : '0) +
          (write_drop || !write_block[block] ? '0 : AccessW'(write_count_q)) +
          AccessW'(line_count_q[block]);
    end
  end

  // Register the counts, which feed an adder and a counter in kao_top
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_count_q <= '0;
    end else begin
      access_count_q <= access_count;
    end
  end

  assign sram_access_o = access_count_q;

  // Assertions
`ifndef KAO_ASSERTIONS_OFF
  logic issue_layer;
  logic cnu_layer_match;
  logic delta_layer;
  logic head_match;
  logic [Slots-1:0] bank_write_due;

  assign issue_layer = beat_i.valid && is_layer(beat_i.kind);
  assign cnu_layer_match = cnu_i.ctx == late_stage[StageCnuOut].ctx &&
      cnu_i.layer == late_stage[StageCnuOut].layer;
  assign delta_layer = tail_q[4].valid && is_layer(tail_q[4].kind);
  assign head_match = head_valid && head_ctx == tail_q[4].ctx && head_layer == tail_q[4].layer;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      bank_write_due[slot] = tail_q[0].valid && tail_q[0].slot[slot].valid &&
          !tail_q[0].slot[slot].merge_next &&
          (tail_q[0].kind == BeatInject || (is_layer(tail_q[0].kind) && !drop_i[tail_q[0].ctx]));
    end
  end

  // Check the configuration
  `KAO_ASSERT_KNOWN(MaxBeatsKnown, max_beats_i)
  `KAO_ASSERT(MaxBeatsInRange, beat_i.valid |-> max_beats_i inside {[1 : MaxBeats]})
  `KAO_ASSERT(TapOneHot, beat_i.valid |-> $onehot(tap_select))

  // Check the issued beats
  `KAO_ASSERT_KNOWN(BeatValidKnown, beat_i.valid)
  `KAO_ASSERT(BeatKnown, beat_i.valid |-> !$isunknown(beat_i))
  `KAO_ASSERT(LayerBeatInRange, issue_layer |-> BeatCountW'(beat_i.beat) < max_beats_i)

  // Check message timing
  `KAO_ASSERT_KNOWN(CnuValidKnown, cnu_i.valid)
  `KAO_ASSERT(CnuOnTime, cnu_i.valid == cnu_due)
  `KAO_ASSERT(CnuLayerMatch, cnu_i.valid |-> cnu_layer_match)
  `KAO_ASSERT(NewMessageReady, delta_layer |-> head_match)

  // Check the write-back
  `KAO_ASSERT_KNOWN(DropKnown, drop_i)
  `KAO_ASSERT_KNOWN(BankWriteKnown, bank_write)
  `KAO_ASSERT(BankWriteOnTime, bank_write == bank_write_due)

  // Record the line store enables of the access cycle
  logic line_p_read_q;
  logic line_p_write_q;
  logic line_r_read_q;
  logic line_r_write_q;
  logic line_p_read_due;
  logic line_r_read_due;
  logic [AccessW-1:0] enables;
  logic [AccessW-1:0] access_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_p_read_q  <= 1'b0;
      line_p_write_q <= 1'b0;
      line_r_read_q  <= 1'b0;
      line_r_write_q <= 1'b0;
    end else begin
      line_p_read_q  <= line_p_read_ahead;
      line_p_write_q <= line_p_write_ahead;
      line_r_read_q  <= line_r_read_ahead;
      line_r_write_q <= line_r_write_ahead;
    end
  end

  assign line_p_read_due = tail_q[3].valid && writes_back(tail_q[3].kind);
  assign line_r_read_due = late_tap.valid && is_layer(late_tap.kind);
  assign enables = AccessW'($countones(
      {bank_read, bank_write, line_p_read_q, line_p_write_q, line_r_read_q, line_r_write_q}
  ));

  // Sum the block counts
  always_comb begin
    access_total = '0;
    for (int unsigned block = 0; block < Blocks; block++) begin
      access_total = access_total + access_count[block];
    end
  end

  // Check the early line store reads and the enable count
  `KAO_ASSERT(PostReadOnTime, line_p_read_q == line_p_read_due)
  `KAO_ASSERT(MessageReadOnTime, line_r_read_q == line_r_read_due)
  `KAO_ASSERT(AccessCounted, access_total == enables)

  // Record the bank reads of the last cycles
  logic [WriteLatencyMax-1:1][Slots-1:0] read_seen_q;
  logic [WriteLatencyMax-1:1][Slots-1:0][BankAddrW-1:0] read_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_seen_q <= '0;
      read_addr_q <= '0;
    end else begin
      read_seen_q[1] <= bank_read;
      read_addr_q[1] <= bank_raddr;
      for (int unsigned age = 2; age < WriteLatencyMax; age++) begin
        read_seen_q[age] <= read_seen_q[age-1];
        read_addr_q[age] <= read_addr_q[age-1];
      end
    end
  end

  // Record the contexts of the beats issued in the last cycles
  logic [WriteLatencyMax:1] issue_seen_q;
  ctx_t [WriteLatencyMax:1] issue_ctx_q;
  logic write_issued;
  ctx_t write_ctx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_seen_q <= '0;
      issue_ctx_q  <= '0;
    end else begin
      issue_seen_q <= {issue_seen_q[WriteLatencyMax-1:1], beat_i.valid};
      issue_ctx_q  <= {issue_ctx_q[WriteLatencyMax-1:1], beat_i.ctx};
    end
  end

  always_comb begin
    write_issued = 1'b0;
    write_ctx = '0;
    for (int unsigned age = 1; age <= WriteLatencyMax; age++) begin
      if (WriteLatencyW'(age) == write_latency_cfg) begin
        write_issued = issue_seen_q[age];
        write_ctx = issue_ctx_q[age];
      end
    end
  end

  // Keep every bank access in the region of its beat's context
  // A write in cycle t + W belongs to the beat issued in cycle t.
  for (genvar slot = 0; slot < Slots; slot++) begin : g_region
    `KAO_ASSERT(ReadInRegion, bank_read[slot] |-> in_bank_region(bank_raddr[slot], beat_i.ctx))
    `KAO_ASSERT(WriteInRegion,
                bank_write[slot] |-> write_issued && in_bank_region(bank_waddr_q[slot], write_ctx))
  end

  // A write in cycle t + W serves a beat issued in cycle t, so every read of
  // the same word issued after t would have seen a stale posterior.
  for (genvar slot = 0; slot < Slots; slot++) begin : g_hazard
    logic stale_read;
    always_comb begin
      stale_read = bank_read[slot] && bank_raddr[slot] == bank_waddr_q[slot];
      for (int unsigned age = 1; age < WriteLatencyMax; age++) begin
        if (WriteLatencyW'(age) < write_latency_cfg && read_seen_q[age][slot] &&
            read_addr_q[age][slot] == bank_waddr_q[slot]) begin
          stale_read = 1'b1;
        end
      end
    end
    `KAO_ASSERT_NEVER(NoWriteUnderRead, bank_write[slot] && stale_read)
  end

  // Check the read checks against the beats
  // A report must never outlive its read, because the register would then hold
  // it while the engine clock is off.
  logic bank_read_any;
  logic line_p_data_due;
  logic line_r_data_due;

  assign bank_read_any   = |bank_read;
  assign line_p_data_due = tail_q[2].valid && writes_back(tail_q[2].kind);
  assign line_r_data_due = tail_q[5].valid && is_layer(tail_q[5].kind);

  `KAO_ASSERT(PostDataOnTime, line_p_data_valid_q == line_p_data_due)
  `KAO_ASSERT(MessageDataOnTime, line_r_data_valid_q == line_r_data_due)
  `KAO_ASSERT_KNOWN(ReportKnown, {ecc_o, store_err_o})
  `KAO_ASSERT(ReportNeverCorrected, ecc_o.corrected == '0)
  `KAO_ASSERT(ReportZeroWhenClean, ecc_o.uncorrectable == '0 |-> ecc_o == '0)
  `KAO_ASSERT(ReportAfterRead, ecc_o.uncorrectable != '0 |-> $past(
              bank_read_any, 3) || $past(line_p_read_ahead, 4) || $past(line_r_read_ahead, 4))
  `KAO_ASSERT(StoreErrAfterRead, store_err_o != '0 |-> $past(
              bank_read_any, 3) || $past(line_p_read_ahead, 5) || $past(line_r_read_ahead, 8))
`endif

endmodule
