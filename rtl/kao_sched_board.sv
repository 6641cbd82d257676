// Column and message hazard scoreboard

`include "kao_assert.svh"

module kao_sched_board
  import kao_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [WriteLatencyW-1:0] write_latency_i,

    // Granted beat, in stage 0 in the next cycle
    input logic               issue_i,
    input ctx_t               issue_ctx_i,
    input logic [WinCols-1:0] issue_cols_i,

    // Columns of the next candidate layer per context, checked in the next cycle
    input  logic [Contexts-1:0][WinCols-1:0] cand_cols_i,
    output logic [Contexts-1:0]              conflict_o,

    // Verdicts and the issued beat, for the checks
    input logic  verdict_valid_i,
    input ctx_t  verdict_ctx_i,
    input logic  verdict_converged_i,
    input beat_t beat_i
);

  localparam int unsigned RemainW = $clog2(WriteLatencyMax);

  typedef struct packed {
    logic valid;
    ctx_t ctx;
    logic [WinCols-1:0] cols;
  } history_t;

  logic [Contexts-1:0][WinCols-1:0] cand_cols_q;
  logic [Contexts-1:0] cand_none_q;
  logic [Contexts-1:0] cand_none_d;
  history_t stage0_q;
  history_t stage0_d;
  logic [Contexts-1:0][WinCols-1:0][RemainW-1:0] remain_q;
  logic [Contexts-1:0][RemainW-1:0] ctx_remain_q;
  logic [RemainW-1:0] remain_load;

  // Register the beat in stage 0
  always_comb begin
    stage0_d = '0;
    stage0_d.valid = issue_i;
    stage0_d.ctx = issue_ctx_i;
    stage0_d.cols = issue_cols_i;
  end

  // Count down the cycles each column stays in flight after its beat leaves stage 0
  // A column is busy while its count is not zero, which covers the beats issued in the
  // W - 1 cycles before the one in stage 0. The load value is taken at the write, so the
  // write latency must stay constant while beats are in flight, which the image load
  // guarantees.
  assign remain_load = RemainW'(write_latency_i - 1'b1);

  // Flag candidates without columns ahead of the flop, off the conflict path
  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      cand_none_d[c] = ~|cand_cols_i[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_cols_q <= '0;
      cand_none_q <= '0;
      stage0_q <= '0;
      remain_q <= '0;
      ctx_remain_q <= '0;
    end else begin
      cand_cols_q <= cand_cols_i;
      cand_none_q <= cand_none_d;
      stage0_q <= stage0_d;
      for (int unsigned c = 0; c < Contexts; c++) begin
        // Count every beat of the context, with or without columns
        if (stage0_q.valid && stage0_q.ctx == ctx_t'(c)) begin
          ctx_remain_q[c] <= remain_load;
        end else if (ctx_remain_q[c] != '0) begin
          ctx_remain_q[c] <= ctx_remain_q[c] - 1'b1;
        end
        for (int unsigned col = 0; col < WinCols; col++) begin
          if (stage0_q.valid && stage0_q.ctx == ctx_t'(c) && stage0_q.cols[col]) begin
            remain_q[c][col] <= remain_load;
          end else if (remain_q[c][col] != '0) begin
            remain_q[c][col] <= remain_q[c][col] - 1'b1;
          end
        end
      end
    end
  end

  // Check the candidate columns against beats in flight
  // A layer without an unmasked edge still reads and writes its message word, so it is
  // held while any write of its own context is in flight.
  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      logic [WinCols-1:0] busy_cols;
      logic ctx_busy;
      for (int unsigned col = 0; col < WinCols; col++) begin
        busy_cols[col] = remain_q[c][col] != '0;
      end
      ctx_busy = ctx_remain_q[c] != '0;
      if (stage0_q.valid && stage0_q.ctx == ctx_t'(c)) begin
        busy_cols = busy_cols | stage0_q.cols;
        ctx_busy  = 1'b1;
      end
      conflict_o[c] = |(cand_cols_q[c] & busy_cols) || (cand_none_q[c] && ctx_busy);
    end
  end

  // Mark the beat fields the checks do not look at
  logic unused_beat;

  always_comb begin
    unused_beat = ^{
      beat_i.layer,
      beat_i.first,
      beat_i.last,
      beat_i.iter_first,
      beat_i.iter_last,
      beat_i.iter_tag,
      beat_i.zero_msg,
      beat_i.restart,
      beat_i.set,
      beat_i.fallback,
      beat_i.corr,
      beat_i.col
    };
    for (int unsigned s = 0; s < Slots; s++) begin
      unused_beat ^= ^{beat_i.slot[s].shift_x, beat_i.slot[s].shift_y, beat_i.slot[s].merge_next};
    end
  end

  // Assertions

  `KAO_ASSERT(HistoryMatchesBeat,
              stage0_q.valid == beat_i.valid && (!beat_i.valid || stage0_q.ctx == beat_i.ctx))

`ifndef KAO_ASSERTIONS_OFF
  // Count cycles since the last issued write of every column
  // Passes issue without a check, relying on the write drop after a converged verdict and on
  // the last verdict of an unconverged leg. A converged verdict therefore retires every write
  // of its context still in flight, and layer beats up to the next injection pass record none.
  localparam int unsigned AgeW = WriteLatencyW + 1;
  localparam logic [AgeW-1:0] AgeMax = '1;
  logic [Contexts-1:0][WinCols-1:0][AgeW-1:0] write_age_q;
  logic [Contexts-1:0][WinCols-1:0] beat_reads;
  logic [Contexts-1:0] converged_now;
  logic [Contexts-1:0] dropping_q;
  logic [Contexts-1:0] dropping;
  logic [Contexts-1:0] hazard;

  always_comb begin
    beat_reads = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      if (beat_i.valid && beat_i.slot[s].valid) begin
        beat_reads[beat_i.ctx][int'(beat_i.slot[s].round)*Cols+int'(beat_i.slot[s].col)] = 1'b1;
      end
    end
    for (int unsigned c = 0; c < Contexts; c++) begin
      converged_now[c] = verdict_valid_i && verdict_ctx_i == ctx_t'(c) && verdict_converged_i;
      dropping[c] = (dropping_q[c] || converged_now[c]) &&
          !(beat_i.valid && beat_i.ctx == ctx_t'(c) && beat_i.kind == BeatInject);
      hazard[c] = 1'b0;
      for (int unsigned col = 0; col < WinCols; col++) begin
        // Skip columns written by an earlier beat of the same layer, because the merge covers them
        if (beat_reads[c][col] && write_age_q[c][col] <= AgeW'(write_latency_i) &&
            !(beat_i.kind == BeatLayer && write_age_q[c][col] <= AgeW'(beat_i.beat))) begin
          hazard[c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_age_q <= '1;
      dropping_q  <= '0;
    end else begin
      dropping_q <= dropping;
      for (int unsigned c = 0; c < Contexts; c++) begin
        for (int unsigned col = 0; col < WinCols; col++) begin
          if (beat_reads[c][col] && (beat_i.kind == BeatInject ||
                                     (beat_i.kind == BeatLayer && !dropping[c]))) begin
            write_age_q[c][col] <= AgeW'(1);
          end else if (converged_now[c] && write_age_q[c][col] <= AgeW'(write_latency_i)) begin
            write_age_q[c][col] <= AgeMax;
          end else if (write_age_q[c][col] != AgeMax) begin
            write_age_q[c][col] <= write_age_q[c][col] + 1'b1;
          end
        end
      end
    end
  end

  `KAO_ASSERT_NEVER(ColumnHazard, |hazard)
`endif

endmodule
