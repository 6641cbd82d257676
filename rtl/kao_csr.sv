// Registers, image checker and counters

`include "kao_assert.svh"

module kao_csr
  import kao_pkg::*;
(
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
    output logic                  run_o,
    output logic                  stop_o,
    output logic                  running_o,
    output logic                  debug_o,
    output logic                  nostall_o,
    output logic [FifoLevelW-1:0] watermark_o,
    output logic [ DeadlineW-1:0] deadline_o,
    output logic                  clk_gate_en_o,
    output logic                  clk_force_o,

    // Escalation ring
    output logic [ AxiAddrW-1:0] esc_base_o,
    output logic [EscIndexW-1:0] esc_size_o,
    output logic [EscIndexW-1:0] esc_cons_o,
    input  logic [EscIndexW-1:0] esc_prod_i,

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

    // Status inputs
    input logic [Bases-1:0][FifoLevelW-1:0] fifo_level_i,
    input logic                             backpressure_i,
    input logic                             overflow_i,
    input logic                             seq_err_i,
    input logic                             halted_i,
    input logic [Bases-1:0]                 last_valid_i,
    input logic [Bases-1:0][    RoundW-1:0] last_round_i,
    input logic                             drained_i,
    input logic                             dma_err_i,
    input logic                             engine_active_i,

    // Counter events
    input logic                    round_done_i,
    input logic                    result_fire_i,
    input win_result_t             result_i,
    input logic                    release_valid_i,
    input esc_header_t             release_header_i,
    input logic                    latency_valid_i,
    input logic        [TimeW-1:0] latency_i,
    input logic                    escalation_i,
    input logic                    esc_drop_i,
    input logic        [      5:0] sram_access_i,
    input logic                    corr_leg_i,

    // Store read checks
    input ecc_report_t [EccUnits-1:0] ecc_i,

    // Interrupt
    output logic irq_o
);

  localparam int unsigned CtrlLoad = 0;
  localparam int unsigned CtrlRun = 1;
  localparam int unsigned CtrlStop = 2;
  localparam int unsigned CtrlDebug = 4;
  localparam int unsigned CtrlNostall = 5;
  localparam logic [ApbAddrW-1:0] CounterLast = RegCounterBase + ApbAddrW'(4 * (Counters - 1));
  localparam int unsigned CounterIndexW = $clog2(Counters);
  localparam int unsigned CounterSlots = 2 ** CounterIndexW;
  localparam int unsigned EccSumW = EccCountW + $clog2(EccUnits);
  localparam int unsigned EccLogValid = 0;
  localparam int unsigned EccLogUncorr = 1;
  localparam int unsigned EccLogStore = 4;
  localparam int unsigned EccLogAddr = 16;

  typedef logic [Counters-1:0][CounterW-1:0] counters_t;

  // Counter events, one cycle late
  typedef struct packed {
    logic round_done;
    logic result_fire;
    logic converged;
    logic unconverged;
    logic skipped;
    logic watermark_cut;
    logic deadline_cut;
    logic forward;
    logic [IterW-1:0] iterations;
    logic [LegW-1:0] legs;
    logic backpressure;
    logic engine_active;
    logic [5:0] sram_access;
    logic escalation;
    logic esc_drop;
    logic latency_valid;
    logic [TimeW-1:0] latency;
    logic corr_leg;
    logic correlated;
  } activity_t;

  // Store read checks of one cycle, summed over the units, with the word to log
  typedef struct packed {
    logic [EccSumW-1:0] corrected;
    logic [EccSumW-1:0] uncorrectable;
    store_e store;
    logic [EccAddrW-1:0] addr;
  } ecc_event_t;

  typedef struct packed {
    logic valid;
    logic uncorrectable;
    store_e store;
    logic [EccAddrW-1:0] addr;
  } ecc_log_t;

  block_state_e state_q;
  logic run_request_q;
  logic stop_q;
  logic debug_q;
  logic nostall_q;
  logic [AxiAddrW-1:0] cfg_base_q;
  logic [AxiAddrW-1:0] cfg_len_q;
  logic cfg_valid_q;
  logic cfg_done_q;
  logic cfg_err_q;
  logic [AxiAddrW-1:8] esc_base_q;
  logic [EscIndexW-1:0] esc_size_q;
  logic [EscIndexW-1:0] esc_cons_q;
  logic [FifoLevelW-1:0] watermark_q;
  logic [DeadlineW-1:0] deadline_q;
  logic [IrqW-1:0] irq_status_q;
  logic [IrqW-1:0] irq_enable_q;
  logic [1:0] clk_ctrl_q;
  logic dma_err_q;
  logic backpressure_q;
  logic overflow_q;
  logic seq_err_q;
  logic irq_q;
  counters_t counter_q;
  activity_t activity_q;
  ecc_event_t ecc_event_q;
  ecc_log_t ecc_log_q;
  logic [ApbDataW-1:0] prdata_q;

  logic setup;
  logic access;
  logic write;
  logic read;
  logic [ApbDataW-1:0] write_mask;
  logic mapped;
  logic read_only;
  logic write_only;
  logic decode_error;
  logic [ApbDataW-1:0] read_data;
  logic [CounterSlots-1:0][CounterW-1:0] counter_table;
  logic [CounterW-1:0] counter_read;

  logic [2:0] command;
  logic take_load;
  logic take_run;
  logic take_stop;
  logic command_refused;
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;
  logic drain_done;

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
  assign write  = access && pwrite_i;
  assign read   = access && !pwrite_i;
  for (genvar lane = 0; lane < ApbDataW / 8; lane++) begin : g_mask
    assign write_mask[lane*8+:8] = {8{pstrb_i[lane]}};
  end

  // Classify the address
  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    write_only = 1'b0;
    case (paddr_i)
      RegId, RegVersion, RegStatus, RegCfgStatus, RegEscProd, RegFifoLevel, RegLastRound:
      read_only = 1'b1;
      RegCtrl, RegCfgBase, RegCfgLen, RegEscBase, RegEscSize, RegEscCons, RegWatermark,
          RegDeadline, RegIrqStatus, RegIrqEnable, RegClkCtrl, RegEccLog:
      ;
      RegIrqTest: write_only = 1'b1;
      default: begin
        if (paddr_i >= RegCounterBase && paddr_i <= CounterLast && paddr_i[1:0] == 2'b00) begin
          read_only = 1'b1;
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // Refuse unmapped addresses and the wrong direction
  // One decode serves both phases, because APB holds the address and direction
  // from the setup phase on.
  assign decode_error = !mapped || (pwrite_i ? read_only : write_only);

  // Split the command bits of a CTRL write
  assign command = (write && paddr_i == RegCtrl && pstrb_i[0])
      ? {pwdata_i[CtrlStop], pwdata_i[CtrlRun], pwdata_i[CtrlLoad]} : 3'b000;

  // Rank STOP, then LOAD, then RUN
  assign take_stop = command[2] && state_q == StateRunning;
  assign take_load = command[0] && !take_stop && state_q == StateIdle;
  // Take RUN in the access phase from a decode registered in the setup phase.
  // The units clear on the same edge as the state enters RUNNING, so a beat
  // offered in the first RUNNING cycle meets cleared sequence state, and the
  // wide clear fan-out starts from a flop.
  assign take_run = run_request_q && state_q == StateIdle && cfg_valid_q;

  // A lone STOP that does not apply is ignored without error
  assign command_refused = (command & ~{take_stop, take_run, take_load}) != 3'b000
      && command != 3'b100;

  // Leave DRAINING from the cycle after STOP
  assign drain_done = state_q == StateDraining && !stop_q && drained_i;

  // Walk the block state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      run_request_q <= 1'b0;
      stop_q <= 1'b0;
      cfg_valid_q <= 1'b0;
      cfg_done_q <= 1'b0;
      cfg_err_q <= 1'b0;
    end else begin
      run_request_q <= setup && pwrite_i && paddr_i == RegCtrl && pstrb_i[0] &&
          pwdata_i[CtrlRun] && !pwdata_i[CtrlLoad];
      stop_q <= take_stop;
      case (state_q)
        StateIdle: begin
          if (take_load) begin
            state_q <= StateLoading;
            cfg_valid_q <= 1'b0;
            cfg_done_q <= 1'b0;
            cfg_err_q <= 1'b0;
          end else if (take_run) begin
            state_q <= StateRunning;
          end
        end
        StateLoading: begin
          if (loader_finish) begin
            state_q <= StateIdle;
            cfg_valid_q <= !loader_error;
            cfg_done_q <= !loader_error;
            cfg_err_q <= loader_error;
          end
        end
        StateRunning: if (take_stop) state_q <= StateDraining;
        StateDraining: if (drain_done) state_q <= StateIdle;
        default: state_q <= StateIdle;
      endcase
    end
  end

  // Write the control registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      debug_q <= 1'b0;
      nostall_q <= 1'b0;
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
        RegCtrl: begin
          if (pstrb_i[0]) begin
            debug_q   <= pwdata_i[CtrlDebug];
            nostall_q <= pwdata_i[CtrlNostall];
          end
        end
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
          irq_enable_q <= (irq_enable_q & ~write_mask[IrqW-1:0])
              | (pwdata_i[IrqW-1:0] & write_mask[IrqW-1:0]);
        end
        RegClkCtrl: if (pstrb_i[0]) clk_ctrl_q <= pwdata_i[1:0];
        default: ;
      endcase
    end
  end

  // Collect interrupt events
  always_comb begin
    irq_set = '0;
    irq_set[IrqCfgDone] = state_q == StateLoading && loader_finish && !loader_error;
    irq_set[IrqCfgErr] = state_q == StateLoading && loader_finish && loader_error;
    irq_set[IrqBackpressure] = backpressure_i && !backpressure_q;
    irq_set[IrqOverflow] = overflow_i && !overflow_q;
    irq_set[IrqSeqErr] = seq_err_i && !seq_err_q;
    irq_set[IrqDmaErr] = dma_err_i;
    irq_set[IrqDrained] = drain_done;
    irq_set[IrqEscDrop] = esc_drop_i;
    irq_set[IrqCmdErr] = command_refused;
    irq_set[IrqEccCorr] = ecc_event_q.corrected != '0;
    irq_set[IrqStoreErr] = ecc_event_q.uncorrectable != '0;
    if (write && paddr_i == RegIrqTest) begin
      irq_set = irq_set | (pwdata_i[IrqW-1:0] & write_mask[IrqW-1:0]);
    end
  end

  assign irq_clear = (write && paddr_i == RegIrqStatus) ? pwdata_i[IrqW-1:0] & write_mask[IrqW-1:0]
      : '0;

  // Hold interrupt status, sticky DMA error and edge history
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
      dma_err_q <= 1'b0;
      backpressure_q <= 1'b0;
      overflow_q <= 1'b0;
      seq_err_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q <= |(irq_status_q & irq_enable_q);
      backpressure_q <= backpressure_i;
      overflow_q <= overflow_i;
      seq_err_q <= seq_err_i;
      if (take_run) begin
        dma_err_q <= 1'b0;
      end else if (dma_err_i) begin
        dma_err_q <= 1'b1;
      end
    end
  end

  // Register the counter events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      activity_q <= '0;
    end else begin
      activity_q.round_done <= round_done_i;
      activity_q.result_fire <= result_fire_i;
      activity_q.converged <= release_valid_i && release_header_i.flags.converged;
      activity_q.unconverged <= release_valid_i && release_header_i.flags.unconverged;
      activity_q.skipped <= result_fire_i && result_i.flags.skipped;
      activity_q.watermark_cut <= result_fire_i && result_i.flags.watermark_cut;
      activity_q.deadline_cut <= result_fire_i && result_i.flags.deadline_cut;
      activity_q.forward <= release_valid_i && release_header_i.flags.unconverged &&
          !release_header_i.flags.final_window;
      activity_q.iterations <= result_fire_i ? result_i.iterations : '0;
      activity_q.legs <= result_fire_i ? result_i.legs : '0;
      activity_q.backpressure <= backpressure_i;
      activity_q.engine_active <= engine_active_i && state_q inside {StateRunning, StateDraining};
      activity_q.sram_access <= sram_access_i;
      activity_q.escalation <= escalation_i;
      activity_q.esc_drop <= esc_drop_i;
      activity_q.latency_valid <= latency_valid_i;
      activity_q.latency <= latency_i;
      activity_q.corr_leg <= corr_leg_i;
      activity_q.correlated <= result_fire_i && result_i.correlated;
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
        ecc_event.addr  = ecc_i[unit].addr;
      end
    end
    for (int unit = EccUnits - 1; unit >= 0; unit--) begin
      if (unit_uncorrectable[unit]) begin
        ecc_event.store = ecc_i[unit].store;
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
          addr: ecc_event_q.addr
      };
    end else begin
      ecc_log_q <= ecc_log_kept;
    end
  end

  // Count events from RUN
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else if (take_run) begin
      counter_q <= '0;
    end else begin
      if (activity_q.round_done) begin
        counter_q[CntRounds] <= counter_q[CntRounds] + 1'b1;
      end
      if (activity_q.result_fire) begin
        counter_q[CntWindows] <= counter_q[CntWindows] + 1'b1;
      end
      counter_q[CntConverged] <= counter_q[CntConverged] + CounterW'(activity_q.converged);
      counter_q[CntUnconverged] <= counter_q[CntUnconverged] + CounterW'(activity_q.unconverged);
      counter_q[CntSkipped] <= counter_q[CntSkipped] + CounterW'(activity_q.skipped);
      counter_q[CntIterations] <= counter_q[CntIterations] + CounterW'(activity_q.iterations);
      counter_q[CntLegs] <= counter_q[CntLegs] + CounterW'(activity_q.legs);
      counter_q[CntWatermarkCuts] <= counter_q[CntWatermarkCuts]
          + CounterW'(activity_q.watermark_cut);
      counter_q[CntDeadlineCuts] <= counter_q[CntDeadlineCuts] + CounterW'(activity_q.deadline_cut);
      counter_q[CntForwards] <= counter_q[CntForwards] + CounterW'(activity_q.forward);
      if (activity_q.backpressure) begin
        counter_q[CntBackpressure] <= counter_q[CntBackpressure] + 1'b1;
      end
      if (activity_q.engine_active) begin
        counter_q[CntEngineActive] <= counter_q[CntEngineActive] + 1'b1;
      end
      if (state_q inside {StateRunning, StateDraining}) begin
        counter_q[CntTotal] <= counter_q[CntTotal] + 1'b1;
      end
      counter_q[CntSramAccess] <= counter_q[CntSramAccess] + CounterW'(activity_q.sram_access);
      if (activity_q.escalation) begin
        counter_q[CntEscalations] <= counter_q[CntEscalations] + 1'b1;
      end
      if (activity_q.esc_drop) begin
        counter_q[CntEscDrops] <= counter_q[CntEscDrops] + 1'b1;
      end
      if (activity_q.latency_valid && activity_q.latency > counter_q[CntMaxLatency]) begin
        counter_q[CntMaxLatency] <= activity_q.latency;
      end
      counter_q[CntEccCorr] <= counter_q[CntEccCorr] + CounterW'(ecc_event_q.corrected);
      counter_q[CntEccUncorr] <= counter_q[CntEccUncorr] + CounterW'(ecc_event_q.uncorrectable);
      counter_q[CntCorrLegs]  <= counter_q[CntCorrLegs] + CounterW'(activity_q.corr_leg);
      counter_q[CntCorrWins]  <= counter_q[CntCorrWins] + CounterW'(activity_q.correlated);
    end
  end

  // Select the register read in the setup phase
  // Pad the counters to every value of the index field, so the select stays in
  // range for the addresses that the decode refuses.
  always_comb begin
    counter_table = '0;
    counter_table[Counters-1:0] = counter_q;
  end

  assign counter_read = counter_table[paddr_i[2+:CounterIndexW]];

  always_comb begin
    read_data = '0;
    case (paddr_i)
      RegId: read_data = BlockId;
      RegVersion: read_data = BlockVersion;
      RegCtrl: begin
        read_data[CtrlDebug]   = debug_q;
        read_data[CtrlNostall] = nostall_q;
      end
      RegStatus: begin
        read_data[1:0] = state_q;
        read_data[2]   = cfg_valid_q;
        read_data[3]   = backpressure_i;
        read_data[4]   = overflow_i;
        read_data[5]   = seq_err_i;
        read_data[6]   = halted_i;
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
      RegIrqStatus: read_data[IrqW-1:0] = irq_status_q;
      RegIrqEnable: read_data[IrqW-1:0] = irq_enable_q;
      RegClkCtrl: read_data[1:0] = clk_ctrl_q;
      RegFifoLevel: begin
        read_data[FifoLevelW-1:0] = fifo_level_i[BasisX];
        read_data[16+:FifoLevelW] = fifo_level_i[BasisZ];
      end
      RegLastRound: begin
        read_data[RoundW-1:0] = last_valid_i[BasisX] ? last_round_i[BasisX] : '0;
        read_data[RoundW+:RoundW] = last_valid_i[BasisZ] ? last_round_i[BasisZ] : '0;
      end
      RegEccLog: begin
        read_data[EccLogValid] = ecc_log_q.valid;
        read_data[EccLogUncorr] = ecc_log_q.uncorrectable;
        read_data[EccLogStore+:$bits(store_e)] = ecc_log_q.store;
        read_data[EccLogAddr+:EccAddrW] = ecc_log_q.addr;
      end
      default: read_data = mapped ? counter_read : '0;
    endcase
  end

  // Hold the read data for the access phase
  // The address is stable from the setup phase on, so the read multiplexer gets
  // a cycle of its own and PREADY stays high. The flop has no reset because a
  // setup phase in the last cycle of the reset synchronizer must still load it,
  // and an access phase only follows a setup phase.
  always_ff @(posedge clk_i) begin
    if (setup) begin
      prdata_q <= (!pwrite_i && !decode_error) ? read_data : '0;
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
  assign prdata_o = read ? prdata_q : '0;
  assign pslverr_o = access && decode_error;
  assign run_o = take_run;
  assign stop_o = stop_q;
  assign running_o = state_q == StateRunning;
  assign debug_o = debug_q;
  assign nostall_o = nostall_q;
  assign watermark_o = watermark_q;
  assign deadline_o = deadline_q;
  assign clk_gate_en_o = clk_ctrl_q[0];
  assign clk_force_o = clk_ctrl_q[1];
  assign esc_base_o = {esc_base_q, 8'h00};
  assign esc_size_o = esc_size_q;
  assign esc_cons_o = esc_cons_q;
  assign irq_o = irq_q;

  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, result_i.ctx, result_i.window, result_i.flags,
                         result_i.store_err, result_i.debug, release_header_i};

  // Allow an access phase that the reset release held with PREADY low
  `KAO_ASSERT(ApbEnableAfterSetup, penable_i |-> psel_i && $past
                                   (psel_i && (!penable_i || !pready_o)))
  `KAO_ASSERT(ApbSetupThenAccess, psel_i && !penable_i |=> psel_i && penable_i)
  `KAO_ASSERT(ApbStableInAccess, access |-> $stable(paddr_i) && $stable(pwrite_i) && $stable
                                 (pwdata_i))
  `KAO_ASSERT_KNOWN(ApbControlKnown, {psel_i, penable_i})
  `KAO_ASSERT_NEVER(OneCommandPulse, take_run && stop_q)
  `KAO_ASSERT(RunPulse, take_run |=> !take_run)
  `KAO_ASSERT(RunRequestInAccess, run_request_q |-> access)
  `KAO_ASSERT(StopPulse, stop_q |=> !stop_q)
  `KAO_ASSERT(RunEntersRunning, take_run |=> state_q == StateRunning)
  `KAO_ASSERT(StopEntersDraining, stop_q |-> state_q == StateDraining)
  `KAO_ASSERT_KNOWN(StateKnown, state_q)
  `KAO_ASSERT(ValidOnlyWhenGood,
              cfg_valid_q |-> cfg_done_q && !cfg_err_q && state_q != StateLoading)
  `KAO_ASSERT(LoaderOnlyWhenLoading, loader_finish |-> state_q == StateLoading)
  `KAO_ASSERT(ReadDecodeHeld, access |-> decode_error == $past(decode_error))
  `KAO_ASSERT_INIT(CounterIndexFits, RegCounterBase[CounterIndexW+1:0] == '0)
  `KAO_ASSERT_CLK(NoAccessInReset, !rst_ni |-> !pready_o, clk_i, 1'b1)
  `KAO_ASSERT(IrqFollowsStatus, irq_q == $past(|(irq_status_q & irq_enable_q)))
  `KAO_ASSERT_KNOWN(EccReportKnown, ecc_i)
  `KAO_ASSERT(EccLogHeldUncorr,
              ecc_log_q.valid && ecc_log_q.uncorrectable && !ecc_log_clear |=> $stable(ecc_log_q))
  `KAO_ASSERT(EccLogOnlyOnError, !ecc_log_q.valid ##1 ecc_log_q.valid |-> $past(ecc_failed))

endmodule
