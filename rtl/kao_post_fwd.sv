// Posterior forward edge path

`include "kao_assert.svh"

module kao_post_fwd
  import kao_pkg::*;
  import kao_post_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input geom_t [Bases-1:0] geom_i,

    // Issue, stage 0
    input beat_t beat_i,

    // Bank, message, syndrome and table data, stage 1
    input logic       [        Slots-1:0][PostWordW-1:0] bank_rdata_i,
    input cmsg_word_t                                    msg_rd_data_i,
    input logic       [        Lanes-1:0]                syn_rd_data_i,
    input logic       [   PriorWordW-1:0]                inj_prior_i,
    input logic       [   PriorWordW-1:0]                inj_prior1_i,
    input logic       [        Slots-1:0][    Lanes-1:0] inj_cond_i,
    input logic       [StrengthWordW-1:0]                inj_strength_i,

    // Line store write enables in stage 1, data in stage 2
    output logic       line_p_write_o,
    output post_beat_t line_p_wdata_o,
    output logic       line_r_write_o,
    output edge_line_t line_r_wdata_o,

    // Check-node unit and convergence, stage 6
    output cnu_in_t    cnu_o,
    output parity_ev_t parity_o,

    // Hard decisions of pass beats, stage 2
    output hard_beat_t hard_o,

    // Beat descriptor for the write-back path, stage 6
    output late_t late_o
);

  localparam int unsigned InjectW = DiffW + StrengthW + 1;

  beat_t [StageQ:StageBankData] beat_q;

  // Register the operands in stage 1
  logic [Lanes-1:0] lane_mask_1;
  operand_beat_t operand_d;
  operand_beat_t operand_q;
  logic [PriorWordW-1:0] prior_q;
  logic [PriorWordW-1:0] prior1_q;
  logic [Slots-1:0][Lanes-1:0] take_prior1_q;
  logic [StrengthWordW-1:0] strength_q;
  cmsg_word_t message_q;
  logic [Lanes-1:0] syndrome_q;
  hard_beat_t hard_d;

  assign lane_mask_1 = geom_i[ctx_basis(beat_q[1].ctx)].lane_mask;

  // Subtract the prior from the posterior for restart injection
  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        logic signed [DiffW-1:0] posterior;
        logic signed [DiffW-1:0] prior;
        posterior = DiffW'($signed(bank_rdata_i[slot][lane*PostW+:PostW]));
        prior = DiffW'(inj_prior_i[lane*PriorW+:PriorW]);
        operand_d[slot][lane] = (beat_q[1].kind == BeatInject) ? posterior - prior : posterior;
      end
    end
  end

  // Take the sign bits for solution, capture and fallback passes
  // A fallback pass sends the bank data before injection, the end-of-leg posterior.
  logic hard_pass;
  logic fallback_pass;
  assign fallback_pass = beat_q[1].kind == BeatInject && beat_q[1].fallback;
  assign hard_pass = is_pass_read(beat_q[1].kind) || fallback_pass;

  always_comb begin
    hard_d       = '0;
    hard_d.valid = beat_q[1].valid && hard_pass;
    hard_d.ctx   = beat_q[1].ctx;
    hard_d.kind  = beat_q[1].kind;
    hard_d.col   = beat_q[1].col;
    hard_d.last  = beat_q[1].last;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        hard_d.bits[slot][lane] = beat_q[1].slot[slot].valid && lane_mask_1[lane] &&
            bank_rdata_i[slot][lane*PostW+PostW-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    operand_q <= operand_d;
    if (beat_q[1].valid && beat_q[1].kind == BeatInject) begin
      prior_q       <= inj_prior_i;
      prior1_q      <= inj_prior1_i;
      strength_q    <= inj_strength_i;
      take_prior1_q <= beat_q[1].corr ? inj_cond_i : '0;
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

  assign lane_mask_2 = geom_i[ctx_basis(beat_q[2].ctx)].lane_mask;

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
        end else if (take_prior1_q[slot][lane]) begin
          value = PostW'(prior1_q[lane*PriorW+:PriorW]);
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

  // Enable the line store writes a cycle ahead, because the stores register their controls
  assign line_p_write_o = beat_q[1].valid && writes_back(beat_q[1].kind);
  assign line_p_wdata_o = post_2;
  assign line_r_write_o = beat_q[1].valid && is_layer(beat_q[1].kind);
  assign line_r_wdata_o = edge_2;

  // Carry the beat data through stages 3 to 5
  post_beat_t [StageQ:StageShiftY] post_q;
  edge_line_t [StageQ:StageShiftY] edge_q;
  logic [StageQ:StageShiftY][Lanes-1:0] syndrome_pipe_q;
  post_beat_t post_y;
  post_beat_t post_x;
  shift_geom_t geom_3;
  shift_geom_t geom_4;

  assign geom_3.z        = geom_i[ctx_basis(beat_q[StageShiftY].ctx)].z;
  assign geom_3.m        = geom_i[ctx_basis(beat_q[StageShiftY].ctx)].m;
  assign geom_3.lane_col = geom_i[ctx_basis(beat_q[StageShiftY].ctx)].lane_col;
  assign geom_4.z        = geom_i[ctx_basis(beat_q[StageShiftX].ctx)].z;
  assign geom_4.m        = geom_i[ctx_basis(beat_q[StageShiftX].ctx)].m;
  assign geom_4.lane_col = geom_i[ctx_basis(beat_q[StageShiftX].ctx)].lane_col;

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
  late_t late_d;

  assign lane_mask_5 = geom_i[ctx_basis(beat_q[StageQ].ctx)].lane_mask;
  assign z_5 = geom_i[ctx_basis(beat_q[StageQ].ctx)].z;
  assign m_5 = geom_i[ctx_basis(beat_q[StageQ].ctx)].m;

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
      logic [Slots:0] terms;
      terms[Slots] = beat_q[StageQ].first && syndrome_pipe_q[StageQ][lane];
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        terms[slot] = beat_q[StageQ].slot[slot].valid && post_q[StageQ][slot][lane][PostW-1];
      end
      parity_d[lane] = lane_mask_5[lane] && ^terms;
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

  // Advance the beat descriptors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = StageBankData; stage <= StageQ; stage++) begin
        beat_q[stage] <= '0;
      end
      cnu_head_q <= '0;
      parity_o   <= '0;
      hard_o     <= '0;
      late_o     <= '0;
    end else begin
      beat_q[StageBankData] <= beat_i;
      for (int unsigned stage = StageBankData + 1; stage <= StageQ; stage++) begin
        beat_q[stage] <= beat_q[stage-1];
      end
      cnu_head_q <= cnu_head_d;
      parity_o   <= parity_d_ev;
      hard_o     <= hard_d;
      late_o     <= late_d;
    end
  end

  // Assertions
`ifndef KAO_ASSERTIONS_OFF
  logic issue_layer;
  logic layer_open;
  logic layer_follows;
  logic [Slots-1:0] issue_merge;
  logic [Slots-1:0] q_outside;

  assign issue_layer = beat_i.valid && is_layer(beat_i.kind);
  assign layer_open = beat_q[1].valid && is_layer(beat_q[1].kind) && !beat_q[1].last;
  assign layer_follows = issue_layer && !beat_i.first && beat_i.ctx == beat_q[1].ctx &&
      beat_i.layer == beat_q[1].layer && beat_i.beat == beat_q[1].beat + BeatW'(1);

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      issue_merge[slot] = beat_i.valid && beat_i.slot[slot].valid && beat_i.slot[slot].merge_next;
      q_outside[slot]   = 1'b0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (q_d[slot][lane] == {1'b1, {(PostW - 1) {1'b0}}}) begin
          q_outside[slot] = 1'b1;
        end
      end
    end
  end

  // Check the issued beats
  `KAO_ASSERT(LayerBeatsBackToBack, layer_open |-> layer_follows)
  `KAO_ASSERT(LayerStartsFirst, issue_layer && !beat_i.first |-> layer_open)
  `KAO_ASSERT(MergeInLayer, |issue_merge |-> issue_layer && !beat_i.last)
  `KAO_ASSERT_NEVER(CorrRestart,
                    beat_i.valid && beat_i.corr && beat_i.kind == BeatInject && beat_i.restart)

  // Check the outputs
  `KAO_ASSERT_NEVER(QInRange, cnu_head_d.valid && |q_outside)
  `KAO_ASSERT_KNOWN(CnuOutKnown, cnu_o.valid)
  `KAO_ASSERT_KNOWN(ParityKnown, parity_o.valid)
  `KAO_ASSERT_KNOWN(HardKnown, hard_o.valid)
  `KAO_ASSERT_KNOWN(LateKnown, late_o.valid)
`endif

endmodule
