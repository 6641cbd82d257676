// kao_csr_loader equivalence harness

module kao_csr_loader_env
  import kao_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Command and result
    input  logic                       start_i,
    input  logic     [   AxiAddrW-1:0] cfg_base_i,
    input  logic     [   AxiAddrW-1:0] cfg_len_i,
    output logic                       finish_o,
    output logic                       finish_error_o,
    output cfg_err_e                   error_code_o,
    output logic     [ImageIndexW-1:0] error_index_o,

    // Image fetch
    output logic                  fetch_start_o,
    output logic [  AxiAddrW-1:0] fetch_base_o,
    output logic [  AxiAddrW-1:0] fetch_len_o,
    output logic                  fetch_abort_o,
    input  logic                  img_valid_i,
    input  logic [ImageWordW-1:0] img_data_i,
    input  logic                  img_err_i,
    input  logic                  img_last_i,
    input  logic                  fetch_busy_i,

    // Static configuration
    output params_t                 params_o,
    output geom_t       [Bases-1:0] geom_o,
    output base_table_t [Bases-1:0] table_o,
    output cfg_write_t              cfg_write_o,

    // Steering
    input  window_t [Contexts-1:0]                            window_i,
    input  logic    [ Contexts:0]                             unit_ctx_i,
    input  logic    [ Contexts:0]                             unit_layer_i,
    input  logic    [ Contexts:0]                             unit_inject_i,
    input  logic    [ Contexts:0][                 RowW-1:0] unit_row_i,
    input  logic    [ Contexts:0][            WinRoundW-1:0] unit_round_i,
    input  logic    [ Contexts:0][                 ColW-1:0] unit_beat_i,
    output slot_t   [ Contexts:0][                Slots-1:0] unit_slots_o,
    output logic    [ Contexts:0][              WinCols-1:0] unit_cols_o,
    input  logic    [Contexts-1:0][1:0][          LayerW-1:0] step_i,
    output logic    [Contexts-1:0][1:0][         WinCols-1:0] layer_cols_o,
    output logic    [   Bases-1:0][Cols-1:0][       ColW-1:0] inject_col_o,
    output logic                                              tables_settled_o
);

  logic table_update;

  kao_csr_loader u_loader (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .cfg_base_i      (cfg_base_i),
      .cfg_len_i       (cfg_len_i),
      .finish_o        (finish_o),
      .finish_error_o  (finish_error_o),
      .error_code_o    (error_code_o),
      .error_index_o   (error_index_o),
      .fetch_start_o   (fetch_start_o),
      .fetch_base_o    (fetch_base_o),
      .fetch_len_o     (fetch_len_o),
      .fetch_abort_o   (fetch_abort_o),
      .img_valid_i     (img_valid_i),
      .img_data_i      (img_data_i),
      .img_err_i       (img_err_i),
      .img_last_i      (img_last_i),
      .fetch_busy_i    (fetch_busy_i),
      .params_o        (params_o),
      .geom_o          (geom_o),
      .table_o         (table_o),
      .cfg_write_o     (cfg_write_o),
      .table_update_o  (table_update),
      .tables_settled_i(tables_settled_o)
  );

  kao_sched_steer #(
      .Units(Contexts + 1)
  ) u_steer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .geom_i       (geom_o),
      .table_i      (table_o),
      .window_i     (window_i),
      .unit_ctx_i   (unit_ctx_i),
      .unit_layer_i (unit_layer_i),
      .unit_inject_i(unit_inject_i),
      .unit_row_i   (unit_row_i),
      .unit_round_i (unit_round_i),
      .unit_beat_i  (unit_beat_i),
      .unit_slots_o (unit_slots_o),
      .unit_cols_o  (unit_cols_o),
      .step_i       (step_i),
      .layer_cols_o (layer_cols_o),
      .inject_col_o (inject_col_o),
      .update_i     (table_update),
      .settled_o    (tables_settled_o)
  );

endmodule
