// Configuration image loader and checker

`include "kao_assert.svh"

module kao_csr_loader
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

    // Derived state
    output logic table_update_o,
    input  logic tables_settled_i
);

  typedef enum logic [1:0] {
    PhaseIdle,
    PhaseFetch,
    PhaseSettle,
    PhaseDrain
  } phase_e;

  phase_e phase_q;
  logic fetch;

  logic fetch_start_q;
  logic [AxiAddrW-1:0] fetch_base_q;
  logic [AxiAddrW-1:0] fetch_len_q;
  logic finish_q;
  logic finish_error_q;
  cfg_err_e error_code_q;
  logic [ImageIndexW-1:0] error_index_q;

  img_word_t word;
  logic verdict_valid;
  cfg_err_e verdict_error;
  logic verdict_last;
  logic [ImageIndexW-1:0] verdict_index;

  logic length_ok;

  logic geom_write;
  logic lanes_busy;
  logic table_write;
  logic update_q;
  logic settled;

  // Check length and alignment at LOAD
  assign length_ok = (cfg_len_i == ImageBytes) && (cfg_base_i[2:0] == 3'd0);
  assign fetch = phase_q == PhaseFetch;

  // Parse the image words
  kao_csr_parser u_parser (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (start_i),
      .fetch_i    (fetch),
      .img_valid_i(img_valid_i),
      .img_data_i (img_data_i),
      .img_err_i  (img_err_i),
      .img_last_i (img_last_i),
      .word_o      (word),
      .params_o    (params_o),
      .geom_o      (geom_o),
      .cfg_write_o (cfg_write_o),
      .geom_write_o(geom_write),
      .lanes_busy_o(lanes_busy)
  );

  // Check and place the base table
  kao_csr_checker u_checker (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .fetch_i        (fetch),
      .word_i         (word),
      .verdict_valid_o(verdict_valid),
      .verdict_error_o(verdict_error),
      .verdict_last_o (verdict_last),
      .verdict_index_o(verdict_index),
      .table_o        (table_o),
      .table_write_o  (table_write)
  );

  // Flag the first cycle that shows a new table or geometry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q <= 1'b0;
    end else begin
      update_q <= start_i || table_write || geom_write;
    end
  end

  // Wait for the steering walk and the lane columns
  assign settled = tables_settled_i && !lanes_busy;

  // Walk the load phases
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PhaseIdle;
    end else if (start_i) begin
      phase_q <= length_ok ? PhaseFetch : PhaseDrain;
    end else if (phase_q == PhaseFetch && verdict_valid && verdict_error != CfgOk) begin
      phase_q <= PhaseDrain;
    end else if (phase_q == PhaseFetch && verdict_valid && verdict_last) begin
      phase_q <= PhaseSettle;
    end else if (phase_q == PhaseSettle && settled) begin
      phase_q <= PhaseIdle;
    end else if (phase_q == PhaseDrain && !fetch_busy_i) begin
      phase_q <= PhaseIdle;
    end
  end

  // Start the fetch, report the result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_start_q <= 1'b0;
      fetch_base_q <= '0;
      fetch_len_q <= '0;
      finish_q <= 1'b0;
      finish_error_q <= 1'b0;
      error_code_q <= CfgOk;
      error_index_q <= '0;
    end else begin
      fetch_start_q <= start_i && length_ok;
      finish_q <= 1'b0;
      if (start_i) begin
        fetch_base_q <= cfg_base_i;
        fetch_len_q <= cfg_len_i;
        finish_error_q <= 1'b0;
        error_code_q <= length_ok ? CfgOk : CfgErrLength;
        error_index_q <= '0;
      end else if (phase_q == PhaseFetch && verdict_valid && verdict_error != CfgOk) begin
        error_code_q  <= verdict_error;
        error_index_q <= verdict_index;
      end else if (phase_q == PhaseSettle && settled) begin
        finish_q <= 1'b1;
        finish_error_q <= 1'b0;
      end else if (phase_q == PhaseDrain && !fetch_busy_i) begin
        finish_q <= 1'b1;
        finish_error_q <= 1'b1;
      end
    end
  end

  assign finish_o = finish_q;
  assign finish_error_o = finish_error_q;
  assign error_code_o = error_code_q;
  assign error_index_o = error_index_q;
  assign fetch_start_o = fetch_start_q;
  assign fetch_base_o = fetch_base_q;
  assign fetch_len_o = fetch_len_q;
  assign fetch_abort_o = phase_q == PhaseDrain;
  assign table_update_o = update_q;

  `KAO_ASSERT_KNOWN(PhaseKnown, phase_q)
  `KAO_ASSERT_NEVER(StartWhileBusy, start_i && phase_q != PhaseIdle)
  `KAO_ASSERT(FinishOnce, finish_q |=> !finish_q)
  `KAO_ASSERT(AbortUntilIdle, phase_q == PhaseDrain && fetch_busy_i |=> phase_q == PhaseDrain)
  `KAO_ASSERT(ErrorHasCode, finish_q && finish_error_q |-> error_code_q != CfgOk)
  `KAO_ASSERT(GoodFinishSettled,
             finish_q && !finish_error_q |-> $past(tables_settled_i && !lanes_busy && !update_q))
  `KAO_ASSERT_NEVER(UpdateWhileSettling, phase_q == PhaseSettle && update_q)

endmodule
