// Posterior write-back path

`include "kao_assert.svh"

module kao_post_back
  import kao_pkg::*;
  import kao_post_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input geom_t [Bases-1:0] geom_i,

    // Beat descriptors, tail k in stage W - k
    input tail_t tail_i,

    // New message at the FIFO head, stage W - 4
    input cmsg_word_t head_msg_i,

    // Line store data, one cycle after each read
    input edge_line_t line_r_rdata_i,
    input post_beat_t line_p_rdata_i,

    // Bank write data and write event, stage W
    output post_beat_t write_data_o,
    output write_ev_t  write_o
);

  // Register the old message in stage W-5
  edge_line_t line_r_q;

  always_ff @(posedge clk_i) begin
    if (tail_i[5].valid && is_layer(tail_i[5].kind)) begin
      line_r_q <= line_r_rdata_i;
    end
  end

  // Form DeltaR in stage W-4
  delta_beat_t delta_d;
  delta_beat_t [3:1] delta_q;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      edge_row_t new_row;
      new_row = beat_row(head_msg_i[lane], tail_i[4].beat);
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        logic signed [DeltaW-1:0] new_message;
        logic signed [DeltaW-1:0] old_message;
        new_message = DeltaW'(edge_message(new_row, tail_i[4].beat, SlotW'(slot)));
        old_message = DeltaW'(edge_message(line_r_q[lane], tail_i[4].beat, SlotW'(slot)));
        delta_d[slot][lane] = (tail_i[4].valid && is_layer(tail_i[4].kind) &&
                               tail_i[4].slot[slot].valid) ? new_message - old_message : '0;
      end
    end
  end

  // Shift back, y in stage W-3 and x in stage W-2
  shift_geom_t geom_inv_y;
  shift_geom_t geom_inv_x;
  delta_beat_t delta_y;
  delta_beat_t delta_x;

  assign geom_inv_y.z        = geom_i[ctx_basis(tail_i[3].ctx)].z;
  assign geom_inv_y.m        = geom_i[ctx_basis(tail_i[3].ctx)].m;
  assign geom_inv_y.lane_col = geom_i[ctx_basis(tail_i[3].ctx)].lane_col;
  assign geom_inv_x.z        = geom_i[ctx_basis(tail_i[2].ctx)].z;
  assign geom_inv_x.m        = geom_i[ctx_basis(tail_i[2].ctx)].m;
  assign geom_inv_x.lane_col = geom_i[ctx_basis(tail_i[2].ctx)].lane_col;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_inverse
    kao_shift #(
        .ElemWidth(DeltaW),
        .Lanes    (Lanes)
    ) u_shift_y (
        .data_i    (delta_q[3][slot]),
        .axis_i    (1'b0),
        .amount_i  (tail_i[3].slot[slot].inverse_y),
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
        .amount_i  (tail_i[2].slot[slot].inverse_x),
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

  // Register the old posterior in stage W-2
  post_beat_t line_p_q;

  always_ff @(posedge clk_i) begin
    if (tail_i[2].valid) begin
      line_p_q <= line_p_rdata_i;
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

  assign lane_mask_merge = geom_i[ctx_basis(tail_i[1].ctx)].lane_mask;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      logic carry_in;
      carry_in = tail_i[0].valid && is_layer(tail_i[0].kind) && tail_i[0].slot[slot].valid &&
          tail_i[0].slot[slot].merge_next;
      slot_written[slot] = tail_i[1].valid && is_layer(tail_i[1].kind) &&
          tail_i[1].slot[slot].valid && !tail_i[1].slot[slot].merge_next;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        logic signed [SumW-1:0] base;
        base = carry_in ? carry_q[slot][lane] : SumW'($signed(line_p_q[slot][lane]));
        sum[slot][lane] = base + SumW'($signed(delta_q[1][slot][lane]));
        write_data_d[slot][lane] = is_layer(tail_i[1].kind) ?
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
    write_d.valid     = tail_i[1].valid;
    write_d.ctx       = tail_i[1].ctx;
    write_d.kind      = tail_i[1].kind;
    write_d.iter_tag  = tail_i[1].iter_tag;
    write_d.iter_last = tail_i[1].iter_last;
    write_d.flip      = flip;
  end

  // Hold the merge carry
  // The carry is reset although no beat reads it before a merge loads it. A
  // netlist started from X would otherwise carry the X through the select and
  // adder cells into the posterior writes of a code without repeated columns.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (tail_i[1].slot[slot].merge_next) begin
          carry_q[slot] <= sum[slot];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tail_i[1].valid) begin
      write_data_q <= write_data_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_o <= '0;
    end else begin
      write_o <= write_d;
    end
  end

  assign write_data_o = write_data_q;

  // Assertions
`ifndef KAO_ASSERTIONS_OFF
  logic [Slots-1:0] carry_open;
  logic [Slots-1:0] carry_match;
  logic [Slots-1:0] write_outside;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      carry_open[slot] = tail_i[0].valid && tail_i[0].slot[slot].merge_next;
      carry_match[slot] = tail_i[1].valid && is_layer(tail_i[1].kind) &&
          tail_i[1].ctx == tail_i[0].ctx && tail_i[1].layer == tail_i[0].layer &&
          tail_i[1].slot[slot].valid && tail_i[1].slot[slot].col == tail_i[0].slot[slot].col;
      write_outside[slot] = 1'b0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (slot_written[slot] && write_data_d[slot][lane] == {1'b1, {(PostW - 1) {1'b0}}}) begin
          write_outside[slot] = 1'b1;
        end
      end
    end
  end

  // Check merge chains
  `KAO_ASSERT(MergeChain, (carry_open & ~carry_match) == '0)

  // Check the write-back
  `KAO_ASSERT_NEVER(WriteInRange, |write_outside)
  `KAO_ASSERT_KNOWN(WriteEventKnown, write_o.valid)
`endif

endmodule
