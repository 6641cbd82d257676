// Escalation queue at the top level

`ifndef KAO_GATE

`define KAO_TB_ESC_QUEUE u_dut.u_dma.u_queue.u_store

// Bits of a queue word that hold detectors, one SECDED segment
localparam int unsigned EscQueueSegmentW = 64;

// Round of the record flipped by the ECC tests. The writer may fetch the first rounds ahead
// of WREADY, so a later round is taken to be sure the flip is read.
localparam int unsigned EscFlipRound = 5;

int esc_flip_addr = -1;
int esc_flip_key = -1;

// Find the nth escalated window of block 0 in commit order
function automatic kao_tb_window escalated_window(int unsigned nth);
  int unsigned seen = 0;
  foreach (sb.order[position]) begin
    if (sb.order[position].beats[0][31]) begin
      if (seen == nth) return sb.order[position];
      seen++;
    end
  end
  return null;
endfunction

// Wait for the nth escalated window of the run, or give up after the wait
task automatic wait_escalated(int unsigned count, longint unsigned limit, output bit found);
  longint unsigned start = cycle;
  found = 0;
  while (cycle < start + limit) begin
    @(negedge clk_i);
    if (sb.count_escalated >= count) begin
      found = 1;
      return;
    end
  end
endtask

// Flip one or two detector bits of the first record while the host holds its writes. The
// queue takes its first record after reset into entry 0, and this record is the first of the
// test, so its round q sits at word q.
task automatic flip_first_record(bit uncorrectable);
  kao_tb_window window;
  bit found;
  int unsigned first_bit = rng.below(EscQueueSegmentW);
  int unsigned second_bit;
  wait_running();
  u_mem.write_hold = 1;
  wait_escalated(1, 200000, found);
  if (!found) begin
    u_mem.write_hold = 0;
    tb_error("no window escalated while the host held its writes");
    return;
  end

  // Give the record time to enter the queue
  wait_cycles(400);
  window = escalated_window(0);
  esc_flip_addr = EscFlipRound;
  esc_flip_key = {2'(0), window.basis[0], window.index[13:0]};
  if (uncorrectable) esc_unpublished[esc_flip_key] = 1;

  @(negedge clk_i);
  `KAO_TB_ESC_QUEUE.flip_bit(esc_flip_addr, first_bit);
  if (uncorrectable) begin
    do second_bit = rng.below(EscQueueSegmentW); while (second_bit == first_bit);
    `KAO_TB_ESC_QUEUE.flip_bit(esc_flip_addr, second_bit);
  end
  tb_note($sformatf("queue word %0d of basis %0d window %0d flipped at %0d bit%s", esc_flip_addr,
                    window.basis, window.index, uncorrectable ? 2 : 1, uncorrectable ? "s" : ""));

  // Release the host a little later
  wait_cycles(50);
  u_mem.write_hold = 0;
endtask

// The broken or corrected record in the ring, and the write after it
task automatic check_flipped_record(bit uncorrectable);
  int found = -1;
  int unsigned ignored;
  ring_mark(ignored);
  foreach (ring_records[position]) begin
    if (ring_records[position].key() == esc_flip_key && !ring_records[position].ignored) begin
      found = position;
      break;
    end
  end
  if (found < 0) begin
    tb_error($sformatf("the flipped record (key 0x%0h) was never written", esc_flip_key));
    return;
  end
  if (ring_records[found].published == uncorrectable) begin
    tb_error($sformatf("the flipped record is %0s, expected %0s",
                       ring_records[found].published ? "published" : "not published",
                       uncorrectable ? "not published" : "published"));
  end

  // Check the slot is taken again by the next record
  if (uncorrectable) begin
    int next = -1;
    for (int position = found + 1; position < ring_records.size(); position++) begin
      if (!ring_records[position].ignored) begin
        next = position;
        break;
      end
    end
    if (next < 0) tb_error("no record followed the broken one");
    else if (ring_records[next].addr != ring_records[found].addr) begin
      tb_error($sformatf("the record after the broken one went to 0x%08h, not to its slot 0x%08h",
                         ring_records[next].addr, ring_records[found].addr));
    end
  end
  tb_note($sformatf("flipped record written at 0x%08h, %0s", ring_records[found].addr,
                    ring_records[found].published ? "published" : "not published"));
endtask

// Corrected and uncorrectable errors in a queued round
task automatic test_esc_queue_ecc(bit uncorrectable);
  kao_tb_case tcase = open_case("bb72_x");
  if (tcase == null) return;
  esc_unpublished.delete();
  cfg_deadline  = 1;
  cfg_ring_size = 64;
  u_source.pace = 300;
  fork
    flip_first_record(uncorrectable);
  join_none
  run_case(tcase);
  if (esc_flip_addr < 0) return;
  check_flipped_record(uncorrectable);
  if (uncorrectable && counters[CntEscDrops] == 0) begin
    tb_error("the broken record was not counted as a drop");
  end
  check_store_report(!uncorrectable, uncorrectable, StoreEscQueue, esc_flip_addr, 0);
endtask

// Fill the queue behind a held host, then release it to a host that answers late, with an
// error response while most of the queue is in flight
task automatic test_esc_queue_fill();
  kao_tb_case tcase = open_case("bb72_120", 1);
  bit found;
  int unsigned written;
  int unsigned failed;
  int unsigned ignored;
  int unsigned escalated_at_release;
  logic [ApbDataW-1:0] status;
  if (tcase == null) return;
  cfg_deadline  = 1;
  cfg_ring_size = 64;
  u_source.pace = 300;
  u_mem.write_error[1] = 2'b10;
  fork
    begin
      wait_running();
      u_mem.write_hold = 1;
      wait_escalated(EscQueueDepth + 2, 400000, found);
      if (!found) tb_error($sformatf("fewer than %0d windows escalated", EscQueueDepth + 2));
      wait_cycles(400);
      escalated_at_release = sb.count_escalated;
      u_mem.latency_min = 500;
      u_mem.latency_max = 900;
      u_mem.ready_percent = 100;
      u_mem.valid_percent = 100;
      u_mem.write_hold = 0;
      tb_note($sformatf("host released after %0d escalated windows", escalated_at_release));
    end
  join_none
  run_case(tcase);

  // Check the queue was full and the error found writes in flight
  if (counters[CntEscDrops] == 0) tb_error("no record dropped while the queue was held");
  check_ring(cfg_ring_base, cfg_ring_size, written, failed, ignored);
  if (ignored < 2) tb_error($sformatf("%0d writes in flight at the error response", ignored));
  apb_read(RegStatus, status);
  if (!status[7]) tb_error($sformatf("STATUS 0x%08h, expected DMA_ERR", status));
  tb_note($sformatf("queue filled: %0d drops, %0d writes ignored after the error",
                    counters[CntEscDrops], ignored));
  u_mem.write_error.delete();
endtask

`endif
