// Engine region proof harness

module kao_region_props
  import kao_pkg::*;
  import kao_post_pkg::*;
(
    input logic clk_i,

    // Configuration, taken in reset
    input geom_t       [     Bases-1:0] geom_i,
    input logic        [BeatCountW-1:0] max_beats_i,
    input scale_mode_e                  scale_mode_i,
    input logic        [    ScaleW-1:0] scale_param_i,

    // Beats and the other engine inputs, free in every cycle
    input beat_t                                     beat_i,
    input logic  [     Lanes-1:0]                    syn_rd_data_i,
    input logic  [PriorWordW-1:0]                    inj_prior_i,
    input logic  [PriorWordW-1:0]                    inj_prior1_i,
    input logic  [     Slots-1:0][        Lanes-1:0] inj_cond_i,
    input logic  [StrengthWordW-1:0]                 inj_strength_i,
    input logic  [  Contexts-1:0]                    drop_i
);

  localparam int unsigned History = WriteLatencyMax;
  localparam int unsigned MessageAge = StageQ + 1 + CnuLatency;

  // Release reset after the first cycle
  logic rst_ni;
  logic reset_done_q = 1'b0;

  always_ff @(posedge clk_i) begin
    reset_done_q <= 1'b1;
  end

  assign rst_ni = reset_done_q;

  // Hold the configuration from reset on
  geom_t [Bases-1:0] geom;
  logic [BeatCountW-1:0] max_beats;
  scale_mode_e scale_mode;
  logic [ScaleW-1:0] scale_param;

  always_ff @(posedge clk_i) begin
    if (!reset_done_q) begin
      geom        <= geom_i;
      max_beats   <= max_beats_i;
      scale_mode  <= scale_mode_i;
      scale_param <= scale_param_i;
    end
  end

  // Keep the image within the checker's limits
  // Every column of a beat names one of the Cols block columns.
  logic columns_valid;

  always_comb begin
    columns_valid = int'(beat_i.col) < Cols;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (int'(beat_i.slot[slot].col) >= Cols) begin
        columns_valid = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (max_beats >= BeatCountW'(1) && max_beats <= BeatCountW'(MaxBeats));
      assume (!beat_i.valid || columns_valid);
      assume (int'(beat_i.ctx) < Contexts);
    end
  end

  // Connect the engine
  cnu_in_t cnu_in;
  cnu_out_t cnu_out;
  cmsg_word_t msg_rd_data;
  logic syn_rd;
  ctx_t syn_rd_ctx;
  logic [LayerW-1:0] syn_rd_layer;
  parity_ev_t parity;
  write_ev_t write;
  hard_beat_t hard;
  ecc_report_t post_ecc;
  ecc_report_t msg_ecc;
  logic [Contexts-1:0] post_store_err;
  logic [Contexts-1:0] msg_store_err;
  logic msg_store_err_tag;
  logic [Blocks-1:0][4:0] post_access;
  logic [Blocks-1:0][1:0] msg_access;

  kao_post u_post (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .geom_i        (geom),
      .max_beats_i   (max_beats),
      .beat_i        (beat_i),
      .syn_rd_o      (syn_rd),
      .syn_rd_ctx_o  (syn_rd_ctx),
      .syn_rd_layer_o(syn_rd_layer),
      .syn_rd_data_i (syn_rd_data_i),
      .msg_rd_data_i (msg_rd_data),
      .inj_prior_i   (inj_prior_i),
      .inj_prior1_i  (inj_prior1_i),
      .inj_cond_i    (inj_cond_i),
      .inj_strength_i(inj_strength_i),
      .cnu_o         (cnu_in),
      .cnu_i         (cnu_out),
      .parity_o      (parity),
      .write_o       (write),
      .drop_i        (drop_i),
      .hard_o        (hard),
      .ecc_o         (post_ecc),
      .store_err_o   (post_store_err),
      .sram_access_o (post_access)
  );

  kao_cnu u_cnu (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .scale_mode_i (scale_mode),
      .scale_param_i(scale_param),
      .beat_i       (cnu_in),
      .layer_o      (cnu_out)
  );

  kao_msg u_msg (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_i         (beat_i),
      .rd_data_o      (msg_rd_data),
      .wr_i           (cnu_out),
      .ecc_o          (msg_ecc),
      .store_err_o    (msg_store_err),
      .store_err_tag_o(msg_store_err_tag),
      .sram_access_o  (msg_access)
  );

  // Record the issued beats
  typedef struct packed {
    logic valid;
    logic layer_last;
    ctx_t ctx;
    logic [LayerW-1:0] layer;
  } issue_t;

  issue_t issue;
  issue_t [History:1] issue_q;

  always_comb begin
    issue.valid      = beat_i.valid;
    issue.layer_last = beat_i.valid && beat_i.kind == BeatLayer && beat_i.last;
    issue.ctx        = beat_i.ctx;
    issue.layer      = beat_i.layer;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
    end else begin
      issue_q <= {issue_q[History-1:1], issue};
    end
  end

  // Find the beat whose write-back is due, issued W cycles ago
  logic [WriteLatencyW-1:0] latency;
  issue_t write_issue;

  assign latency = write_latency(max_beats);

  always_comb begin
    write_issue = '0;
    for (int unsigned age = 1; age <= History; age++) begin
      if (WriteLatencyW'(age) == latency) begin
        write_issue = issue_q[age];
      end
    end
  end

  // Bound a word to the region of one context
  function automatic logic post_region(logic [BankAddrW-1:0] address, ctx_t ctx);
    return int'(address) >= int'(ctx) * Cols && int'(address) < (int'(ctx) + 1) * Cols;
  endfunction

  function automatic logic msg_region(logic [MsgAddrW-1:0] address, ctx_t ctx);
    return int'(address) >= int'(ctx) * Layers && int'(address) < (int'(ctx) + 1) * Layers;
  endfunction

  // Check every bank and message access against its beat
  // ReadInRegion and WriteInRegion of kao_post and kao_msg check the same in
  // simulation. The message write has no end-to-end RTL counterpart.
  logic [Slots-1:0] post_read_ok;
  logic [Slots-1:0] post_write_ok;
  logic msg_read_ok;
  logic msg_write_ok;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      post_read_ok[slot] = !u_post.bank_read[slot] ||
          post_region(u_post.bank_raddr[slot], beat_i.ctx);
      post_write_ok[slot] = !u_post.bank_write[slot] ||
          (write_issue.valid && post_region(u_post.bank_waddr_q[slot], write_issue.ctx));
    end
    msg_read_ok = !u_msg.read_en || msg_region(u_msg.read_addr, beat_i.ctx);
    msg_write_ok = !cnu_out.valid || (issue_q[MessageAge].layer_last &&
        msg_region(u_msg.write_addr, issue_q[MessageAge].ctx) &&
        u_msg.write_addr[LayerW-1:0] == issue_q[MessageAge].layer);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      post_reads : assert (&post_read_ok);
      post_writes : assert (&post_write_ok);
      msg_reads : assert (msg_read_ok);
      msg_writes : assert (msg_write_ok);
    end
  end

endmodule
