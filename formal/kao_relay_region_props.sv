// Relay store region proof harness

module kao_relay_region_props
  import kao_pkg::*;
(
    input logic clk_i,

    input geom_t      [   Bases-1:0]                geom_i,
    input cfg_write_t                               cfg_write_i,
    input beat_t                                    beat_i,
    input logic       [Contexts-1:0]                win_start_i,
    input logic       [Contexts-1:0]                win_skip_i,
    input hard_beat_t                               hard_i,
    input logic                                     rd_i,
    input ctx_t                                     rd_ctx_i,
    input logic       [    ColW-1:0]                rd_col_i,
    input logic       [Contexts-1:0]                xchg_req_i,
    input logic       [Contexts-1:0]                xchg_token_i,
    input logic       [Contexts-1:0][WinRounds-1:0] xchg_shared_i,
    input logic       [Contexts-1:0]                cond_held_i
);

  // Release reset after the first cycle
  logic rst_ni;
  logic reset_done_q = 1'b0;

  always_ff @(posedge clk_i) begin
    reset_done_q <= 1'b1;
  end

  assign rst_ni = reset_done_q;

  logic [PriorWordW-1:0] inj_prior;
  logic [PriorWordW-1:0] inj_prior1;
  logic [StrengthWordW-1:0] inj_strength;
  logic solve_done;
  ctx_t solve_done_ctx;
  logic [WinRounds-1:0][Lanes-1:0] rd_data;
  logic rd_err;
  logic [Contexts-1:0] xchg_done;
  logic [Contexts-1:0] xchg_copy;
  logic [Slots-1:0][Lanes-1:0] inj_cond;
  logic solve_corr;
  ecc_report_t ecc;
  logic [Contexts-1:0] store_err;
  logic [Blocks-1:0][3:0] sram_access;

  kao_relay u_relay (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .geom_i          (geom_i),
      .cfg_write_i     (cfg_write_i),
      .beat_i          (beat_i),
      .win_start_i     (win_start_i),
      .win_skip_i      (win_skip_i),
      .inj_prior_o     (inj_prior),
      .inj_prior1_o    (inj_prior1),
      .inj_strength_o  (inj_strength),
      .hard_i          (hard_i),
      .solve_done_o    (solve_done),
      .solve_done_ctx_o(solve_done_ctx),
      .rd_i            (rd_i),
      .rd_ctx_i        (rd_ctx_i),
      .rd_col_i        (rd_col_i),
      .rd_data_o       (rd_data),
      .rd_err_o        (rd_err),
      .xchg_req_i      (xchg_req_i),
      .xchg_token_i    (xchg_token_i),
      .xchg_shared_i   (xchg_shared_i),
      .xchg_done_o     (xchg_done),
      .xchg_copy_o     (xchg_copy),
      .cond_held_i     (cond_held_i),
      .inj_cond_o      (inj_cond),
      .solve_corr_o    (solve_corr),
      .ecc_o           (ecc),
      .store_err_o     (store_err),
      .sram_access_o   (sram_access)
  );

  // Keep columns within the stores
  always_comb begin
    if (rst_ni) begin
      assume (beat_i.col < ColW'(Cols));
      assume (hard_i.col < ColW'(Cols));
      assume (rd_col_i < ColW'(Cols));
    end
  end

  // Remember the context of the hard decisions of the cycle before
  logic [Contexts-1:0] hard_ctx_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      hard_ctx_q[c] <= hard_i.valid && hard_i.ctx == ctx_t'(c);
    end
  end

  // Check that each context's stores serve that context alone
  // StoreWriteOwnContext and StoreReadOwnContext in kao_relay, and
  // CondWriteFromPartner and CondReadOwnContext in kao_relay_corr, check the same
  // in simulation.
  logic phase2_beat;
  assign phase2_beat = beat_i.valid && beat_i.corr && beat_i.kind != BeatLayer;

  for (genvar c = 0; c < Contexts; c++) begin : g_region
    localparam ctx_t Ctx = ctx_t'(c);
    logic cond_req;
    logic cond_we;

    assign cond_req = u_relay.u_corr.cond_req[c];
    assign cond_we  = u_relay.u_corr.cond_we[c];

    logic req;
    logic we;

    assign req = u_relay.store_req[c];
    assign we  = u_relay.store_we[c];

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        solution_write_own : assert (!(req && we) || hard_ctx_q[c]);
        solution_read_own :
        assert (!(req && !we) || (rd_i && rd_ctx_i == Ctx) || xchg_req_i[c] ||
                (phase2_beat && beat_i.kind == BeatInject && beat_i.ctx == Ctx));
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        cond_write_partner : assert (!cond_we || xchg_req_i[ctx_partner(Ctx)]);
        cond_read_own : assert (!(cond_req && !cond_we) || (phase2_beat && beat_i.ctx == Ctx));
      end
    end
  end

endmodule
