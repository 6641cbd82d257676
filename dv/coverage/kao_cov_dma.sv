// Escalation ring cover points

`include "kao_assert.svh"

module kao_cov_dma
  import kao_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic record_start_i,
    input logic enabled_i,
    input logic slot_taken_i,
    input logic ring_full_i,
    input logic response_i,
    input logic response_okay_i,
    input logic record_bad_i,
    input logic corrected_i,
    input logic [EscQueueDepth-1:0] occupied_i,
    input logic [Blocks-1:0] ready_i
);

  // Offer a record to an enabled ring
  logic offered;
  assign offered = record_start_i && enabled_i;

  // Cover the record outcomes
  `KAO_COVER(RecordWritten, response_i && response_okay_i && !record_bad_i)
  `KAO_COVER(DropSlotTaken, offered && slot_taken_i)
  `KAO_COVER(DropRingFull, offered && !slot_taken_i && ring_full_i)
  `KAO_COVER(WriteError, response_i && !response_okay_i)
  `KAO_COVER(DropUncorrectable, response_i && response_okay_i && record_bad_i)
  `KAO_COVER(QueueCorrected, corrected_i)

  // Cover a queue holding a record of every context
  `KAO_COVER(QueueFull, &occupied_i)

  // Cover a record start by every block
  for (genvar block = 0; block < Blocks; block++) begin : g_block
    `KAO_COVER(BlockStarts, record_start_i && ready_i[block])
  end

endmodule

bind kao_dma_queue kao_cov_dma u_cov (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .record_start_i (record_start),
    .enabled_i      (esc_size_i != '0),
    .slot_taken_i   (occupied_q[beat_ctx]),
    .ring_full_i    (ring_full),
    .response_i     (response),
    .response_okay_i(response_okay),
    .record_bad_i   (send_bad_q),
    .corrected_i    (ecc_o.corrected != '0),
    .occupied_i     (occupied_q),
    .ready_i        (esc_ready_o)
);
