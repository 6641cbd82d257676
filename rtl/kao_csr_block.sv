// Register bank of one code block

`include "kao_assert.svh"

module kao_csr_block
  import kao_pkg::*;
#(
    parameter int unsigned Block = 0,
    parameter int unsigned SramAccessW = 7
) (
    input logic clk_i,
    input logic rst_ni,

    // Register access, offset within the bank
    input  logic                  setup_i,
    input  logic                  access_i,
    input  logic                  select_i,
    input  logic                  pwrite_i,
    input  logic [ RegBlockW-1:0] offset_i,
    input  logic [  ApbDataW-1:0] pwdata_i,
    input  logic [ApbDataW/8-1:0] pstrb_i,
    output logic                  decode_error_o,
    output logic [  ApbDataW-1:0] read_data_o,

    // Commands
    input  logic cfg_valid_i,
    output logic run_o,
    output logic stop_o,
    output logic running_o,
    output logic active_o,
    output logic idle_o,
    output logic debug_o,
    output logic nostall_o,
    output logic irq_o,

    // Status inputs
    input logic [Bases-1:0][FifoLevelW-1:0] fifo_level_i,
    input logic                             backpressure_i,
    input logic                             overflow_i,
    input logic                             seq_err_i,
    input logic                             halted_i,
    input logic [Bases-1:0]                 last_valid_i,
    input logic [Bases-1:0][    RoundW-1:0] last_round_i,
    input logic                             drained_i,

    // Counter events
    input logic                          round_done_i,
    input logic                          result_fire_i,
    input win_result_t                   result_i,
    input logic                          release_valid_i,
    input esc_header_t                   release_header_i,
    input logic                          latency_valid_i,
    input logic        [      TimeW-1:0] latency_i,
    input logic                          escalation_i,
    input logic                          esc_drop_i,
    input logic        [SramAccessW-1:0] sram_access_i,
    input logic                          corr_leg_i,
    input logic                          corr_win_i,
    input logic                          issue_i
);

  localparam int unsigned CtrlRun = 1;
  localparam int unsigned CtrlStop = 2;
  localparam int unsigned CtrlDebug = 4;
  localparam int unsigned CtrlNostall = 5;
  localparam int unsigned StatusDrained = 9;
  localparam int unsigned CounterIndexW = $clog2(Counters);
  localparam int unsigned CounterSlots = 2 ** CounterIndexW;
  localparam logic [RegBlockW-1:0] OffsetCtrl = RegBlockW'(RegCtrl);
  localparam logic [RegBlockW-1:0] OffsetStatus = RegBlockW'(RegStatus);
  localparam logic [RegBlockW-1:0] OffsetIrqStatus = RegBlockW'(RegIrqStatus);
  localparam logic [RegBlockW-1:0] OffsetIrqEnable = RegBlockW'(RegIrqEnable);
  localparam logic [RegBlockW-1:0] OffsetIrqTest = RegBlockW'(RegIrqTest);
  localparam logic [RegBlockW-1:0] OffsetFifoLevel = RegBlockW'(RegFifoLevel);
  localparam logic [RegBlockW-1:0] OffsetLastRound = RegBlockW'(RegLastRound);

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
    logic issue;
    logic [SramAccessW-1:0] sram_access;
    logic escalation;
    logic esc_drop;
    logic latency_valid;
    logic [TimeW-1:0] latency;
    logic corr_leg;
    logic corr_win;
  } activity_t;

  block_state_e state_q;
  logic run_request_q;
  logic stop_request_q;
  logic stop_q;
  logic debug_q;
  logic nostall_q;
  logic [IrqW-1:0] irq_status_q;
  logic [IrqW-1:0] irq_enable_q;
  logic backpressure_q;
  logic overflow_q;
  logic seq_err_q;
  logic [Counters-1:0][CounterW-1:0] counter_q;
  activity_t activity_q;
  logic [ApbDataW-1:0] read_data_q;

  logic write;
  logic [IrqW-1:0] write_mask;
  logic counter_offset;
  logic [CounterIndexW-1:0] counter_index;
  logic counter_mapped;
  logic mapped;
  logic read_only;
  logic write_only;
  logic decode_error;
  logic [ApbDataW-1:0] read_data;
  logic [CounterSlots-1:0][CounterW-1:0] counter_table;

  logic [1:0] command;
  logic take_run;
  logic take_stop;
  logic command_refused;
  logic drain_done;
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;
  logic result_mine;
  logic release_mine;

  // Decode the bank offset
  assign write = access_i && select_i && pwrite_i;
  for (genvar index = 0; index < IrqW; index++) begin : g_mask
    assign write_mask[index] = pstrb_i[index/8];
  end

  assign counter_offset = offset_i[RegBlockW-1] && offset_i[1:0] == 2'b00;
  assign counter_index = offset_i[2+:CounterIndexW];
  assign counter_mapped = counter_offset && 32'(counter_index) < Counters &&
      BlockCounters[counter_index];

  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    write_only = 1'b0;
    case (offset_i)
      OffsetStatus, OffsetFifoLevel, OffsetLastRound: read_only = 1'b1;
      OffsetCtrl, OffsetIrqStatus, OffsetIrqEnable: ;
      OffsetIrqTest: write_only = 1'b1;
      default: begin
        if (counter_mapped) begin
          read_only = 1'b1;
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  assign decode_error = !mapped || (pwrite_i ? read_only : write_only);

  // Split the command bits of a CTRL write
  assign command = (write && offset_i == OffsetCtrl && pstrb_i[0])
      ? {pwdata_i[CtrlStop], pwdata_i[CtrlRun]} : 2'b00;

  // Take RUN and STOP in the access phase from decodes registered in the setup phase, so
  // the wide clear fan-out of RUN and the last-round load of STOP start from a flop.
  // STOP ranks ahead of RUN.
  assign take_stop = stop_request_q && state_q == StateRunning;
  assign take_run = run_request_q && state_q == StateIdle && cfg_valid_i;

  // Ignore a lone STOP that does not apply
  assign command_refused = (command & ~{take_stop, take_run}) != 2'b00 && command != 2'b10;

  assign drain_done = state_q == StateDraining && !stop_q && drained_i;

  // Walk the block state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      run_request_q <= 1'b0;
      stop_request_q <= 1'b0;
      stop_q <= 1'b0;
    end else begin
      run_request_q <= setup_i && select_i && pwrite_i && offset_i == OffsetCtrl && pstrb_i[0] &&
          pwdata_i[CtrlRun];
      stop_request_q <= setup_i && select_i && pwrite_i && offset_i == OffsetCtrl &&
          pstrb_i[0] && pwdata_i[CtrlStop];
      stop_q <= take_stop;
      case (state_q)
        StateIdle: if (take_run) state_q <= StateRunning;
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
      irq_enable_q <= '0;
    end else if (write && !decode_error) begin
      case (offset_i)
        OffsetCtrl: begin
          if (pstrb_i[0]) begin
            debug_q   <= pwdata_i[CtrlDebug];
            nostall_q <= pwdata_i[CtrlNostall];
          end
        end
        OffsetIrqEnable: begin
          irq_enable_q <= (irq_enable_q & ~write_mask)
              | (pwdata_i[IrqW-1:0] & write_mask & BlockIrqs);
        end
        default: ;
      endcase
    end
  end

  // Collect the block's interrupt events
  always_comb begin
    irq_set = '0;
    irq_set[IrqBackpressure] = backpressure_i && !backpressure_q;
    irq_set[IrqOverflow] = overflow_i && !overflow_q;
    irq_set[IrqSeqErr] = seq_err_i && !seq_err_q;
    irq_set[IrqDrained] = drain_done;
    irq_set[IrqEscDrop] = esc_drop_i;
    irq_set[IrqCmdErr] = command_refused;
    if (write && offset_i == OffsetIrqTest) begin
      irq_set = irq_set | (pwdata_i[IrqW-1:0] & write_mask);
    end
    irq_set = irq_set & BlockIrqs;
  end

  assign irq_clear = (write && offset_i == OffsetIrqStatus)
      ? pwdata_i[IrqW-1:0] & write_mask : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      backpressure_q <= 1'b0;
      overflow_q <= 1'b0;
      seq_err_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      backpressure_q <= backpressure_i;
      overflow_q <= overflow_i;
      seq_err_q <= seq_err_i;
    end
  end

  // Register the block's counter events
  assign result_mine = result_fire_i && 32'(ctx_block(result_i.ctx)) == Block;
  assign release_mine = release_valid_i && 32'(release_header_i.block) == Block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      activity_q <= '0;
    end else begin
      activity_q.round_done <= round_done_i;
      activity_q.result_fire <= result_mine;
      activity_q.converged <= release_mine && release_header_i.flags.converged;
      activity_q.unconverged <= release_mine && release_header_i.flags.unconverged;
      activity_q.skipped <= result_mine && result_i.flags.skipped;
      activity_q.watermark_cut <= result_mine && result_i.flags.watermark_cut;
      activity_q.deadline_cut <= result_mine && result_i.flags.deadline_cut;
      activity_q.forward <= release_mine && release_header_i.flags.unconverged &&
          !release_header_i.flags.final_window;
      activity_q.iterations <= result_mine ? result_i.iterations : '0;
      activity_q.legs <= result_mine ? result_i.legs : '0;
      activity_q.backpressure <= backpressure_i;
      activity_q.issue <= issue_i;
      activity_q.sram_access <= sram_access_i;
      activity_q.escalation <= escalation_i;
      activity_q.esc_drop <= esc_drop_i;
      activity_q.latency_valid <= latency_valid_i;
      activity_q.latency <= latency_i;
      activity_q.corr_leg <= corr_leg_i;
      activity_q.corr_win <= corr_win_i;
    end
  end

  // Count the block's events from its RUN
  // Slot CntEngineActive holds CNT_ENGINE_BLOCK and slot CntTotal the block's own
  // cycles. The global slots of the bank stay zero and are refused by the decode.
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
      if (activity_q.issue) begin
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
      counter_q[CntEccCorr] <= '0;
      counter_q[CntEccUncorr] <= '0;
      counter_q[CntCorrLegs] <= counter_q[CntCorrLegs] + CounterW'(activity_q.corr_leg);
      counter_q[CntCorrWins] <= counter_q[CntCorrWins] + CounterW'(activity_q.corr_win);
    end
  end

  // Select the register read in the setup phase
  always_comb begin
    counter_table = '0;
    counter_table[Counters-1:0] = counter_q;
  end

  always_comb begin
    read_data = '0;
    case (offset_i)
      OffsetCtrl: begin
        read_data[CtrlDebug]   = debug_q;
        read_data[CtrlNostall] = nostall_q;
      end
      OffsetStatus: begin
        read_data[1:0] = state_q;
        read_data[3] = backpressure_i;
        read_data[4] = overflow_i;
        read_data[5] = seq_err_i;
        read_data[6] = halted_i;
        read_data[StatusDrained] = drained_i;
      end
      OffsetIrqStatus: read_data[IrqW-1:0] = irq_status_q;
      OffsetIrqEnable: read_data[IrqW-1:0] = irq_enable_q;
      OffsetFifoLevel: begin
        read_data[FifoLevelW-1:0] = fifo_level_i[BasisX];
        read_data[16+:FifoLevelW] = fifo_level_i[BasisZ];
      end
      OffsetLastRound: begin
        read_data[RoundW-1:0] = last_valid_i[BasisX] ? last_round_i[BasisX] : '0;
        read_data[RoundW+:RoundW] = last_valid_i[BasisZ] ? last_round_i[BasisZ] : '0;
      end
      default: read_data = counter_table[counter_index];
    endcase
  end

  // Hold the bank's read data for the access phase
  // Every bank loads its flop in every setup phase, with zero unless the read is
  // its own, so the access phase only ORs the banks and the page decode stays
  // out of the setup-phase multiplexer. The flop is reset so that the OR never
  // sees an unwritten bank before its first setup phase.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_data_q <= '0;
    end else if (setup_i) begin
      read_data_q <= (select_i && !pwrite_i && !decode_error) ? read_data : '0;
    end
  end

  // Drive the outputs
  assign decode_error_o = decode_error;
  assign read_data_o = read_data_q;
  assign run_o = take_run;
  assign stop_o = take_stop;
  assign running_o = state_q inside {StateRunning, StateDraining};
  assign active_o = state_q == StateRunning;
  assign idle_o = state_q == StateIdle;
  assign debug_o = debug_q;
  assign nostall_o = nostall_q;
  assign irq_o = |(irq_status_q & irq_enable_q);

  logic unused_inputs;
  assign unused_inputs = ^{result_i, release_header_i, pstrb_i[ApbDataW/8-1:2]};

  `KAO_ASSERT(RunPulse, take_run |=> !take_run)
  `KAO_ASSERT(StopPulse, take_stop |=> !take_stop && stop_q)
  `KAO_ASSERT(RunRequestInAccess, run_request_q |-> access_i && select_i)
  `KAO_ASSERT(StopRequestInAccess, stop_request_q |-> command[1])
  `KAO_ASSERT(RunEntersRunning, take_run |=> state_q == StateRunning)
  `KAO_ASSERT(StopEntersDraining, take_stop |=> state_q == StateDraining)
  `KAO_ASSERT(StopMarksDraining, stop_q |-> state_q == StateDraining)
  `KAO_ASSERT_NEVER(NoLoadingState, state_q == StateLoading)
  `KAO_ASSERT_NEVER(OnlyBlockIrqs, ((irq_status_q | irq_enable_q) & ~BlockIrqs) != '0)
  `KAO_ASSERT_KNOWN(StateKnown, state_q)

endmodule
