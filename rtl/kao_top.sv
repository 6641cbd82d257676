// kaolin-bpd top level

`include "kao_assert.svh"

module kao_top
  import kao_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic                                  test_en_i,

  // APB4 subordinate
  input  logic                                  psel_i,
  input  logic                                  penable_i,
  input  logic                                  pwrite_i,
  input  logic [ApbAddrW-1:0]                   paddr_i,
  input  logic [ApbDataW-1:0]                   pwdata_i,
  input  logic [ApbDataW/8-1:0]                 pstrb_i,
  input  logic [2:0]                            pprot_i,
  output logic [ApbDataW-1:0]                   prdata_o,
  output logic                                  pready_o,
  output logic                                  pslverr_o,

  // Syndrome streams, one per block
  input  logic [Blocks-1:0]                     syn_tvalid_i,
  output logic [Blocks-1:0]                     syn_tready_o,
  input  logic [Blocks-1:0][SynDataW-1:0]       syn_tdata_i,
  input  logic [Blocks-1:0][SynUserW-1:0]       syn_tuser_i,
  input  logic [Blocks-1:0]                     syn_tlast_i,

  // Frame-update streams, one per block
  output logic [Blocks-1:0]                     frm_tvalid_o,
  input  logic [Blocks-1:0]                     frm_tready_i,
  output logic [Blocks-1:0][FrmDataW-1:0]       frm_tdata_o,
  output logic [Blocks-1:0][FrmUserW-1:0]       frm_tuser_o,
  output logic [Blocks-1:0]                     frm_tlast_o,

  // AXI4 manager
  output logic [AxiIdW-1:0]                     m_axi_awid_o,
  output logic [AxiAddrW-1:0]                   m_axi_awaddr_o,
  output logic [AxiLenW-1:0]                    m_axi_awlen_o,
  output logic [2:0]                            m_axi_awsize_o,
  output logic [1:0]                            m_axi_awburst_o,
  output logic [3:0]                            m_axi_awcache_o,
  output logic [2:0]                            m_axi_awprot_o,
  output logic                                  m_axi_awvalid_o,
  input  logic                                  m_axi_awready_i,
  output logic [AxiDataW-1:0]                   m_axi_wdata_o,
  output logic [AxiDataW/8-1:0]                 m_axi_wstrb_o,
  output logic                                  m_axi_wlast_o,
  output logic                                  m_axi_wvalid_o,
  input  logic                                  m_axi_wready_i,
  input  logic [AxiIdW-1:0]                     m_axi_bid_i,
  input  logic [1:0]                            m_axi_bresp_i,
  input  logic                                  m_axi_bvalid_i,
  output logic                                  m_axi_bready_o,
  output logic [AxiIdW-1:0]                     m_axi_arid_o,
  output logic [AxiAddrW-1:0]                   m_axi_araddr_o,
  output logic [AxiLenW-1:0]                    m_axi_arlen_o,
  output logic [2:0]                            m_axi_arsize_o,
  output logic [1:0]                            m_axi_arburst_o,
  output logic [3:0]                            m_axi_arcache_o,
  output logic [2:0]                            m_axi_arprot_o,
  output logic                                  m_axi_arvalid_o,
  input  logic                                  m_axi_arready_i,
  input  logic [AxiIdW-1:0]                     m_axi_rid_i,
  input  logic [AxiDataW-1:0]                   m_axi_rdata_i,
  input  logic [1:0]                            m_axi_rresp_i,
  input  logic                                  m_axi_rlast_i,
  input  logic                                  m_axi_rvalid_i,
  output logic                                  m_axi_rready_o,

  // Interrupt
  output logic                                  irq_o
);

  localparam int unsigned SramAccessW = 7;

  // Clocks and reset
  logic rst_n;
  logic port_en;
  logic clk_engine;
  logic engine_en;

  // Block control
  logic [Blocks-1:0] run;
  logic [Blocks-1:0] stop;
  logic [Blocks-1:0] running;
  logic [Blocks-1:0] active;
  logic [Blocks-1:0] debug_mode;
  logic [Blocks-1:0] nostall;
  logic [BlockW:0] running_blocks;
  logic [FifoLevelW-1:0] watermark;
  logic [DeadlineW-1:0] deadline;
  logic clk_gate_en;
  logic clk_force;

  // Configuration
  params_t params;
  geom_t [Bases-1:0] geom;
  base_table_t [Bases-1:0] base_table;
  cfg_write_t cfg_write;
  logic table_update;
  logic tables_settled;

  // Image fetch
  logic fetch_start;
  logic [AxiAddrW-1:0] fetch_base;
  logic [AxiAddrW-1:0] fetch_len;
  logic fetch_abort;
  logic img_valid;
  logic [ImageWordW-1:0] img_data;
  logic img_err;
  logic img_last;
  logic fetch_busy;

  // Escalation ring
  logic [AxiAddrW-1:0] esc_base;
  logic [EscIndexW-1:0] esc_size;
  logic [EscIndexW-1:0] esc_cons;
  logic [EscIndexW-1:0] esc_prod;
  logic ring_clear;
  logic [Blocks-1:0] escalation;
  logic [Blocks-1:0] esc_drop;
  logic dma_err;
  logic [Blocks-1:0] dma_idle;
  esc_beat_t [Blocks-1:0] esc_beat;
  logic [Blocks-1:0] esc_ready;

  // Ingress status per block
  logic [Blocks-1:0][Bases-1:0] last_valid;
  logic [Blocks-1:0][Bases-1:0] last_empty;
  logic [Blocks-1:0][Bases-1:0][RoundW-1:0] last_round;
  logic [Blocks-1:0][Bases-1:0][FifoLevelW-1:0] fifo_level;
  logic [Blocks-1:0] backpressure;
  logic [Blocks-1:0] overflow;
  logic [Blocks-1:0] seq_err;
  logic [Blocks-1:0] halted;
  logic [Blocks-1:0] round_done;
  logic [Blocks-1:0] watermark_hit;

  // Windows, in context order
  logic [Contexts-1:0] win_valid;
  window_t [Contexts-1:0] win;
  logic [Contexts-1:0] win_ready;
  logic [Contexts-1:0][WinRounds-1:0] round_nonzero;
  logic [Contexts-1:0] deadline_hit;
  logic [Contexts-1:0] skip;
  logic [Blocks-1:0] window_drained;
  logic [Blocks-1:0] latency_valid;
  logic [Blocks-1:0][TimeW-1:0] latency;

  // Layer syndrome read
  logic syn_rd;
  ctx_t syn_rd_ctx;
  logic [LayerW-1:0] syn_rd_layer;
  logic [Lanes-1:0] syn_rd_data;
  logic [Blocks-1:0][Lanes-1:0] syn_rd_block_data;
  block_t syn_rd_block_q;

  // Engine
  beat_t beat;
  beat_t beat_post;
  beat_t beat_msg;
  logic [Contexts-1:0] win_start;
  logic [Contexts-1:0] win_skip;
  logic verdict_valid;
  ctx_t verdict_ctx;
  logic verdict_converged;
  logic [ScoreW-1:0] verdict_score;
  logic [Contexts-1:0] drop;
  logic solve_done;
  ctx_t solve_done_ctx;
  logic engine_busy;
  logic [Blocks-1:0] issue_block;
  logic [Blocks-1:0] corr_leg;
  logic [Blocks-1:0] corr_win;
  cmsg_word_t msg_rd_data;
  logic [PriorWordW-1:0] inj_prior;
  logic [PriorWordW-1:0] inj_prior1;
  logic [Slots-1:0][Lanes-1:0] inj_cond;
  logic [StrengthWordW-1:0] inj_strength;
  cnu_in_t cnu_in;
  cnu_out_t cnu_out;
  parity_ev_t parity_ev;
  write_ev_t write_ev;
  hard_beat_t hard_beat;

  // Commit
  logic result_valid;
  win_result_t result;
  logic result_ready;
  logic [Contexts-1:0] record_free;
  logic relay_rd;
  ctx_t relay_rd_ctx;
  logic [ColW-1:0] relay_rd_col;
  logic [WinRounds-1:0][Lanes-1:0] relay_rd_data;
  logic relay_rd_err;
  logic patch_valid;
  ctx_t patch_ctx;
  logic [ColW-1:0] patch_col;
  patch_word_t patch_data;
  logic release_valid;
  ctx_t release_ctx;
  logic release_escalate;
  esc_header_t release_header;
  logic release_debug;
  logic [Blocks-1:0] commit_idle;
  logic [Blocks-1:0] drained;

  // Port handshakes before the reset gate
  logic [Blocks-1:0] syn_tready;
  logic [Blocks-1:0] frm_tvalid;
  logic awvalid;
  logic wvalid;
  logic bready;
  logic arvalid;
  logic rready;

  // Activity per block
  logic [Blocks-1:0][3:0] sram_ingress;
  logic [Blocks-1:0][4:0] sram_post;
  logic [Blocks-1:0][1:0] sram_msg;
  logic [Blocks-1:0][3:0] sram_relay;
  logic [Blocks-1:0][1:0] sram_commit;
  logic [Blocks-1:0][SramAccessW-1:0] sram_access;

  // Store read checks
  ecc_report_t [EccUnits-1:0] ecc_report;
  logic [Contexts-1:0] store_err_post;
  logic [Contexts-1:0] store_err_msg;
  logic store_err_msg_tag;
  logic [Contexts-1:0] store_err_relay;

  // Correlated exchange between kao_sched and kao_relay
  logic solve_corr;
  logic [Contexts-1:0] xchg_req;
  logic [Contexts-1:0] xchg_token;
  logic [Contexts-1:0][WinRounds-1:0] xchg_shared;
  logic [Contexts-1:0] xchg_done;
  logic [Contexts-1:0] xchg_copy;
  logic [Contexts-1:0] cond_held;

  // Reset synchronizer
  kao_reset_sync u_reset_sync (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .test_en_i (test_en_i),
    .rst_no    (rst_n),
    .port_en_o (port_en)
  );

  // Engine clock gate
  assign engine_en = engine_busy | clk_force | ~clk_gate_en;

  kao_clk_gate u_engine_gate (
    .clk_i     (clk_i),
    .en_i      (engine_en),
    .test_en_i (test_en_i),
    .clk_o     (clk_engine)
  );

  // Registers and image checker
  kao_csr u_csr (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .port_en_i        (port_en),
    .psel_i           (psel_i),
    .penable_i        (penable_i),
    .pwrite_i         (pwrite_i),
    .paddr_i          (paddr_i),
    .pwdata_i         (pwdata_i),
    .pstrb_i          (pstrb_i),
    .pprot_i          (pprot_i),
    .prdata_o         (prdata_o),
    .pready_o         (pready_o),
    .pslverr_o        (pslverr_o),
    .run_o            (run),
    .stop_o           (stop),
    .running_o        (running),
    .active_o         (active),
    .debug_o          (debug_mode),
    .nostall_o        (nostall),
    .running_blocks_o (running_blocks),
    .watermark_o      (watermark),
    .deadline_o       (deadline),
    .clk_gate_en_o    (clk_gate_en),
    .clk_force_o      (clk_force),
    .esc_base_o       (esc_base),
    .esc_size_o       (esc_size),
    .esc_cons_o       (esc_cons),
    .esc_prod_i       (esc_prod),
    .ring_clear_o     (ring_clear),
    .params_o         (params),
    .geom_o           (geom),
    .table_o          (base_table),
    .cfg_write_o      (cfg_write),
    .table_update_o   (table_update),
    .tables_settled_i (tables_settled),
    .fetch_start_o    (fetch_start),
    .fetch_base_o     (fetch_base),
    .fetch_len_o      (fetch_len),
    .fetch_abort_o    (fetch_abort),
    .img_valid_i      (img_valid),
    .img_data_i       (img_data),
    .img_err_i        (img_err),
    .img_last_i       (img_last),
    .fetch_busy_i     (fetch_busy),
    .fifo_level_i     (fifo_level),
    .backpressure_i   (backpressure),
    .overflow_i       (overflow),
    .seq_err_i        (seq_err),
    .halted_i         (halted),
    .last_valid_i     (last_valid),
    .last_round_i     (last_round),
    .drained_i        (drained),
    .dma_err_i        (dma_err),
    .engine_active_i  (engine_en),
    .engine_busy_i    (engine_busy),
    .round_done_i     (round_done),
    .result_fire_i    (result_valid & result_ready),
    .result_i         (result),
    .release_valid_i  (release_valid),
    .release_header_i (release_header),
    .latency_valid_i  (latency_valid),
    .latency_i        (latency),
    .escalation_i     (escalation),
    .esc_drop_i       (esc_drop),
    .sram_access_i    (sram_access),
    .corr_leg_i       (corr_leg),
    .corr_win_i       (corr_win),
    .issue_block_i    (issue_block),
    .ecc_i            (ecc_report),
    .irq_o            (irq_o)
  );

  // Ingress and windows of each block
  for (genvar b = 0; b < Blocks; b++) begin : g_block
    logic arrive_valid;
    basis_e arrive_basis;
    logic [RoundW-1:0] arrive_round;
    logic readout;
    logic fifo_rd_req;
    basis_e fifo_rd_basis;
    logic [RoundW-1:0] fifo_rd_round;
    logic fifo_rd_gnt;
    logic [DetW-1:0] fifo_rd_data;
    logic fifo_rd_err;
    logic [Bases-1:0] fifo_free;
    logic syn_rd_here;
    logic patch_here;
    logic release_here;

    // Decode the block of each context-tagged request
    assign syn_rd_here = syn_rd && ctx_block(syn_rd_ctx) == block_t'(b);
    assign patch_here = patch_valid && ctx_block(patch_ctx) == block_t'(b);
    assign release_here = release_valid && ctx_block(release_ctx) == block_t'(b);

    kao_ingress #(
      .Block (block_t'(b))
    ) u_ingress (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .syn_tvalid_i    (syn_tvalid_i[b]),
      .syn_tready_o    (syn_tready[b]),
      .syn_tdata_i     (syn_tdata_i[b]),
      .syn_tuser_i     (syn_tuser_i[b]),
      .syn_tlast_i     (syn_tlast_i[b]),
      .run_i           (run[b]),
      .stop_i          (stop[b]),
      .running_i       (active[b]),
      .nostall_i       (nostall[b]),
      .mem_basis_i     (params.mem_basis),
      .geom_i          (geom),
      .arrive_valid_o  (arrive_valid),
      .arrive_basis_o  (arrive_basis),
      .arrive_round_o  (arrive_round),
      .last_valid_o    (last_valid[b]),
      .last_empty_o    (last_empty[b]),
      .last_round_o    (last_round[b]),
      .readout_o       (readout),
      .fifo_rd_req_i   (fifo_rd_req),
      .fifo_rd_basis_i (fifo_rd_basis),
      .fifo_rd_round_i (fifo_rd_round),
      .fifo_rd_gnt_o   (fifo_rd_gnt),
      .fifo_rd_data_o  (fifo_rd_data),
      .fifo_rd_err_o   (fifo_rd_err),
      .fifo_free_i     (fifo_free),
      .ecc_o           (ecc_report[EccShared+b]),
      .fifo_level_o    (fifo_level[b]),
      .backpressure_o  (backpressure[b]),
      .overflow_o      (overflow[b]),
      .seq_err_o       (seq_err[b]),
      .halted_o        (halted[b]),
      .round_done_o    (round_done[b]),
      .sram_access_o   (sram_ingress[b])
    );

    kao_window #(
      .Block (block_t'(b))
    ) u_window (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .run_i              (run[b]),
      .mem_basis_i        (params.mem_basis),
      .geom_i             (geom),
      .table_i            (base_table),
      .deadline_i         (deadline),
      .running_blocks_i   (running_blocks),
      .esc_enable_i       (esc_size != '0),
      .arrive_valid_i     (arrive_valid),
      .arrive_basis_i     (arrive_basis),
      .arrive_round_i     (arrive_round),
      .last_valid_i       (last_valid[b]),
      .last_empty_i       (last_empty[b]),
      .last_round_i       (last_round[b]),
      .readout_i          (readout),
      .fifo_rd_req_o      (fifo_rd_req),
      .fifo_rd_basis_o    (fifo_rd_basis),
      .fifo_rd_round_o    (fifo_rd_round),
      .fifo_rd_gnt_i      (fifo_rd_gnt),
      .fifo_rd_data_i     (fifo_rd_data),
      .fifo_rd_err_i      (fifo_rd_err),
      .fifo_free_o        (fifo_free),
      .win_valid_o        (win_valid[Bases*b+:Bases]),
      .win_o              (win[Bases*b+:Bases]),
      .win_ready_i        (win_ready[Bases*b+:Bases]),
      .round_nonzero_o    (round_nonzero[Bases*b+:Bases]),
      .deadline_hit_o     (deadline_hit[Bases*b+:Bases]),
      .syn_rd_i           (syn_rd_here),
      .syn_rd_ctx_i       (ctx_basis(syn_rd_ctx)),
      .syn_rd_layer_i     (syn_rd_layer),
      .syn_rd_data_o      (syn_rd_block_data[b]),
      .patch_valid_i      (patch_here),
      .patch_ctx_i        (ctx_basis(patch_ctx)),
      .patch_col_i        (patch_col),
      .patch_data_i       (patch_data),
      .release_valid_i    (release_here),
      .release_ctx_i      (ctx_basis(release_ctx)),
      .release_escalate_i (release_escalate),
      .release_header_i   (release_header),
      .release_debug_i    (release_debug),
      .esc_o              (esc_beat[b]),
      .esc_ready_i        (esc_ready[b]),
      .latency_valid_o    (latency_valid[b]),
      .latency_o          (latency[b]),
      .drained_o          (window_drained[b])
    );

    // Compare either FIFO of the block with the watermark
    assign watermark_hit[b] = fifo_level[b][BasisX] > watermark ||
        fifo_level[b][BasisZ] > watermark;

    // Drain on the block's own window, commit and escalation records
    assign drained[b] = window_drained[b] & commit_idle[b] & dma_idle[b];

    // Sum the block's store accesses
    assign sram_access[b] = SramAccessW'(sram_ingress[b]) + SramAccessW'(sram_post[b]) +
        SramAccessW'(sram_msg[b]) + SramAccessW'(sram_relay[b]) + SramAccessW'(sram_commit[b]);
  end

  // Return the syndrome word of the block read in the cycle before
  // The window registers the read and answers a cycle later, so the answer is
  // picked by the registered block.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      syn_rd_block_q <= '0;
    end else if (syn_rd) begin
      syn_rd_block_q <= ctx_block(syn_rd_ctx);
    end
  end

  always_comb begin
    syn_rd_data = '0;
    for (int unsigned block = 0; block < Blocks; block++) begin
      if (syn_rd_block_q == block_t'(block)) begin
        syn_rd_data = syn_rd_block_data[block];
      end
    end
  end

  // Layer sequencer and arbiter
  kao_sched u_sched (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .run_i               (run),
    .params_i            (params),
    .mem_basis_i         (params.mem_basis),
    .geom_i              (geom),
    .table_i             (base_table),
    .watermark_hit_i     (watermark_hit),
    .deadline_hit_i      (deadline_hit),
    .table_update_i      (table_update),
    .tables_settled_o    (tables_settled),
    .win_valid_i         (win_valid),
    .win_i               (win),
    .win_ready_o         (win_ready),
    .skip_i              (skip),
    .beat_o              (beat),
    .beat_post_o         (beat_post),
    .beat_msg_o          (beat_msg),
    .win_start_o         (win_start),
    .win_skip_o          (win_skip),
    .verdict_valid_i     (verdict_valid),
    .verdict_ctx_i       (verdict_ctx),
    .verdict_converged_i (verdict_converged),
    .verdict_score_i     (verdict_score),
    .solve_done_i        (solve_done),
    .solve_done_ctx_i    (solve_done_ctx),
    .solve_corr_i        (solve_corr),
    .last_valid_i        (last_valid),
    .last_empty_i        (last_empty),
    .last_round_i        (last_round),
    .xchg_req_o          (xchg_req),
    .xchg_token_o        (xchg_token),
    .xchg_shared_o       (xchg_shared),
    .xchg_done_i         (xchg_done),
    .xchg_copy_i         (xchg_copy),
    .cond_held_o         (cond_held),
    .corr_leg_o          (corr_leg),
    .corr_win_o          (corr_win),
    .store_err_i         (store_err_post | store_err_relay),
    .msg_store_err_i     (store_err_msg),
    .msg_store_err_tag_i (store_err_msg_tag),
    .drop_i              (drop),
    .debug_i             (debug_mode),
    .record_free_i       (record_free),
    .result_valid_o      (result_valid),
    .result_o            (result),
    .result_ready_i      (result_ready),
    .issue_block_o       (issue_block),
    .engine_busy_o       (engine_busy)
  );

  // Posterior banks and edge datapath
  kao_post u_post (
    .clk_i          (clk_engine),
    .rst_ni         (rst_n),
    .geom_i         (geom),
    .max_beats_i    (params.max_beats),
    .beat_i         (beat_post),
    .syn_rd_o       (syn_rd),
    .syn_rd_ctx_o   (syn_rd_ctx),
    .syn_rd_layer_o (syn_rd_layer),
    .syn_rd_data_i  (syn_rd_data),
    .msg_rd_data_i  (msg_rd_data),
    .inj_prior_i    (inj_prior),
    .inj_prior1_i   (inj_prior1),
    .inj_cond_i     (inj_cond),
    .inj_strength_i (inj_strength),
    .cnu_o          (cnu_in),
    .cnu_i          (cnu_out),
    .parity_o       (parity_ev),
    .write_o        (write_ev),
    .drop_i         (drop),
    .hard_o         (hard_beat),
    .ecc_o          (ecc_report[EccPost]),
    .store_err_o    (store_err_post),
    .sram_access_o  (sram_post)
  );

  // Check-node unit
  kao_cnu u_cnu (
    .clk_i         (clk_engine),
    .rst_ni        (rst_n),
    .scale_mode_i  (params.scale_mode),
    .scale_param_i (params.scale_param),
    .beat_i        (cnu_in),
    .layer_o       (cnu_out)
  );

  // Compressed message store
  kao_msg u_msg (
    .clk_i           (clk_engine),
    .rst_ni          (rst_n),
    .beat_i          (beat_msg),
    .rd_data_o       (msg_rd_data),
    .wr_i            (cnu_out),
    .ecc_o           (ecc_report[EccMsg]),
    .store_err_o     (store_err_msg),
    .store_err_tag_o (store_err_msg_tag),
    .sram_access_o   (sram_msg)
  );

  // The engine reports must be zero while the engine clock is stopped
  `KAO_ASSERT_CLK(EngineReportsIdle, !engine_en && !test_en_i |-> ecc_report[EccPost] == '0 &&
                  ecc_report[EccMsg] == '0 && store_err_post == '0 && store_err_msg == '0 &&
                  !store_err_msg_tag, clk_i, rst_n)

  // Convergence and skip
  kao_conv u_conv (
    .clk_i               (clk_engine),
    .rst_ni              (rst_n),
    .parity_i            (parity_ev),
    .write_i             (write_ev),
    .verdict_valid_o     (verdict_valid),
    .verdict_ctx_o       (verdict_ctx),
    .verdict_converged_o (verdict_converged),
    .verdict_score_o     (verdict_score),
    .drop_o              (drop),
    .win_i               (win),
    .round_nonzero_i     (round_nonzero),
    .skip_o              (skip)
  );

  // Restart legs and selection
  kao_relay u_relay (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .geom_i           (geom),
    .cfg_write_i      (cfg_write),
    .beat_i           (beat),
    .win_start_i      (win_start),
    .win_skip_i       (win_skip),
    .inj_prior_o      (inj_prior),
    .inj_prior1_o     (inj_prior1),
    .inj_strength_o   (inj_strength),
    .hard_i           (hard_beat),
    .solve_done_o     (solve_done),
    .solve_done_ctx_o (solve_done_ctx),
    .rd_i             (relay_rd),
    .rd_ctx_i         (relay_rd_ctx),
    .rd_col_i         (relay_rd_col),
    .rd_data_o        (relay_rd_data),
    .rd_err_o         (relay_rd_err),
    .xchg_req_i       (xchg_req),
    .xchg_token_i     (xchg_token),
    .xchg_shared_i    (xchg_shared),
    .xchg_done_o      (xchg_done),
    .xchg_copy_o      (xchg_copy),
    .cond_held_i      (cond_held),
    .inj_cond_o       (inj_cond),
    .solve_corr_o     (solve_corr),
    .ecc_o            (ecc_report[EccRelay]),
    .store_err_o      (store_err_relay),
    .sram_access_o    (sram_relay)
  );

  // Commit and frame output
  kao_commit u_commit (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .run_i              (run),
    .esc_enable_i       (esc_size != '0),
    .geom_i             (geom),
    .cfg_write_i        (cfg_write),
    .result_valid_i     (result_valid),
    .result_i           (result),
    .result_ready_o     (result_ready),
    .record_free_o      (record_free),
    .rd_o               (relay_rd),
    .rd_ctx_o           (relay_rd_ctx),
    .rd_col_o           (relay_rd_col),
    .rd_data_i          (relay_rd_data),
    .rd_err_i           (relay_rd_err),
    .patch_valid_o      (patch_valid),
    .patch_ctx_o        (patch_ctx),
    .patch_col_o        (patch_col),
    .patch_data_o       (patch_data),
    .release_valid_o    (release_valid),
    .release_ctx_o      (release_ctx),
    .release_escalate_o (release_escalate),
    .release_header_o   (release_header),
    .release_debug_o    (release_debug),
    .frm_tvalid_o       (frm_tvalid),
    .frm_tready_i       (frm_tready_i),
    .frm_tdata_o        (frm_tdata_o),
    .frm_tuser_o        (frm_tuser_o),
    .frm_tlast_o        (frm_tlast_o),
    .idle_o             (commit_idle),
    .sram_access_o      (sram_commit),
    .ecc_o              (ecc_report[EccCommit])
  );

  // AXI4 manager
  kao_dma u_dma (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .fetch_start_i   (fetch_start),
    .fetch_base_i    (fetch_base),
    .fetch_len_i     (fetch_len),
    .fetch_abort_i   (fetch_abort),
    .img_valid_o     (img_valid),
    .img_data_o      (img_data),
    .img_err_o       (img_err),
    .img_last_o      (img_last),
    .fetch_busy_o    (fetch_busy),
    .ring_clear_i    (ring_clear),
    .esc_i           (esc_beat),
    .esc_ready_o     (esc_ready),
    .esc_base_i      (esc_base),
    .esc_size_i      (esc_size),
    .esc_cons_i      (esc_cons),
    .esc_prod_o      (esc_prod),
    .escalation_o    (escalation),
    .esc_drop_o      (esc_drop),
    .dma_err_o       (dma_err),
    .idle_o          (dma_idle),
    .ecc_o           (ecc_report[EccDma]),
    .m_axi_awid_o    (m_axi_awid_o),
    .m_axi_awaddr_o  (m_axi_awaddr_o),
    .m_axi_awlen_o   (m_axi_awlen_o),
    .m_axi_awsize_o  (m_axi_awsize_o),
    .m_axi_awburst_o (m_axi_awburst_o),
    .m_axi_awcache_o (m_axi_awcache_o),
    .m_axi_awprot_o  (m_axi_awprot_o),
    .m_axi_awvalid_o (awvalid),
    .m_axi_awready_i (m_axi_awready_i),
    .m_axi_wdata_o   (m_axi_wdata_o),
    .m_axi_wstrb_o   (m_axi_wstrb_o),
    .m_axi_wlast_o   (m_axi_wlast_o),
    .m_axi_wvalid_o  (wvalid),
    .m_axi_wready_i  (m_axi_wready_i),
    .m_axi_bid_i     (m_axi_bid_i),
    .m_axi_bresp_i   (m_axi_bresp_i),
    .m_axi_bvalid_i  (m_axi_bvalid_i),
    .m_axi_bready_o  (bready),
    .m_axi_arid_o    (m_axi_arid_o),
    .m_axi_araddr_o  (m_axi_araddr_o),
    .m_axi_arlen_o   (m_axi_arlen_o),
    .m_axi_arsize_o  (m_axi_arsize_o),
    .m_axi_arburst_o (m_axi_arburst_o),
    .m_axi_arcache_o (m_axi_arcache_o),
    .m_axi_arprot_o  (m_axi_arprot_o),
    .m_axi_arvalid_o (arvalid),
    .m_axi_arready_i (m_axi_arready_i),
    .m_axi_rid_i     (m_axi_rid_i),
    .m_axi_rdata_i   (m_axi_rdata_i),
    .m_axi_rresp_i   (m_axi_rresp_i),
    .m_axi_rlast_i   (m_axi_rlast_i),
    .m_axi_rvalid_i  (m_axi_rvalid_i),
    .m_axi_rready_o  (rready)
  );

  // Close the ports in reset
  // The port enable is a flop of its own in the reset synchronizer, so no port
  // handshake is timed through the reset tree.
  assign syn_tready_o = syn_tready & {Blocks{port_en}};
  assign frm_tvalid_o = frm_tvalid & {Blocks{port_en}};
  assign m_axi_awvalid_o = awvalid & port_en;
  assign m_axi_wvalid_o = wvalid & port_en;
  assign m_axi_bready_o = bready & port_en;
  assign m_axi_arvalid_o = arvalid & port_en;
  assign m_axi_rready_o = rready & port_en;

  // Port protocol checks
`ifndef KAO_ASSERTIONS_OFF
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] BeatSize = 3'($clog2(AxiDataW / 8));
  localparam logic [3:0] CacheModifiable = 4'b0011;
  localparam int unsigned ReadsMax = 4;
  localparam int unsigned CreditW = 12;

  logic apb_access;
  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic r_last_fire;
  logic [CreditW-1:0] aw_pending;
  logic [CreditW-1:0] w_room;
  logic [CreditW-1:0] w_credit_q;
  logic [AxiLenW-1:0] w_index_q;
  logic [2:0] reads_open_q;

  // Expect PSLVERR for unlisted addresses and the wrong direction
  // The global map holds the shared registers and the global counters, and the
  // bank of block b at RegBlockBase * (b + 1) holds the block registers and the
  // block counters. A bank beyond the last block is unlisted.
  function automatic logic apb_error(logic [ApbAddrW-1:0] addr, logic write);
    logic read_only;
    logic write_only;
    logic listed;
    logic [RegBlockW-1:0] offset;
    int unsigned bank;
    logic [4:0] slot;
    offset = addr[RegBlockW-1:0];
    bank = int'(addr[ApbAddrW-1:RegBlockW]);
    read_only = 1'b0;
    write_only = 1'b0;
    listed = 1'b0;
    if (bank == 0) begin
      read_only = addr inside {RegId, RegVersion, RegStatus, RegCfgStatus, RegEscProd};
      write_only = addr == RegIrqTest;
      listed = read_only || write_only || addr inside {RegCtrl, RegCfgBase, RegCfgLen,
          RegEscBase, RegEscSize, RegEscCons, RegWatermark, RegDeadline, RegIrqStatus,
          RegIrqEnable, RegClkCtrl, RegEccLog};
    end else if (bank <= Blocks) begin
      read_only = ApbAddrW'(offset) inside {RegStatus, RegFifoLevel, RegLastRound};
      write_only = ApbAddrW'(offset) == RegIrqTest;
      listed = read_only || write_only || ApbAddrW'(offset) inside {RegCtrl, RegIrqStatus,
          RegIrqEnable};
    end
    if (bank <= Blocks && ApbAddrW'(offset) >= RegCounterBase &&
        ApbAddrW'(offset) < RegCounterBase + ApbAddrW'(4 * Counters) && offset[1:0] == 2'b00) begin
      slot = 5'((ApbAddrW'(offset) - RegCounterBase) >> 2);
      if (bank == 0 ? GlobalCounters[slot] : BlockCounters[slot]) begin
        listed = 1'b1;
        read_only = 1'b1;
      end
    end
    return !listed || (write && read_only) || (!write && write_only);
  endfunction

  assign apb_access = psel_i && penable_i;
  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;
  assign w_fire = m_axi_wvalid_o && m_axi_wready_i;
  assign ar_fire = m_axi_arvalid_o && m_axi_arready_i;
  assign r_last_fire = m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i;
  assign aw_pending = m_axi_awvalid_o ? CreditW'(m_axi_awlen_o) + 1'b1 : '0;
  assign w_room = w_credit_q + aw_pending;

  // Track announced write beats, the beat in the burst and open reads
  // Write data may run ahead of its address, so a burst counts as announced
  // from the cycle its AWVALID rises.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      w_credit_q <= '0;
      w_index_q <= '0;
      reads_open_q <= '0;
    end else begin
      w_credit_q <= w_credit_q + (aw_fire ? CreditW'(m_axi_awlen_o) + 1'b1 : '0)
          - CreditW'(w_fire);
      if (w_fire) begin
        w_index_q <= m_axi_wlast_o ? '0 : w_index_q + 1'b1;
      end
      reads_open_q <= reads_open_q + 3'(ar_fire) - 3'(r_last_fire);
    end
  end

  // Nothing is accepted in reset
  `KAO_ASSERT_CLK(ClosedInReset, !rst_n |-> syn_tready_o == '0 && frm_tvalid_o == '0 &&
                  !m_axi_awvalid_o && !m_axi_wvalid_o && !m_axi_bready_o && !m_axi_arvalid_o &&
                  !m_axi_rready_o && !pready_o, clk_i, 1'b1)
  `KAO_ASSERT_CLK(IrqLowInReset, !rst_n |-> !irq_o, clk_i, 1'b1)

  // APB4 response
  `KAO_ASSERT_CLK(ApbReadyInAccess, apb_access |-> pready_o, clk_i, rst_n)
  `KAO_ASSERT_CLK(ApbErrorOnlyInAccess, pslverr_o |-> apb_access, clk_i, rst_n)
  `KAO_ASSERT_CLK(ApbErrorAsListed, apb_access |-> pslverr_o == apb_error(paddr_i, pwrite_i), clk_i,
                  rst_n)
  `KAO_ASSERT_KNOWN_CLK(ApbResponseKnown, {pready_o, pslverr_o}, clk_i, rst_n)

  // Streams of each block
  for (genvar b = 0; b < Blocks; b++) begin : g_stream_check
    `KAO_ASSERT_CLK(ActiveOnlyRunning, active[b] |-> running[b], clk_i, rst_n)
    `KAO_ASSERT_CLK(SynReadyOnlyRunning, syn_tready_o[b] |-> active[b], clk_i, rst_n)
    `KAO_ASSERT_CLK(SynReadyNoStall, active[b] && nostall[b] |-> syn_tready_o[b], clk_i, rst_n)
    `KAO_ASSERT_CLK(SynReadyHalted, active[b] && halted[b] |-> syn_tready_o[b], clk_i, rst_n)
    `KAO_ASSERT_CLK(SynValidHeld, syn_tvalid_i[b] && !syn_tready_o[b] |=> syn_tvalid_i[b], clk_i,
                    rst_n)
    `KAO_ASSERT_CLK(SynPayloadHeld, syn_tvalid_i[b] && !syn_tready_o[b] |=> $stable(
                    {syn_tdata_i[b], syn_tuser_i[b], syn_tlast_i[b]}), clk_i, rst_n)
    `KAO_ASSERT_KNOWN_CLK(SynReadyKnown, syn_tready_o[b], clk_i, rst_n)

    `KAO_ASSERT_CLK(FrmValidHeld, frm_tvalid_o[b] && !frm_tready_i[b] |=> frm_tvalid_o[b], clk_i,
                    rst_n)
    `KAO_ASSERT_CLK(FrmPayloadHeld, frm_tvalid_o[b] && !frm_tready_i[b] |=> $stable(
                    {frm_tdata_o[b], frm_tuser_o[b], frm_tlast_o[b]}), clk_i, rst_n)
    `KAO_ASSERT_KNOWN_CLK(FrmValidKnown, frm_tvalid_o[b], clk_i, rst_n)
    `KAO_ASSERT_KNOWN_CLK(FrmPayloadKnown, frm_tvalid_o[b] ?
                          {frm_tdata_o[b], frm_tuser_o[b], frm_tlast_o[b]} : '0, clk_i, rst_n)

    // Hold the grant of the escalation queue for a whole record
    `KAO_ASSERT_CLK(EscGrantHeld, esc_beat[b].valid && !esc_beat[b].last |=> esc_ready[b], clk_i,
                    rst_n)
  end

  // AXI4 write address
  `KAO_ASSERT_CLK(AwHeld, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable(
                  {m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o, m_axi_awburst_o,
                   m_axi_awcache_o, m_axi_awprot_o}), clk_i, rst_n)
  `KAO_ASSERT_CLK(AwRecordBurst, m_axi_awvalid_o |-> m_axi_awburst_o == BurstIncr
                  && m_axi_awsize_o == BeatSize && m_axi_awlen_o == AxiLenW'(EscRecordWords - 1)
                  && m_axi_awid_o == AxiIdW'(1), clk_i, rst_n)
  `KAO_ASSERT_CLK(AwAttributes, m_axi_awvalid_o |-> m_axi_awcache_o == CacheModifiable
                  && m_axi_awprot_o == '0, clk_i, rst_n)
  `KAO_ASSERT_CLK(AwWithinPage, m_axi_awvalid_o |-> 13'(m_axi_awaddr_o[11:0])
                  + 13'({m_axi_awlen_o, 3'b000}) + 13'd8 <= 13'd4096, clk_i, rst_n)

  // AXI4 write data
  `KAO_ASSERT_CLK(WHeld, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable(
                  {m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}), clk_i, rst_n)
  `KAO_ASSERT_CLK(WAllStrobes, m_axi_wvalid_o |-> &m_axi_wstrb_o, clk_i, rst_n)
  `KAO_ASSERT_CLK(WLastOnLastBeat, w_fire |-> m_axi_wlast_o == (w_index_q == AxiLenW'(
                  EscRecordWords - 1)), clk_i, rst_n)
  `KAO_ASSERT_CLK(WNotPastAnnounced, w_fire |-> w_room != '0 && !w_room[CreditW-1], clk_i, rst_n)

  // AXI4 read address
  `KAO_ASSERT_CLK(ArHeld, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable(
                  {m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o, m_axi_arburst_o,
                   m_axi_arcache_o, m_axi_arprot_o}), clk_i, rst_n)
  `KAO_ASSERT_CLK(ArImageBurst, m_axi_arvalid_o |-> m_axi_arburst_o == BurstIncr
                  && m_axi_arsize_o == BeatSize && m_axi_arid_o == '0, clk_i, rst_n)
  `KAO_ASSERT_CLK(ArAttributes, m_axi_arvalid_o |-> m_axi_arcache_o == CacheModifiable
                  && m_axi_arprot_o == '0, clk_i, rst_n)
  `KAO_ASSERT_CLK(ArWithinPage, m_axi_arvalid_o |-> 13'(m_axi_araddr_o[11:0])
                  + 13'({m_axi_arlen_o, 3'b000}) + 13'd8 <= 13'd4096, clk_i, rst_n)
  `KAO_ASSERT_CLK(ReadsOutstanding, reads_open_q <= 3'(ReadsMax), clk_i, rst_n)

  `KAO_ASSERT_KNOWN_CLK(AxiHandshakeKnown, {m_axi_awvalid_o, m_axi_wvalid_o, m_axi_bready_o,
                        m_axi_arvalid_o, m_axi_rready_o}, clk_i, rst_n)
`endif

endmodule
