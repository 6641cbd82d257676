// Escalation ring cover points

`include "kao_assert.svh"

module kao_cov_dma
  import kao_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic record_start_i,
    input logic enabled_i,
    input logic queue_full_i,
    input logic ring_full_i,
    input logic response_i,
    input logic response_okay_i,
    input logic ignored_i,
    input logic [5:0] outstanding_i,
    input logic record_bad_i,
    input logic corrected_i,
    input logic [Blocks-1:0] ready_i
);

  // Offer a record to an enabled ring
  logic offered;
  assign offered = record_start_i && enabled_i;

  // Cover the record outcomes
  `KAO_COVER(RecordWritten, response_i && response_okay_i && !record_bad_i)
  `KAO_COVER(DropQueueFull, offered && queue_full_i)
  `KAO_COVER(DropRingFull, offered && !queue_full_i && ring_full_i)
  `KAO_COVER(WriteError, response_i && !response_okay_i)
  `KAO_COVER(WriteErrorInGroup, response_i && !response_okay_i && outstanding_i > 6'd1)
  `KAO_COVER(ResponseIgnored, ignored_i)
  `KAO_COVER(DropUncorrectable, response_i && response_okay_i && record_bad_i)
  `KAO_COVER(QueueCorrected, corrected_i)

  // Cover a full queue and several writes in flight
  `KAO_COVER(QueueFull, queue_full_i)
  `KAO_COVER(WritesPipelined, outstanding_i >= 6'd2)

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
    .queue_full_i   (queue_full),
    .ring_full_i    (ring_full),
    .response_i     (head_response),
    .response_okay_i(response_okay),
    .ignored_i      (response && rewind_q),
    .outstanding_i  (6'(outstanding_q)),
    .record_bad_i   (head_bad),
    .corrected_i    (ecc_o.corrected != '0),
    .ready_i        (esc_ready_o)
);
