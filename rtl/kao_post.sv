// Posterior banks and edge datapath

`include "kao_assert.svh"

module kao_post
  import kao_pkg::*;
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
    output logic              syn_rd_ctx_o,
    output logic [LayerW-1:0] syn_rd_layer_o,
    input  logic [ Lanes-1:0] syn_rd_data_i,

    // Old messages, stage 1
    input cmsg_word_t msg_rd_data_i,

    // Injection operands, stage 1
    input logic [   PriorWordW-1:0] inj_prior_i,
    input logic [StrengthWordW-1:0] inj_strength_i,

    // Check-node unit
    output cnu_in_t  cnu_o,
    input  cnu_out_t cnu_i,

    // Convergence
    output parity_ev_t                parity_o,
    output write_ev_t                 write_o,
    input  logic       [Contexts-1:0] drop_i,

    // Hard decisions of pass beats
    output hard_beat_t hard_o,

    // Activity
    output logic [4:0] sram_access_o
);

  localparam int unsigned DiffW = PostW + 1;
  localparam int unsigned EdgeMsgW = MsgW + 1;
  localparam int unsigned DeltaW = 8;
  localparam int unsigned SumW = 11;
  localparam int unsigned WideW = 16;
  localparam int unsigned InjectW = DiffW + StrengthW + 1;
  localparam logic signed [WideW-1:0] WideMax = WideW'(PostMax);
  localparam logic signed [WideW-1:0] WideMin = -WideW'(PostMax);

  // Beat positions after stage 5
  // late_q[k] holds the beat in stage k and tail_q[k] the beat in stage W - k.
  localparam int unsigned TailLast = 5;
  localparam int unsigned LateFirst = StageCnuBeat;
  localparam int unsigned LateLast = WriteLatencyMax - TailLast - 1;
  localparam int unsigned TapFirst = WriteLatencyMax - MaxBeats + 1 - TailLast - 1;
  localparam int unsigned StageCnuOut = StageQ + 1 + CnuLatency;

  typedef logic [Slots-1:0][Lanes-1:0][PostW-1:0] post_beat_t;
  typedef logic [Slots-1:0][Lanes-1:0][DeltaW-1:0] delta_beat_t;
  typedef logic [Slots-1:0][Lanes-1:0][DiffW-1:0] operand_beat_t;
  typedef logic [Slots-1:0][Lanes-1:0][SumW-1:0] sum_beat_t;

  // Old message of one beat and lane
  typedef struct packed {
    logic [MagW-1:0]  min1;
    logic [MagW-1:0]  min2;
    logic [EdgeW-1:0] index;
    logic [Slots-1:0] sign;
  } edge_row_t;

  typedef edge_row_t [Lanes-1:0] edge_line_t;

  // Beat descriptor after the forward path
  typedef struct packed {
    logic valid;
    logic [ColW-1:0] col;
    logic [LaneW-1:0] inverse_x;
    logic [LaneW-1:0] inverse_y;
    logic merge_next;
  } late_slot_t;

  typedef struct packed {
    logic valid;
    logic ctx;
    beat_kind_e kind;
    logic [LayerW-1:0] layer;
    logic [BeatW-1:0] beat;
    logic last;
    logic iter_tag;
    logic iter_last;
    logic [ColW-1:0] col;
    late_slot_t [Slots-1:0] slot;
  } late_t;

  // Shifter geometry of one context
  typedef struct packed {
    logic [ZW-1:0] z;
    logic [ZW-1:0] m;
    logic [Lanes-1:0][LaneW-1:0] lane_col;
  } shift_geom_t;

  // Arithmetic helpers
  function automatic logic [PostW-1:0] saturate(logic signed [WideW-1:0] value);
    if (value > WideMax) begin
      return PostW'(PostMax);
    end
    if (value < WideMin) begin
      return PostW'(-PostMax);
    end
    return value[PostW-1:0];
  endfunction

  function automatic edge_row_t beat_row(cmsg_t message, logic [BeatW-1:0] beat);
    edge_row_t row;
    row.min1  = message.min1;
    row.min2  = message.min2;
    row.index = message.index;
    row.sign  = message.sign[beat*Slots+:Slots];
    return row;
  endfunction

  function automatic logic signed [EdgeMsgW-1:0] edge_message(
      edge_row_t row, logic [BeatW-1:0] beat, logic [SlotW-1:0] slot);
    logic [EdgeMsgW-1:0] magnitude;
    magnitude = EdgeMsgW'((row.index == {beat, slot}) ? row.min2 : row.min1);
    return row.sign[slot] ? -$signed(magnitude) : $signed(magnitude);
  endfunction

  function automatic logic [BankAddrW-1:0] bank_address(logic ctx, logic [ColW-1:0] col);
    return BankAddrW'(col) + (ctx ? BankAddrW'(Cols) : BankAddrW'(0));
  endfunction

  function automatic logic [LaneW-1:0] inverse_amount(logic [LaneW-1:0] amount,
                                                      logic [ZW-1:0] period);
    return (amount == '0) ? '0 : LaneW'(period - ZW'(amount));
  endfunction

  function automatic logic is_layer(beat_kind_e kind);
    return kind == BeatLayer;
  endfunction

  function automatic logic is_pass_read(beat_kind_e kind);
    return kind == BeatSolve || kind == BeatCapture;
  endfunction

  // Decode the write latency into a tap
  logic [WriteLatencyW-1:0] write_latency_cfg;
  logic [LateLast:TapFirst] tap_select;
  logic [LineAddrW-1:0] line_index_q;
  logic [LineAddrW-1:0] line_r_raddr;
  logic [LineAddrW-1:0] line_p_raddr;

  assign write_latency_cfg = write_latency(max_beats_i);

  for (genvar stage = TapFirst; stage <= LateLast; stage++) begin : g_tap
    assign tap_select[stage] = write_latency_cfg == WriteLatencyW'(stage + TailLast + 1);
  end

  // Beat descriptors
  beat_t [StageQ:StageBankData] beat_q;
  late_t [LateLast:LateFirst] late_q;
  late_t late_d;
  late_t late_tap;
  late_t [TailLast:0] tail_q;

  // Issue bank and syndrome reads in stage 0
  logic [Slots-1:0] bank_read;
  logic [Slots-1:0][BankAddrW-1:0] bank_raddr;
  logic [Slots-1:0][PostWordW-1:0] bank_rdata;
  logic [Slots-1:0] bank_write;
  logic [Slots-1:0][BankAddrW-1:0] bank_waddr;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      bank_read[slot] = beat_i.valid && beat_i.slot[slot].valid &&
          !(beat_i.kind == BeatInject && !beat_i.restart);
      bank_raddr[slot] =
          bank_address(beat_i.ctx, is_layer(beat_i.kind) ? beat_i.slot[slot].col : beat_i.col);
    end
  end

  assign syn_rd_o       = beat_i.valid && is_layer(beat_i.kind) && beat_i.first;
  assign syn_rd_ctx_o   = beat_i.ctx;
  assign syn_rd_layer_o = beat_i.layer;

  // Register the operands in stage 1
  logic [Lanes-1:0] lane_mask_1;
  operand_beat_t operand_d;
  operand_beat_t operand_q;
  logic [PriorWordW-1:0] prior_q;
  logic [StrengthWordW-1:0] strength_q;
  cmsg_word_t message_q;
  logic [Lanes-1:0] syndrome_q;
  hard_beat_t hard_d;

  assign lane_mask_1 = geom_i[beat_q[1].ctx].lane_mask;

  // Subtract the prior from the posterior for restart injection
  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        logic signed [DiffW-1:0] posterior;
        logic signed [DiffW-1:0] prior;
        posterior = DiffW'($signed(bank_rdata[slot][lane*PostW+:PostW]));
        prior = DiffW'(inj_prior_i[lane*PriorW+:PriorW]);
        operand_d[slot][lane] = (beat_q[1].kind == BeatInject) ? posterior - prior : posterior;
      end
    end
  end

  // Take the sign bits for solution and capture passes
  always_comb begin
    hard_d       = '0;
    hard_d.valid = beat_q[1].valid && is_pass_read(beat_q[1].kind);
    hard_d.ctx   = beat_q[1].ctx;
    hard_d.kind  = beat_q[1].kind;
    hard_d.col   = beat_q[1].col;
    hard_d.last  = beat_q[1].last;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        hard_d.bits[slot][lane] = beat_q[1].slot[slot].valid && lane_mask_1[lane] &&
            bank_rdata[slot][lane*PostW+PostW-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    operand_q <= operand_d;
    if (beat_q[1].valid && beat_q[1].kind == BeatInject) begin
      prior_q    <= inj_prior_i;
      strength_q <= inj_strength_i;
    end
    if (beat_q[1].valid && is_layer(beat_q[1].kind) && beat_q[1].first) begin
      message_q  <= msg_rd_data_i;
      syndrome_q <= syn_rd_data_i;
    end
  end

  // Inject and fill the line store in stage 2
  logic [Lanes-1:0] lane_mask_2;
  post_beat_t post_2;
  edge_line_t edge_2;
  logic line_p_write;
  logic line_r_write;

  assign lane_mask_2 = geom_i[beat_q[2].ctx].lane_mask;

  // Select the posterior or the injected value
  // The prior enters the product sum as 8 * prior, so one carry chain forms
  // prior + floor(strength * operand / 8) exactly.
  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        logic signed [StrengthW-1:0] strength;
        logic signed [InjectW-1:0] prior_scaled;
        logic signed [InjectW-1:0] restart_sum;
        logic [PostW-1:0] value;
        strength = $signed(strength_q[lane*StrengthW+:StrengthW]);
        prior_scaled = InjectW'($signed({1'b0, prior_q[lane*PriorW+:PriorW], 3'b000}));
        restart_sum = InjectW'(strength) * InjectW'($signed(operand_q[slot][lane])) + prior_scaled;
        if (beat_q[2].kind != BeatInject) begin
          value = operand_q[slot][lane][PostW-1:0];
        end else if (beat_q[2].restart) begin
          value = saturate(WideW'(restart_sum >>> 3));
        end else begin
          value = PostW'(prior_q[lane*PriorW+:PriorW]);
        end
        post_2[slot][lane] = (beat_q[2].slot[slot].valid && lane_mask_2[lane]) ? value : '0;
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      edge_2[lane] = beat_row(message_q[lane], beat_q[2].beat);
    end
  end

  assign line_p_write = beat_q[2].valid && beat_q[2].kind inside {BeatLayer, BeatInject};
  assign line_r_write = beat_q[2].valid && is_layer(beat_q[2].kind);

  // Write the line store at the free-running index
  logic line_p_read;
  logic line_r_read;
  post_beat_t line_p_rdata;
  edge_line_t line_r_rdata;

  kao_ram_1r1w #(
      .Depth(LineDepth),
      .Width($bits(post_beat_t))
  ) u_line_post (
      .clk_i  (clk_i),
      .re_i   (line_p_read),
      .raddr_i(line_p_raddr),
      .rdata_o(line_p_rdata),
      .we_i   (line_p_write),
      .waddr_i(line_index_q),
      .wdata_i(post_2)
  );

  kao_ram_1r1w #(
      .Depth(LineDepth),
      .Width($bits(edge_line_t))
  ) u_line_msg (
      .clk_i  (clk_i),
      .re_i   (line_r_read),
      .raddr_i(line_r_raddr),
      .rdata_o(line_r_rdata),
      .we_i   (line_r_write),
      .waddr_i(line_index_q),
      .wdata_i(edge_2)
  );

  // Carry the beat data through stages 3 to 5
  post_beat_t [StageQ:StageShiftY] post_q;
  edge_line_t [StageQ:StageShiftY] edge_q;
  logic [StageQ:StageShiftY][Lanes-1:0] syndrome_pipe_q;
  post_beat_t post_y;
  post_beat_t post_x;
  shift_geom_t geom_3;
  shift_geom_t geom_4;

  assign geom_3.z        = geom_i[beat_q[3].ctx].z;
  assign geom_3.m        = geom_i[beat_q[3].ctx].m;
  assign geom_3.lane_col = geom_i[beat_q[3].ctx].lane_col;
  assign geom_4.z        = geom_i[beat_q[4].ctx].z;
  assign geom_4.m        = geom_i[beat_q[4].ctx].m;
  assign geom_4.lane_col = geom_i[beat_q[4].ctx].lane_col;

  // Shift forward, y in stage 3 and x in stage 4
  for (genvar slot = 0; slot < Slots; slot++) begin : g_forward
    kao_shift #(
        .ElemWidth(PostW),
        .Lanes    (Lanes)
    ) u_shift_y (
        .data_i    (post_q[StageShiftY][slot]),
        .axis_i    (1'b0),
        .amount_i  (beat_q[StageShiftY].slot[slot].shift_y),
        .z_i       (geom_3.z),
        .m_i       (geom_3.m),
        .lane_col_i(geom_3.lane_col),
        .data_o    (post_y[slot])
    );

    kao_shift #(
        .ElemWidth(PostW),
        .Lanes    (Lanes)
    ) u_shift_x (
        .data_i    (post_q[StageShiftX][slot]),
        .axis_i    (1'b1),
        .amount_i  (beat_q[StageShiftX].slot[slot].shift_x),
        .z_i       (geom_4.z),
        .m_i       (geom_4.m),
        .lane_col_i(geom_4.lane_col),
        .data_o    (post_x[slot])
    );
  end

  always_ff @(posedge clk_i) begin
    post_q[StageShiftY]          <= post_2;
    edge_q[StageShiftY]          <= edge_2;
    syndrome_pipe_q[StageShiftY] <= syndrome_q;
    post_q[StageShiftX]          <= post_y;
    edge_q[StageShiftX]          <= edge_q[StageShiftY];
    syndrome_pipe_q[StageShiftX] <= syndrome_pipe_q[StageShiftY];
    post_q[StageQ]               <= post_x;
    edge_q[StageQ]               <= edge_q[StageShiftX];
    syndrome_pipe_q[StageQ]      <= syndrome_pipe_q[StageShiftX];
  end

  // Form Q in stage 5
  logic [Lanes-1:0] lane_mask_5;
  logic [ZW-1:0] z_5;
  logic [ZW-1:0] m_5;
  post_beat_t q_d;
  post_beat_t q_q;
  logic [Lanes-1:0] parity_d;
  cnu_in_t cnu_head_d;
  cnu_in_t cnu_head_q;
  parity_ev_t parity_d_ev;

  assign lane_mask_5 = geom_i[beat_q[StageQ].ctx].lane_mask;
  assign z_5 = geom_i[beat_q[StageQ].ctx].z;
  assign m_5 = geom_i[beat_q[StageQ].ctx].m;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        logic signed [WideW-1:0] posterior;
        logic signed [WideW-1:0] message;
        posterior = WideW'($signed(post_q[StageQ][slot][lane]));
        message = WideW'(edge_message(edge_q[StageQ][lane], beat_q[StageQ].beat, SlotW'(slot)));
        q_d[slot][lane] = (beat_q[StageQ].slot[slot].valid && lane_mask_5[lane]) ?
            saturate(posterior - message) : '0;
      end
    end
  end

  // XOR the hard decisions of the valid slots with the syndrome of the first beat
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      logic parity;
      parity = beat_q[StageQ].first && syndrome_pipe_q[StageQ][lane];
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        parity ^= beat_q[StageQ].slot[slot].valid && post_q[StageQ][slot][lane][PostW-1];
      end
      parity_d[lane] = parity && lane_mask_5[lane];
    end
  end

  always_comb begin
    cnu_head_d       = '0;
    cnu_head_d.valid = beat_q[StageQ].valid && is_layer(beat_q[StageQ].kind);
    cnu_head_d.first = beat_q[StageQ].first;
    cnu_head_d.last  = beat_q[StageQ].last;
    cnu_head_d.ctx   = beat_q[StageQ].ctx;
    cnu_head_d.layer = beat_q[StageQ].layer;
    cnu_head_d.beat  = beat_q[StageQ].beat;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      cnu_head_d.slot_valid[slot] = beat_q[StageQ].slot[slot].valid;
    end
    cnu_head_d.lane_mask = lane_mask_5;
    cnu_head_d.syndrome  = syndrome_pipe_q[StageQ] & lane_mask_5;

    parity_d_ev          = '0;
    parity_d_ev.valid    = cnu_head_d.valid;
    parity_d_ev.ctx      = beat_q[StageQ].ctx;
    parity_d_ev.first    = beat_q[StageQ].first;
    parity_d_ev.last     = beat_q[StageQ].last;
    parity_d_ev.iter_tag = beat_q[StageQ].iter_tag;
    parity_d_ev.parity   = parity_d;
  end

  always_ff @(posedge clk_i) begin
    if (cnu_head_d.valid) begin
      q_q <= q_d;
    end
  end

  always_comb begin
    cnu_o   = cnu_head_q;
    cnu_o.q = q_q;
  end

  // Precompute the inverse shift amounts for the write-back path
  always_comb begin
    late_d           = '0;
    late_d.valid     = beat_q[StageQ].valid;
    late_d.ctx       = beat_q[StageQ].ctx;
    late_d.kind      = beat_q[StageQ].kind;
    late_d.layer     = beat_q[StageQ].layer;
    late_d.beat      = beat_q[StageQ].beat;
    late_d.last      = beat_q[StageQ].last;
    late_d.iter_tag  = beat_q[StageQ].iter_tag;
    late_d.iter_last = beat_q[StageQ].iter_last;
    late_d.col       = beat_q[StageQ].col;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      late_d.slot[slot].valid = beat_q[StageQ].slot[slot].valid;
      late_d.slot[slot].col = beat_q[StageQ].slot[slot].col;
      late_d.slot[slot].merge_next = beat_q[StageQ].slot[slot].merge_next &&
          beat_q[StageQ].slot[slot].valid && is_layer(beat_q[StageQ].kind);
      late_d.slot[slot].inverse_y = inverse_amount(beat_q[StageQ].slot[slot].shift_y, m_5);
      late_d.slot[slot].inverse_x = inverse_amount(beat_q[StageQ].slot[slot].shift_x, z_5);
    end
  end

  // Tap the beat in stage W-6
  always_comb begin
    late_tap = '0;
    for (int unsigned stage = TapFirst; stage <= LateLast; stage++) begin
      if (tap_select[stage]) begin
        late_tap = late_q[stage];
      end
    end
  end

  // Read the old message in stage W-6 and register it in stage W-5
  edge_line_t line_r_q;

  assign line_r_read  = late_tap.valid && is_layer(late_tap.kind);
  assign line_r_raddr = line_index_q - (write_latency_cfg - WriteLatencyW'(8));

  always_ff @(posedge clk_i) begin
    if (tail_q[5].valid && is_layer(tail_q[5].kind)) begin
      line_r_q <= line_r_rdata;
    end
  end

  // Form DeltaR in stage W-4
  logic fifo_pop;
  logic head_valid;
  logic head_ctx;
  logic [LayerW-1:0] head_layer;
  cmsg_word_t head_msg;
  delta_beat_t delta_d;
  delta_beat_t [3:1] delta_q;

  assign fifo_pop = tail_q[4].valid && is_layer(tail_q[4].kind) && tail_q[4].last;

  kao_post_fifo u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (cnu_i),
      .pop_i       (fifo_pop),
      .head_valid_o(head_valid),
      .head_ctx_o  (head_ctx),
      .head_layer_o(head_layer),
      .head_msg_o  (head_msg)
  );

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      edge_row_t new_row;
      new_row = beat_row(head_msg[lane], tail_q[4].beat);
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        logic signed [DeltaW-1:0] new_message;
        logic signed [DeltaW-1:0] old_message;
        new_message = DeltaW'(edge_message(new_row, tail_q[4].beat, SlotW'(slot)));
        old_message = DeltaW'(edge_message(line_r_q[lane], tail_q[4].beat, SlotW'(slot)));
        delta_d[slot][lane] = (tail_q[4].valid && is_layer(tail_q[4].kind) &&
                               tail_q[4].slot[slot].valid) ? new_message - old_message : '0;
      end
    end
  end

  // Shift back, y in stage W-3 and x in stage W-2
  shift_geom_t geom_inv_y;
  shift_geom_t geom_inv_x;
  delta_beat_t delta_y;
  delta_beat_t delta_x;

  assign geom_inv_y.z        = geom_i[tail_q[3].ctx].z;
  assign geom_inv_y.m        = geom_i[tail_q[3].ctx].m;
  assign geom_inv_y.lane_col = geom_i[tail_q[3].ctx].lane_col;
  assign geom_inv_x.z        = geom_i[tail_q[2].ctx].z;
  assign geom_inv_x.m        = geom_i[tail_q[2].ctx].m;
  assign geom_inv_x.lane_col = geom_i[tail_q[2].ctx].lane_col;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_inverse
    kao_shift #(
        .ElemWidth(DeltaW),
        .Lanes    (Lanes)
    ) u_shift_y (
        .data_i    (delta_q[3][slot]),
        .axis_i    (1'b0),
        .amount_i  (tail_q[3].slot[slot].inverse_y),
        .z_i       (geom_inv_y.z),
        .m_i       (geom_inv_y.m),
        .lane_col_i(geom_inv_y.lane_col),
        .data_o    (delta_y[slot])
    );

    kao_shift #(
        .ElemWidth(DeltaW),
        .Lanes    (Lanes)
    ) u_shift_x (
        .data_i    (delta_q[2][slot]),
        .axis_i    (1'b1),
        .amount_i  (tail_q[2].slot[slot].inverse_x),
        .z_i       (geom_inv_x.z),
        .m_i       (geom_inv_x.m),
        .lane_col_i(geom_inv_x.lane_col),
        .data_o    (delta_x[slot])
    );
  end

  always_ff @(posedge clk_i) begin
    delta_q[3] <= delta_d;
    delta_q[2] <= delta_y;
    delta_q[1] <= delta_x;
  end

  // Read the old posterior in stage W-3 and register it in stage W-2
  post_beat_t line_p_q;

  assign line_p_read  = tail_q[3].valid && tail_q[3].kind inside {BeatLayer, BeatInject};
  assign line_p_raddr = line_index_q - (write_latency_cfg - WriteLatencyW'(5));

  always_ff @(posedge clk_i) begin
    if (tail_q[2].valid) begin
      line_p_q <= line_p_rdata;
    end
  end

  // Merge repeated columns and saturate in stage W-1
  // A slot with merge_next passes P_old plus its DeltaR to the same slot of
  // the next beat, which holds the same column, so every lane takes one add.
  logic [Lanes-1:0] lane_mask_merge;
  logic [Slots-1:0] slot_written;
  sum_beat_t sum;
  sum_beat_t carry_q;
  post_beat_t write_data_d;
  post_beat_t write_data_q;
  logic [Slots-1:0][Lanes-1:0] flip_lane;
  logic [Slots-1:0] flip_slot;
  logic flip;
  write_ev_t write_d;

  assign lane_mask_merge = geom_i[tail_q[1].ctx].lane_mask;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      logic carry_in;
      carry_in = tail_q[0].valid && is_layer(tail_q[0].kind) && tail_q[0].slot[slot].valid &&
          tail_q[0].slot[slot].merge_next;
      slot_written[slot] = tail_q[1].valid && is_layer(tail_q[1].kind) &&
          tail_q[1].slot[slot].valid && !tail_q[1].slot[slot].merge_next;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        logic signed [SumW-1:0] base;
        base = carry_in ? carry_q[slot][lane] : SumW'($signed(line_p_q[slot][lane]));
        sum[slot][lane] = base + SumW'($signed(delta_q[1][slot][lane]));
        write_data_d[slot][lane] = is_layer(tail_q[1].kind) ?
            saturate(WideW'($signed(sum[slot][lane]))) : line_p_q[slot][lane];
        flip_lane[slot][lane] = lane_mask_merge[lane] &&
            (sum[slot][lane][SumW-1] != line_p_q[slot][lane][PostW-1]);
      end
    end
  end

  // Reduce the flips as a tree, lanes first, then slots
  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      flip_slot[slot] = slot_written[slot] && |flip_lane[slot];
    end
    flip = |flip_slot;
  end

  always_comb begin
    write_d           = '0;
    write_d.valid     = tail_q[1].valid;
    write_d.ctx       = tail_q[1].ctx;
    write_d.kind      = tail_q[1].kind;
    write_d.iter_tag  = tail_q[1].iter_tag;
    write_d.iter_last = tail_q[1].iter_last;
    write_d.flip      = flip;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (tail_q[1].slot[slot].merge_next) begin
        carry_q[slot] <= sum[slot];
      end
    end
    if (tail_q[1].valid) begin
      write_data_q <= write_data_d;
    end
  end

  // Write the banks in stage W
  // drop_i is sampled in the write cycle, so a verdict that sets it drops
  // the next write-back of the context already.
  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      bank_write[slot] = tail_q[0].valid && tail_q[0].slot[slot].valid &&
          !tail_q[0].slot[slot].merge_next &&
          (tail_q[0].kind == BeatInject ||
           (is_layer(tail_q[0].kind) && !drop_i[tail_q[0].ctx]));
      bank_waddr[slot] = bank_address(
          tail_q[0].ctx, is_layer(tail_q[0].kind) ? tail_q[0].slot[slot].col : tail_q[0].col);
    end
  end

  // Instantiate the posterior banks
  for (genvar slot = 0; slot < Slots; slot++) begin : g_bank
    kao_ram_1r1w #(
        .Depth(BankDepth),
        .Width(PostWordW)
    ) u_bank (
        .clk_i  (clk_i),
        .re_i   (bank_read[slot]),
        .raddr_i(bank_raddr[slot]),
        .rdata_o(bank_rdata[slot]),
        .we_i   (bank_write[slot]),
        .waddr_i(bank_waddr[slot]),
        .wdata_i(write_data_q[slot])
    );
  end

  // Advance the beat descriptors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = StageBankData; stage <= StageQ; stage++) begin
        beat_q[stage] <= '0;
      end
      for (int unsigned stage = LateFirst; stage <= LateLast; stage++) begin
        late_q[stage] <= '0;
      end
      for (int unsigned stage = 0; stage <= TailLast; stage++) begin
        tail_q[stage] <= '0;
      end
      line_index_q <= '0;
      cnu_head_q   <= '0;
      parity_o     <= '0;
      write_o      <= '0;
      hard_o       <= '0;
    end else begin
      beat_q[StageBankData] <= beat_i;
      for (int unsigned stage = StageBankData + 1; stage <= StageQ; stage++) begin
        beat_q[stage] <= beat_q[stage-1];
      end
      late_q[LateFirst] <= late_d;
      for (int unsigned stage = LateFirst + 1; stage <= LateLast; stage++) begin
        late_q[stage] <= late_q[stage-1];
      end
      tail_q[TailLast] <= late_tap;
      for (int unsigned stage = 0; stage < TailLast; stage++) begin
        tail_q[stage] <= tail_q[stage+1];
      end
      line_index_q <= line_index_q + LineAddrW'(1);
      cnu_head_q   <= cnu_head_d;
      parity_o     <= parity_d_ev;
      write_o      <= write_d;
      hard_o       <= hard_d;
    end
  end

  // Count the RAM enables as a tree of pair sums
  localparam int unsigned AccessPorts = 2 * Slots + 4;
  localparam int unsigned AccessLevels = $clog2(AccessPorts);
  localparam int unsigned AccessLeaves = 2 ** AccessLevels;
  localparam int unsigned AccessW = $clog2(AccessPorts + 1);

  logic [AccessPorts-1:0] access;
  logic [AccessW-1:0] access_count;
  logic [AccessW-1:0] access_count_q;

  assign access = {bank_read, bank_write, line_p_read, line_p_write, line_r_read, line_r_write};

  always_comb begin
    logic [AccessLevels:0][AccessLeaves-1:0][AccessW-1:0] node;
    node = '0;
    for (int unsigned port = 0; port < AccessPorts; port++) begin
      node[0][port] = AccessW'(access[port]);
    end
    for (int unsigned level = 1; level <= AccessLevels; level++) begin
      for (int unsigned pair = 0; pair < (AccessLeaves >> level); pair++) begin
        node[level][pair] = node[level-1][2*pair] + node[level-1][2*pair+1];
      end
    end
    access_count = node[AccessLevels][0];
  end

  // Register the count, which feeds an adder and a counter in kao_top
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
  logic layer_open;
  logic layer_follows;
  logic cnu_due;
  logic cnu_layer_match;
  logic delta_layer;
  logic head_match;
  logic drop_write;
  logic [Slots-1:0] issue_merge;
  logic [Slots-1:0] carry_open;
  logic [Slots-1:0] carry_match;

  assign issue_layer = beat_i.valid && is_layer(beat_i.kind);
  assign layer_open = beat_q[1].valid && is_layer(beat_q[1].kind) && !beat_q[1].last;
  assign layer_follows = issue_layer && !beat_i.first && beat_i.ctx == beat_q[1].ctx &&
      beat_i.layer == beat_q[1].layer && beat_i.beat == beat_q[1].beat + BeatW'(1);

  assign cnu_due = late_q[StageCnuOut].valid && is_layer(
      late_q[StageCnuOut].kind
  ) && late_q[StageCnuOut].last;
  assign cnu_layer_match = cnu_i.ctx == late_q[StageCnuOut].ctx &&
      cnu_i.layer == late_q[StageCnuOut].layer;
  assign delta_layer = tail_q[4].valid && is_layer(tail_q[4].kind);
  assign head_match = head_valid && head_ctx == tail_q[4].ctx && head_layer == tail_q[4].layer;
  assign drop_write = |bank_write && is_layer(tail_q[0].kind) && drop_i[tail_q[0].ctx];

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      issue_merge[slot] = beat_i.valid && beat_i.slot[slot].valid && beat_i.slot[slot].merge_next;
      carry_open[slot] = tail_q[0].valid && tail_q[0].slot[slot].merge_next;
      carry_match[slot] = tail_q[1].valid && is_layer(tail_q[1].kind) &&
          tail_q[1].ctx == tail_q[0].ctx && tail_q[1].layer == tail_q[0].layer &&
          tail_q[1].slot[slot].valid && tail_q[1].slot[slot].col == tail_q[0].slot[slot].col;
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
  `KAO_ASSERT(LayerBeatsBackToBack, layer_open |-> layer_follows)
  `KAO_ASSERT(LayerStartsFirst, issue_layer && !beat_i.first |-> layer_open)
  `KAO_ASSERT(MergeInLayer, |issue_merge |-> issue_layer && !beat_i.last)

  // Check message timing
  `KAO_ASSERT_KNOWN(CnuValidKnown, cnu_i.valid)
  `KAO_ASSERT(CnuOnTime, cnu_i.valid == cnu_due)
  `KAO_ASSERT(CnuLayerMatch, cnu_i.valid |-> cnu_layer_match)
  `KAO_ASSERT(NewMessageReady, delta_layer |-> head_match)

  // Check merge chains
  `KAO_ASSERT(MergeChain, (carry_open & ~carry_match) == '0)

  // Check the write-back
  `KAO_ASSERT_KNOWN(DropKnown, drop_i)
  `KAO_ASSERT_KNOWN(BankWriteKnown, bank_write)
  `KAO_ASSERT_NEVER(NoWriteWhenDropped, drop_write)
  `KAO_ASSERT_KNOWN(CnuOutKnown, cnu_o.valid)
  `KAO_ASSERT_KNOWN(ParityKnown, parity_o.valid)
  `KAO_ASSERT_KNOWN(WriteEventKnown, write_o.valid)
  `KAO_ASSERT_KNOWN(HardKnown, hard_o.valid)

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

  // A write in cycle t + W serves a beat issued in cycle t, so every read of
  // the same word issued after t would have seen a stale posterior.
  for (genvar slot = 0; slot < Slots; slot++) begin : g_hazard
    logic stale_read;
    always_comb begin
      stale_read = bank_read[slot] && bank_raddr[slot] == bank_waddr[slot];
      for (int unsigned age = 1; age < WriteLatencyMax; age++) begin
        if (WriteLatencyW'(age) < write_latency_cfg && read_seen_q[age][slot] &&
            read_addr_q[age][slot] == bank_waddr[slot]) begin
          stale_read = 1'b1;
        end
      end
    end
    `KAO_ASSERT_NEVER(NoWriteUnderRead, bank_write[slot] && stale_read)
  end
`endif

endmodule
