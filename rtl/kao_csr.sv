// Registers, image checker and counters

`include "kao_assert.svh"

module kao_csr
  import kao_pkg::*;
#(
    parameter int unsigned SramAccessW = 7
) (
    input logic clk_i,
    input logic rst_ni,
    input logic port_en_i,

    // APB4 subordinate
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [  ApbAddrW-1:0] paddr_i,
    input  logic [  ApbDataW-1:0] pwdata_i,
    input  logic [ApbDataW/8-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [  ApbDataW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    // Block control
    output logic [Blocks-1:0] run_o,
    output logic [Blocks-1:0] stop_o,
    output logic [Blocks-1:0] running_o,
    output logic [Blocks-1:0] active_o,
    output logic [Blocks-1:0] debug_o,
    output logic [Blocks-1:0] nostall_o,
    output logic [  BlockW:0] running_blocks_o,
    input  logic              engine_busy_i,

    // Shared control
    output logic [FifoLevelW-1:0] watermark_o,
    output logic [ DeadlineW-1:0] deadline_o,
    output logic                  clk_gate_en_o,
    output logic                  clk_force_o,

    // Escalation ring
    output logic [ AxiAddrW-1:0] esc_base_o,
    output logic [EscIndexW-1:0] esc_size_o,
    output logic [EscIndexW-1:0] esc_cons_o,
    input  logic [EscIndexW-1:0] esc_prod_i,
    output logic                 ring_clear_o,

    // Configuration
    output params_t                 params_o,
    output geom_t       [Bases-1:0] geom_o,
    output base_table_t [Bases-1:0] table_o,
    output cfg_write_t              cfg_write_o,
    output logic                    table_update_o,
    input  logic                    tables_settled_i,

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

    // Block status
    input logic [Blocks-1:0][Bases-1:0][FifoLevelW-1:0] fifo_level_i,
    input logic [Blocks-1:0]                            backpressure_i,
    input logic [Blocks-1:0]                            overflow_i,
    input logic [Blocks-1:0]                            seq_err_i,
    input logic [Blocks-1:0]                            halted_i,
    input logic [Blocks-1:0][Bases-1:0]                 last_valid_i,
    input logic [Blocks-1:0][Bases-1:0][    RoundW-1:0] last_round_i,
    input logic [Blocks-1:0]                            drained_i,

    // Shared status
    input logic dma_err_i,
    input logic engine_active_i,

    // Counter events
    input logic        [Blocks-1:0]                  round_done_i,
    input logic                                      result_fire_i,
    input win_result_t                               result_i,
    input logic                                      release_valid_i,
    input esc_header_t                               release_header_i,
    input logic        [Blocks-1:0]                  latency_valid_i,
    input logic        [Blocks-1:0][      TimeW-1:0] latency_i,
    input logic        [Blocks-1:0]                  escalation_i,
    input logic        [Blocks-1:0]                  esc_drop_i,
    input logic        [Blocks-1:0][SramAccessW-1:0] sram_access_i,
    input logic        [Blocks-1:0]                  corr_leg_i,
    input logic        [Blocks-1:0]                  corr_win_i,
    input logic        [Blocks-1:0]                  issue_block_i,

    // Store read checks
    input ecc_report_t [EccUnits-1:0] ecc_i,

    // Interrupt
    output logic irq_o
);

  localparam int unsigned CtrlLoad = 0;
  localparam int unsigned CounterIndexW = $clog2(Counters);
  localparam int unsigned PageW = ApbAddrW - RegBlockW;
  localparam int unsigned EccSumW = EccCountW + $clog2(EccUnits);
  localparam int unsigned EccLogValid = 0;
  localparam int unsigned EccLogUncorr = 1;
  localparam int unsigned EccLogStore = 4;
  localparam int unsigned EccLogAddr = 16;
  localparam int unsigned EccLogCtx = 28;
  localparam int unsigned IrqGlobalW = IrqBlockLsb + Blocks;
  localparam logic [IrqGlobalW-1:0] IrqGlobalMask = {{Blocks{1'b1}}, (IrqBlockLsb - IrqW)'(0),
                                                     GlobalIrqs};

  // Store read checks of one cycle, summed over the units, with the word to log
  typedef struct packed {
    logic [EccSumW-1:0] corrected;
    logic [EccSumW-1:0] uncorrectable;
    store_e store;
    logic [CtxFieldW-1:0] ctx;
    logic [EccAddrW-1:0] addr;
  } ecc_event_t;

  typedef struct packed {
    logic valid;
    logic uncorrectable;
    store_e store;
    logic [CtxFieldW-1:0] ctx;
    logic [EccAddrW-1:0] addr;
  } ecc_log_t;

  logic loading_q;
  logic cfg_valid_q;
  logic cfg_done_q;
  logic cfg_err_q;
  logic counter_clear_q;
  logic [AxiAddrW-1:0] cfg_base_q;
  logic [AxiAddrW-1:0] cfg_len_q;
  logic [AxiAddrW-1:8] esc_base_q;
  logic [EscIndexW-1:0] esc_size_q;
  logic [EscIndexW-1:0] esc_cons_q;
  logic [FifoLevelW-1:0] watermark_q;
  logic [DeadlineW-1:0] deadline_q;
  logic [IrqW-1:0] irq_status_q;
  logic [IrqGlobalW-1:0] irq_enable_q;
  logic [1:0] clk_ctrl_q;
  logic dma_err_q;
  logic irq_q;
  logic engine_active_q;
  logic [CounterW-1:0] engine_count_q;
  logic [CounterW-1:0] total_count_q;
  logic [CounterW-1:0] ecc_corr_count_q;
  logic [CounterW-1:0] ecc_uncorr_count_q;
  ecc_event_t ecc_event_q;
  ecc_log_t ecc_log_q;
  logic [ApbDataW-1:0] prdata_q;

  logic setup;
  logic access;
  logic write;
  logic read;
  logic [ApbDataW-1:0] write_mask;
  logic [PageW-1:0] page;
  logic global_select;
  logic [Blocks-1:0] block_select;
  logic [RegBlockW-1:0] offset;
  logic counter_offset;
  logic [CounterIndexW-1:0] counter_index;
  logic counter_mapped;
  logic mapped;
  logic read_only;
  logic write_only;
  logic global_error;
  logic decode_error;
  logic [ApbDataW-1:0] read_data;
  logic [ApbDataW-1:0] bank_read;

  logic [Blocks-1:0] block_idle;
  logic [Blocks-1:0] block_irq;
  logic [Blocks-1:0] block_error;
  logic [Blocks-1:0][ApbDataW-1:0] block_read;
  logic [Blocks-1:0] block_read_any;
  logic any_running;
  logic load_request;
  logic take_load;
  logic take_run;
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;
  logic [IrqGlobalW-1:0] irq_status;

  ecc_event_t ecc_event;
  logic [EccUnits-1:0] unit_corrected;
  logic [EccUnits-1:0] unit_uncorrectable;
  logic ecc_failed;
  logic ecc_log_clear;
  logic ecc_log_take;
  ecc_log_t ecc_log_kept;

  logic loader_finish;
  logic loader_error;
  cfg_err_e loader_code;
  logic [ImageIndexW-1:0] loader_index;

  // Decode the access phase
  assign setup  = psel_i && !penable_i;
  assign access = psel_i && penable_i;
  assign write  = access && pwrite_i && global_select;
  assign read   = access && !pwrite_i;
  for (genvar lane = 0; lane < ApbDataW / 8; lane++) begin : g_mask
    assign write_mask[lane*8+:8] = {8{pstrb_i[lane]}};
  end

  // Split the address into a page and an offset
  // Page 0 holds the global map and page b + 1 the bank of block b.
  assign page = paddr_i[ApbAddrW-1:RegBlockW];
  assign offset = paddr_i[RegBlockW-1:0];
  assign global_select = page == '0;
  for (genvar block = 0; block < Blocks; block++) begin : g_select
    assign block_select[block] = 32'(page) == block + 1;
  end

  // Classify the global address
  assign counter_offset = offset[RegBlockW-1] && offset[1:0] == 2'b00;
  assign counter_index = offset[2+:CounterIndexW];
  assign counter_mapped = counter_offset && 32'(counter_index) < Counters &&
      GlobalCounters[counter_index];

  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    write_only = 1'b0;
    case (paddr_i)
      RegId, RegVersion, RegStatus, RegCfgStatus, RegEscProd: read_only = 1'b1;
      RegCtrl, RegCfgBase, RegCfgLen, RegEscBase, RegEscSize, RegEscCons, RegWatermark,
          RegDeadline, RegIrqStatus, RegIrqEnable, RegClkCtrl, RegEccLog:
      ;
      RegIrqTest: write_only = 1'b1;
      default: begin
        if (global_select && counter_mapped) begin
          read_only = 1'b1;
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // Refuse unmapped addresses, missing banks and the wrong direction
  // One decode serves both phases, because APB holds the address and direction
  // from the setup phase on.
  assign global_error = !mapped || (pwrite_i ? read_only : write_only);
  assign decode_error = global_select ? global_error : !(|(block_select & ~block_error));

  // Take LOAD only with every block idle and the engine empty
  assign load_request = write && paddr_i == RegCtrl && pstrb_i[0] && pwdata_i[CtrlLoad];
  assign take_load = load_request && !loading_q && &block_idle && !engine_busy_i;
  assign take_run = |run_o;
  assign any_running = |running_o;

  // Walk the load state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loading_q <= 1'b0;
      cfg_valid_q <= 1'b0;
      cfg_done_q <= 1'b0;
      cfg_err_q <= 1'b0;
    end else if (take_load) begin
      loading_q <= 1'b1;
      cfg_valid_q <= 1'b0;
      cfg_done_q <= 1'b0;
      cfg_err_q <= 1'b0;
    end else if (loading_q && loader_finish) begin
      loading_q <= 1'b0;
      cfg_valid_q <= !loader_error;
      cfg_done_q <= !loader_error;
      cfg_err_q <= loader_error;
    end
  end

  // Write the global registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_base_q <= '0;
      cfg_len_q <= '0;
      esc_base_q <= '0;
      esc_size_q <= '0;
      esc_cons_q <= '0;
      watermark_q <= WatermarkReset;
      deadline_q <= DeadlineReset;
      irq_enable_q <= '0;
      clk_ctrl_q <= 2'b01;
    end else if (write && !decode_error) begin
      case (paddr_i)
        RegCfgBase: cfg_base_q <= (cfg_base_q & ~write_mask) | (pwdata_i & write_mask);
        RegCfgLen: cfg_len_q <= (cfg_len_q & ~write_mask) | (pwdata_i & write_mask);
        RegEscBase: begin
          esc_base_q <= (esc_base_q & ~write_mask[AxiAddrW-1:8])
              | (pwdata_i[AxiAddrW-1:8] & write_mask[AxiAddrW-1:8]);
        end
        RegEscSize: begin
          esc_size_q <= (esc_size_q & ~write_mask[EscIndexW-1:0])
              | (pwdata_i[EscIndexW-1:0] & write_mask[EscIndexW-1:0]);
        end
        RegEscCons: begin
          esc_cons_q <= (esc_cons_q & ~write_mask[EscIndexW-1:0])
              | (pwdata_i[EscIndexW-1:0] & write_mask[EscIndexW-1:0]);
        end
        RegWatermark: if (pstrb_i[0]) watermark_q <= pwdata_i[FifoLevelW-1:0];
        RegDeadline: begin
          deadline_q <= (deadline_q & ~write_mask[DeadlineW-1:0])
              | (pwdata_i[DeadlineW-1:0] & write_mask[DeadlineW-1:0]);
        end
        RegIrqEnable: begin
          irq_enable_q <= (irq_enable_q & ~write_mask[IrqGlobalW-1:0])
              | (pwdata_i[IrqGlobalW-1:0] & write_mask[IrqGlobalW-1:0] & IrqGlobalMask);
        end
        RegClkCtrl: if (pstrb_i[0]) clk_ctrl_q <= pwdata_i[1:0];
        default: ;
      endcase
    end
  end

  // Collect the global interrupt events
  always_comb begin
    irq_set = '0;
    irq_set[IrqCfgDone] = loading_q && loader_finish && !loader_error;
    irq_set[IrqCfgErr] = loading_q && loader_finish && loader_error;
    irq_set[IrqDmaErr] = dma_err_i;
    irq_set[IrqCmdErr] = load_request && !take_load;
    irq_set[IrqEccCorr] = ecc_event_q.corrected != '0;
    irq_set[IrqStoreErr] = ecc_event_q.uncorrectable != '0;
    if (write && paddr_i == RegIrqTest) begin
      irq_set = irq_set | (pwdata_i[IrqW-1:0] & write_mask[IrqW-1:0]);
    end
    irq_set = irq_set & GlobalIrqs;
  end

  assign irq_clear = (write && paddr_i == RegIrqStatus) ? pwdata_i[IrqW-1:0] & write_mask[IrqW-1:0]
      : '0;

  // Place the block summaries above the global causes
  always_comb begin
    irq_status = '0;
    irq_status[IrqW-1:0] = irq_status_q;
    irq_status[IrqBlockLsb+:Blocks] = block_irq;
  end

  // Hold interrupt status and the sticky DMA error
  // DMA_ERR belongs to the shared ring, so it clears at LOAD with the producer
  // index rather than at a block's RUN.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
      dma_err_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q <= |(irq_status & irq_enable_q);
      if (take_load) begin
        dma_err_q <= 1'b0;
      end else if (dma_err_i) begin
        dma_err_q <= 1'b1;
      end
    end
  end

  // Sum the read checks of every unit and pick the word to log
  // The lowest unit with an uncorrectable word wins, else the lowest unit with a
  // corrected word.
  for (genvar unit = 0; unit < EccUnits; unit++) begin : g_ecc_unit
    assign unit_corrected[unit] = ecc_i[unit].corrected != '0;
    assign unit_uncorrectable[unit] = ecc_i[unit].uncorrectable != '0;
  end

  always_comb begin
    ecc_event = '0;
    for (int unit = 0; unit < EccUnits; unit++) begin
      ecc_event.corrected += EccSumW'(ecc_i[unit].corrected);
      ecc_event.uncorrectable += EccSumW'(ecc_i[unit].uncorrectable);
    end
    for (int unit = EccUnits - 1; unit >= 0; unit--) begin
      if (unit_corrected[unit]) begin
        ecc_event.store = ecc_i[unit].store;
        ecc_event.ctx   = ecc_i[unit].ctx;
        ecc_event.addr  = ecc_i[unit].addr;
      end
    end
    for (int unit = EccUnits - 1; unit >= 0; unit--) begin
      if (unit_uncorrectable[unit]) begin
        ecc_event.store = ecc_i[unit].store;
        ecc_event.ctx   = ecc_i[unit].ctx;
        ecc_event.addr  = ecc_i[unit].addr;
      end
    end
  end

  // Register the sums and the pick, so that the counter adds start from flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_event_q <= '0;
    end else begin
      ecc_event_q <= ecc_event;
    end
  end

  // Keep the first uncorrectable error, or the first corrected one until then
  // A write of 1 to VALID clears the log before the error of the same cycle is taken.
  assign ecc_log_clear = write && !decode_error && paddr_i == RegEccLog && pstrb_i[0] &&
      pwdata_i[EccLogValid];
  assign ecc_log_kept = ecc_log_clear ? '0 : ecc_log_q;
  assign ecc_failed = ecc_event_q.corrected != '0 || ecc_event_q.uncorrectable != '0;
  assign ecc_log_take = ecc_failed && (!ecc_log_kept.valid ||
      (ecc_event_q.uncorrectable != '0 && !ecc_log_kept.uncorrectable));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_log_q <= '0;
    end else if (ecc_log_take) begin
      ecc_log_q <= '{
          valid: 1'b1,
          uncorrectable: ecc_event_q.uncorrectable != '0,
          store: ecc_event_q.store,
          ctx: ecc_event_q.ctx,
          addr: ecc_event_q.addr
      };
    end else begin
      ecc_log_q <= ecc_log_kept;
    end
  end

  // Count the global events
  // CNT_ENGINE_ACTIVE and CNT_TOTAL clear at the first RUN after a LOAD, so a block
  // started later does not lose the engine fraction of the blocks already running.
  // The store error counters clear only at reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_clear_q <= 1'b0;
      engine_active_q <= 1'b0;
      engine_count_q <= '0;
      total_count_q <= '0;
      ecc_corr_count_q <= '0;
      ecc_uncorr_count_q <= '0;
    end else begin
      engine_active_q <= engine_active_i && any_running;
      if (take_load) begin
        counter_clear_q <= 1'b1;
      end else if (take_run) begin
        counter_clear_q <= 1'b0;
      end
      if (take_run && counter_clear_q) begin
        engine_count_q <= '0;
        total_count_q <= '0;
      end else begin
        engine_count_q <= engine_count_q + CounterW'(engine_active_q);
        total_count_q <= total_count_q + CounterW'(any_running);
      end
      ecc_corr_count_q <= ecc_corr_count_q + CounterW'(ecc_event_q.corrected);
      ecc_uncorr_count_q <= ecc_uncorr_count_q + CounterW'(ecc_event_q.uncorrectable);
    end
  end

  // Select the global register read in the setup phase
  always_comb begin
    read_data = '0;
    case (paddr_i)
      RegId: read_data = BlockId;
      RegVersion: read_data = BlockVersion;
      RegStatus: begin
        read_data[1:0] = loading_q ? 2'(StateLoading) : any_running ? 2'(StateRunning)
            : 2'(StateIdle);
        read_data[2]   = cfg_valid_q;
        read_data[7]   = dma_err_q;
        read_data[8]   = engine_active_i;
      end
      RegCfgBase: read_data = cfg_base_q;
      RegCfgLen: read_data = cfg_len_q;
      RegCfgStatus: begin
        read_data[0] = cfg_done_q;
        read_data[1] = cfg_err_q;
        read_data[12:8] = cfg_err_q ? loader_code : CfgOk;
        read_data[26:16] = cfg_err_q ? loader_index : '0;
      end
      RegEscBase: read_data[AxiAddrW-1:8] = esc_base_q;
      RegEscSize: read_data[EscIndexW-1:0] = esc_size_q;
      RegEscProd: read_data[EscIndexW-1:0] = esc_prod_i;
      RegEscCons: read_data[EscIndexW-1:0] = esc_cons_q;
      RegWatermark: read_data[FifoLevelW-1:0] = watermark_q;
      RegDeadline: read_data[DeadlineW-1:0] = deadline_q;
      RegIrqStatus: read_data[IrqGlobalW-1:0] = irq_status;
      RegIrqEnable: read_data[IrqGlobalW-1:0] = irq_enable_q;
      RegClkCtrl: read_data[1:0] = clk_ctrl_q;
      RegEccLog: begin
        read_data[EccLogValid] = ecc_log_q.valid;
        read_data[EccLogUncorr] = ecc_log_q.uncorrectable;
        read_data[EccLogStore+:$bits(store_e)] = ecc_log_q.store;
        read_data[EccLogAddr+:EccAddrW] = ecc_log_q.addr;
        read_data[EccLogCtx+:CtxFieldW] = ecc_log_q.ctx;
      end
      RegCounterBase + 4 * CntEngineActive: read_data = engine_count_q;
      RegCounterBase + 4 * CntTotal: read_data = total_count_q;
      RegCounterBase + 4 * CntEccCorr: read_data = ecc_corr_count_q;
      RegCounterBase + 4 * CntEccUncorr: read_data = ecc_uncorr_count_q;
      default: ;
    endcase
  end

  // Hold the global read data for the access phase
  // The address is stable from the setup phase on, so the read multiplexer gets
  // a cycle of its own and PREADY stays high. The flop has no reset because a
  // setup phase in the last cycle of the reset synchronizer must still load it,
  // and an access phase only follows a setup phase.
  always_ff @(posedge clk_i) begin
    if (setup) begin
      prdata_q <= (global_select && !pwrite_i && !global_error) ? read_data : '0;
    end
  end

  // Register banks of the blocks
  for (genvar block = 0; block < Blocks; block++) begin : g_block
    kao_csr_block #(
        .Block      (block),
        .SramAccessW(SramAccessW)
    ) u_bank (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .setup_i         (setup),
        .access_i        (access),
        .select_i        (block_select[block]),
        .pwrite_i        (pwrite_i),
        .offset_i        (offset),
        .pwdata_i        (pwdata_i),
        .pstrb_i         (pstrb_i),
        .decode_error_o  (block_error[block]),
        .read_data_o     (block_read[block]),
        .cfg_valid_i     (cfg_valid_q),
        .run_o           (run_o[block]),
        .stop_o          (stop_o[block]),
        .running_o       (running_o[block]),
        .active_o        (active_o[block]),
        .idle_o          (block_idle[block]),
        .debug_o         (debug_o[block]),
        .nostall_o       (nostall_o[block]),
        .irq_o           (block_irq[block]),
        .fifo_level_i    (fifo_level_i[block]),
        .backpressure_i  (backpressure_i[block]),
        .overflow_i      (overflow_i[block]),
        .seq_err_i       (seq_err_i[block]),
        .halted_i        (halted_i[block]),
        .last_valid_i    (last_valid_i[block]),
        .last_round_i    (last_round_i[block]),
        .drained_i       (drained_i[block]),
        .round_done_i    (round_done_i[block]),
        .result_fire_i   (result_fire_i),
        .result_i        (result_i),
        .release_valid_i (release_valid_i),
        .release_header_i(release_header_i),
        .latency_valid_i (latency_valid_i[block]),
        .latency_i       (latency_i[block]),
        .escalation_i    (escalation_i[block]),
        .esc_drop_i      (esc_drop_i[block]),
        .sram_access_i   (sram_access_i[block]),
        .corr_leg_i      (corr_leg_i[block]),
        .corr_win_i      (corr_win_i[block]),
        .issue_i         (issue_block_i[block])
    );
  end

  // Count the running blocks
  always_comb begin
    running_blocks_o = '0;
    for (int block = 0; block < Blocks; block++) begin
      running_blocks_o += (BlockW + 1)'(running_o[block]);
    end
  end

  // OR the banks' read flops, of which at most one is not zero
  for (genvar block = 0; block < Blocks; block++) begin : g_read_any
    assign block_read_any[block] = block_read[block] != '0;
  end

  always_comb begin
    bank_read = '0;
    for (int block = 0; block < Blocks; block++) begin
      bank_read |= block_read[block];
    end
  end

  // Load and check the image
  kao_csr_loader u_loader (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (take_load),
      .cfg_base_i      (cfg_base_q),
      .cfg_len_i       (cfg_len_q),
      .finish_o        (loader_finish),
      .finish_error_o  (loader_error),
      .error_code_o    (loader_code),
      .error_index_o   (loader_index),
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
      .table_update_o  (table_update_o),
      .tables_settled_i(tables_settled_i)
  );

  // Drive the outputs
  // PREADY comes from the port enable of the reset synchronizer rather than the
  // reset tree. It rises on the same edge as the reset, so the fourth edge after
  // release can already complete an access.
  assign pready_o = port_en_i;
  assign prdata_o = read ? prdata_q | bank_read : '0;
  assign pslverr_o = access && decode_error;
  assign ring_clear_o = take_load;
  assign watermark_o = watermark_q;
  assign deadline_o = deadline_q;
  assign clk_gate_en_o = clk_ctrl_q[0];
  assign clk_force_o = clk_ctrl_q[1];
  assign esc_base_o = {esc_base_q, 8'h00};
  assign esc_size_o = esc_size_q;
  assign esc_cons_o = esc_cons_q;
  assign irq_o = irq_q;

  logic unused_inputs;
  assign unused_inputs = ^pprot_i;

  // Allow an access phase that the reset release held with PREADY low
  `KAO_ASSERT(ApbEnableAfterSetup, penable_i |-> psel_i && $past
                                   (psel_i && (!penable_i || !pready_o)))
  `KAO_ASSERT(ApbSetupThenAccess, psel_i && !penable_i |=> psel_i && penable_i)
  `KAO_ASSERT(ApbStableInAccess, access |-> $stable(paddr_i) && $stable(pwrite_i) && $stable
                                 (pwdata_i))
  `KAO_ASSERT_KNOWN(ApbControlKnown, {psel_i, penable_i})
  `KAO_ASSERT(ValidOnlyWhenGood, cfg_valid_q |-> cfg_done_q && !cfg_err_q && !loading_q)
  `KAO_ASSERT(LoaderOnlyWhenLoading, loader_finish |-> loading_q)
  `KAO_ASSERT_NEVER(RunWhileLoading, take_run && loading_q)
  `KAO_ASSERT_NEVER(LoadWhileRunning, loading_q && any_running)
  `KAO_ASSERT(ClearArmedByLoad, counter_clear_q |-> loading_q || cfg_done_q || cfg_err_q)
  `KAO_ASSERT(ReadDecodeHeld, access |-> decode_error == $past(decode_error))
  `KAO_ASSERT(OneBankRead, $onehot0(block_read_any))
  `KAO_ASSERT_INIT(CounterIndexFits, RegCounterBase[CounterIndexW+1:0] == '0)
  `KAO_ASSERT_INIT(BanksFitTheAddress, Blocks + 1 <= 2 ** PageW)
  `KAO_ASSERT_CLK(NoAccessInReset, !rst_ni |-> !pready_o, clk_i, 1'b1)
  `KAO_ASSERT(IrqFollowsStatus, irq_q == $past(|(irq_status & irq_enable_q)))
  `KAO_ASSERT_KNOWN(EccReportKnown, ecc_i)
  `KAO_ASSERT(EccLogHeldUncorr,
              ecc_log_q.valid && ecc_log_q.uncorrectable && !ecc_log_clear |=> $stable(ecc_log_q))
  `KAO_ASSERT(EccLogOnlyOnError, !ecc_log_q.valid ##1 ecc_log_q.valid |-> $past(ecc_failed))

endmodule
