// Frame records and output of one block

`include "kao_assert.svh"

module kao_commit_frames
  import kao_pkg::*;
#(
    localparam int unsigned CommitW = $clog2(CommitRounds)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic run_i,

    // Record writes from the commit read
    input logic [                 Bases-1:0]                                    accept_i,
    input logic [                 Bases-1:0]                                    close_i,
    input logic [              FrmDataW-1:0]                                    status_i,
    input logic [                RoundW-1:0]                                    first_round_i,
    input logic [               CommitW-1:0]                                    last_round_i,
    input logic                                                                 debug_i,
    input logic [          CommitRounds-1:0][ObsW-1:0]                          obs_i,
    input logic [                 Bases-1:0][ Cols-1:0][CommitRounds-1:0]       fault_write_i,
    input logic [          CommitRounds-1:0][Lanes-1:0]                         fault_i,
    output logic [                Bases-1:0]                                    busy_o,

    // Frame stream
    output logic                frm_tvalid_o,
    input  logic                frm_tready_i,
    output logic [FrmDataW-1:0] frm_tdata_o,
    output logic [FrmUserW-1:0] frm_tuser_o,
    output logic                frm_tlast_o,

    output logic idle_o
);

  localparam int unsigned HalfW = FrmDataW;
  localparam int unsigned LowLanes = (Lanes < HalfW) ? Lanes : HalfW;
  localparam int unsigned CorrBeats = 2 * Cols;
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned FifoPtrW = $clog2(FifoDepth);
  localparam int unsigned FifoCountW = FifoPtrW + 1;

  typedef struct packed {
    logic                last;
    logic [FrmUserW-1:0] user;
    logic [FrmDataW-1:0] data;
  } frame_t;

  typedef struct packed {
    logic [FrmDataW-1:0]               status;
    logic [RoundW-1:0]                 first_round;
    logic [CommitW-1:0]                last_round;
    logic                              debug;
    logic [CommitRounds-1:0][ObsW-1:0] obs;
  } record_t;

  // Record slots, one per basis
  record_t [Bases-1:0]                                    record_q;
  logic    [Bases-1:0][CommitRounds-1:0][Cols-1:0][Lanes-1:0] fault_q;
  logic    [Bases-1:0]                                    busy_q;
  logic    [Bases-1:0]                                    pending_q;

  // Sequencer
  logic                  seq_valid_q;
  logic                  seq_slot_q;
  frame_kind_e           seq_kind_q;
  logic [ CommitW-1:0]   seq_round_q;
  logic [CorrBeats-1:0]  seq_beat_q;
  record_t               seq_record;
  logic                  seq_step;
  logic                  seq_last;
  logic                  seq_start;
  logic                  start_slot;
  logic [ FrmDataW-1:0]  corr_word;
  frame_t                seq_frame;
  logic                  out_valid_q;
  frame_t                out_q;

  // Output FIFO
  logic                  push;
  logic                  pop;
  frame_t                fifo_q      [FifoDepth];
  logic [  FifoPtrW-1:0] write_ptr_q;
  logic [  FifoPtrW-1:0] read_ptr_q;
  logic [FifoCountW-1:0] count_q;
  logic                  has_room;
  frame_t                head;

  // Fill the record slots
  // The header fields are written at the close, when the flags are final.
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < Bases; slot++) begin
      if (close_i[slot]) begin
        record_q[slot].status      <= status_i;
        record_q[slot].first_round <= first_round_i;
        record_q[slot].last_round  <= last_round_i;
        record_q[slot].debug       <= debug_i;
        record_q[slot].obs         <= obs_i;
      end
      for (int unsigned col = 0; col < Cols; col++) begin
        for (int unsigned round = 0; round < CommitRounds; round++) begin
          if (fault_write_i[slot][col][round]) begin
            fault_q[slot][round][col] <= fault_i[round];
          end
        end
      end
    end
  end

  // Track the slots
  // A slot is busy from its accept until the sequencer takes its last beat.
  // Records of the block close in accept order at least 16 cycles apart, and
  // each starts as it closes or as the one before it ends, so at most one waits.
  assign start_slot = pending_q[1];
  assign seq_start  = |pending_q && (!seq_valid_q || (seq_step && seq_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= '0;
      pending_q <= '0;
    end else if (run_i) begin
      busy_q    <= '0;
      pending_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < Bases; slot++) begin
        if (accept_i[slot]) begin
          busy_q[slot] <= 1'b1;
        end else if (seq_step && seq_last && seq_slot_q == slot[0]) begin
          busy_q[slot] <= 1'b0;
        end
        if (close_i[slot]) begin
          pending_q[slot] <= 1'b1;
        end else if (seq_start && start_slot == slot[0]) begin
          pending_q[slot] <= 1'b0;
        end
      end
    end
  end

  assign busy_o = busy_q;

  // Step through the record
  assign seq_record = record_q[seq_slot_q];
  assign seq_step = seq_valid_q && (!out_valid_q || has_room);
  assign seq_last = seq_round_q == seq_record.last_round &&
      (seq_kind_q == FrameCorrection ? seq_beat_q[CorrBeats-1] :
       seq_kind_q == FrameRound && !seq_record.debug);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_valid_q <= 1'b0;
      seq_slot_q  <= 1'b0;
      seq_kind_q  <= FrameStatus;
      seq_round_q <= '0;
      seq_beat_q  <= '0;
    end else if (run_i) begin
      seq_valid_q <= 1'b0;
      seq_kind_q  <= FrameStatus;
      seq_round_q <= '0;
      seq_beat_q  <= '0;
    end else if (seq_start) begin
      seq_valid_q <= 1'b1;
      seq_slot_q  <= start_slot;
      seq_kind_q  <= FrameStatus;
      seq_round_q <= '0;
      seq_beat_q  <= CorrBeats'(1);
    end else if (seq_step) begin
      if (seq_last) begin
        seq_valid_q <= 1'b0;
      end
      case (seq_kind_q)
        FrameStatus: begin
          seq_kind_q <= FrameRound;
        end
        FrameRound: begin
          if (seq_record.debug) begin
            seq_kind_q <= FrameCorrection;
          end else begin
            seq_round_q <= seq_round_q + 1'b1;
          end
        end
        default: begin
          seq_beat_q <= {seq_beat_q[CorrBeats-2:0], seq_beat_q[CorrBeats-1]};
          if (seq_beat_q[CorrBeats-1]) begin
            seq_kind_q  <= FrameRound;
            seq_round_q <= seq_round_q + 1'b1;
          end
        end
      endcase
    end
  end

  // Select the correction word with a one-hot AND-OR
  always_comb begin
    corr_word = '0;
    for (int unsigned slot = 0; slot < Bases; slot++) begin
      for (int unsigned round = 0; round < CommitRounds; round++) begin
        for (int unsigned beat = 0; beat < CorrBeats; beat++) begin
          logic [HalfW-1:0] word;
          if (beat % 2 == 0) begin
            word = HalfW'(fault_q[slot][round][beat/2][LowLanes-1:0]);
          end else begin
            word = HalfW'((2 * HalfW)'(fault_q[slot][round][beat/2]) >> HalfW);
          end
          if (seq_slot_q == slot[0] && seq_round_q == CommitW'(round) && seq_beat_q[beat]) begin
            corr_word = corr_word | word;
          end
        end
      end
    end
  end

  // Form the next beat
  always_comb begin
    seq_frame      = '0;
    seq_frame.last = seq_last;
    seq_frame.user = {seq_kind_q, seq_slot_q};
    case (seq_kind_q)
      FrameStatus: seq_frame.data = seq_record.status;
      FrameRound: begin
        seq_frame.data = {
          seq_record.first_round + RoundW'(seq_round_q), seq_record.obs[seq_round_q]
        };
      end
      default: seq_frame.data = corr_word;
    endcase
  end

  // Register the beat ahead of the FIFO
  // Room is counted without this cycle's pop, which keeps TREADY out of the
  // sequencer and the push.
  assign has_room = count_q < FifoCountW'(FifoDepth);
  assign push = out_valid_q & has_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (run_i) begin
      out_valid_q <= 1'b0;
    end else if (seq_step) begin
      out_valid_q <= 1'b1;
    end else if (push) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seq_step) begin
      out_q <= seq_frame;
    end
  end

  // Write and read the FIFO
  assign pop  = frm_tvalid_o & frm_tready_i;
  assign head = fifo_q[read_ptr_q];

  always_ff @(posedge clk_i) begin
    if (push) begin
      fifo_q[write_ptr_q] <= out_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (run_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + FifoCountW'(push) - FifoCountW'(pop);
    end
  end

  assign frm_tvalid_o = count_q != '0;
  assign frm_tdata_o  = head.data;
  assign frm_tuser_o  = head.user;
  assign frm_tlast_o  = head.last;

  assign idle_o = ~|busy_q & ~out_valid_q & (count_q == '0);

  // Frame stream rules
  `KAO_ASSERT_KNOWN(TreadyKnown, frm_tready_i)
  `KAO_ASSERT_KNOWN(TvalidKnown, frm_tvalid_o)
  `KAO_ASSERT(FrameKnown, frm_tvalid_o |-> !$isunknown({frm_tdata_o, frm_tuser_o, frm_tlast_o}))
  `KAO_ASSERT(TvalidHeld, frm_tvalid_o && !frm_tready_i && !run_i |=> frm_tvalid_o)
  `KAO_ASSERT(FrameStable, frm_tvalid_o && !frm_tready_i && !run_i |=> $stable
                           ({frm_tdata_o, frm_tuser_o, frm_tlast_o}))
  `KAO_ASSERT(FifoNoOverflow, push |-> count_q < FifoCountW'(FifoDepth))
  `KAO_ASSERT(FifoCountRange, count_q <= FifoCountW'(FifoDepth))

  // Record slots
  `KAO_ASSERT(AcceptFreeSlot, (accept_i & busy_q) == '0)
  `KAO_ASSERT(PendingSlotBusy, (pending_q & ~busy_q) == '0)
  `KAO_ASSERT(SequencedSlotBusy, seq_valid_q |-> busy_q[seq_slot_q])
  `KAO_ASSERT_NEVER(TwoRecordsWaiting, &pending_q)
  `KAO_ASSERT(CloseOnce, close_i[0] |-> !close_i[1])

endmodule
