// Store protection at the top level

`ifndef KAO_GATE

// Stores reached by path, in block 0 and the shared units
`define KAO_TB_STORE_FIFO u_dut.g_block[0].u_ingress.u_fifo
`define KAO_TB_STORE_PRIOR u_dut.u_relay.u_prior
`define KAO_TB_STORE_STRENGTH u_dut.u_relay.u_strength
`define KAO_TB_STORE_OBS u_dut.u_commit.u_obs_table
// Both solution stores of a context share one RAM, store 1 in the upper 16 words.
`define KAO_TB_STORE_SOLUTION(ctx) u_dut.u_relay.g_context[ctx].u_store
`define KAO_TB_STORE_SOLUTION_WORD(store, col) (16 * (store) + (col))
`define KAO_TB_STORE_POST(bank) u_dut.u_post.g_bank[bank].u_bank
`define KAO_TB_STORE_MSG u_dut.u_msg.u_store
`define KAO_TB_STORE_LINE_POST u_dut.u_post.u_line_post
`define KAO_TB_STORE_LINE_MSG u_dut.u_post.u_line_msg
`define KAO_TB_STORE_BEAT u_dut.u_sched.beat_o

localparam int unsigned LinePostDataW = Slots * PostWordW;
localparam int unsigned LineMsgDataW = $bits(kao_post_pkg::edge_line_t);

// Registers of the store checks
localparam logic [ApbAddrW-1:0] RegCntEccCorr = 12'h0C4;
localparam logic [ApbAddrW-1:0] RegCntEccUncorr = 12'h0C8;
localparam logic [ApbAddrW-1:0] RegEccLog = 12'h050;
localparam int unsigned EccLogValid = 0;
localparam int unsigned EccLogKind = 1;
localparam int unsigned EccLogStoreLsb = 4;
localparam int unsigned EccLogAddrLsb = 16;
localparam logic [ApbDataW-1:0] EccLogClear = 32'h1;
localparam int unsigned IrqEccCorr = 9;
localparam int unsigned IrqStoreErr = 10;
localparam int unsigned InjectWait = 400000;
localparam int unsigned FifoTwiceLane = 3;

// Log the syndrome beats taken and the RAM writes in order
typedef struct {
  longint unsigned cycle;
  int unsigned round;
  bit basis;
} tb_taken_t;

typedef struct {
  longint unsigned cycle;
  int unsigned addr;
} tb_write_t;

tb_taken_t taken_log[$];
tb_write_t fifo_writes[$];
tb_write_t prior_writes[$];
tb_write_t strength_writes[$];
tb_write_t obs_writes[$];

always @(posedge clk_i) begin
  if (!rst_ni) begin
    taken_log.delete();
    fifo_writes.delete();
    prior_writes.delete();
    strength_writes.delete();
    obs_writes.delete();
  end else begin
    if (syn_tvalid_i && syn_tready_o) begin
      tb_taken_t taken;
      taken.cycle = cycle;
      taken.round = syn_tuser_i[RoundW-1:0];
      taken.basis = syn_tuser_i[RoundW];
      taken_log.push_back(taken);
    end
    if (`KAO_TB_STORE_FIFO.req_i && `KAO_TB_STORE_FIFO.we_i) begin
      fifo_writes.push_back('{cycle, int'(`KAO_TB_STORE_FIFO.addr_i)});
    end
    if (`KAO_TB_STORE_PRIOR.req_i && `KAO_TB_STORE_PRIOR.we_i) begin
      prior_writes.push_back('{cycle, int'(`KAO_TB_STORE_PRIOR.addr_i)});
    end
    if (`KAO_TB_STORE_STRENGTH.req_i && `KAO_TB_STORE_STRENGTH.we_i) begin
      strength_writes.push_back('{cycle, int'(`KAO_TB_STORE_STRENGTH.addr_i)});
    end
    if (`KAO_TB_STORE_OBS.req_i && `KAO_TB_STORE_OBS.we_i) begin
      obs_writes.push_back('{cycle, int'(`KAO_TB_STORE_OBS.addr_i)});
    end
  end
end

// Log the solution-store reads, which only the commit read makes
typedef struct {
  longint unsigned cycle;
  int unsigned ctx;
  int unsigned store;
  int unsigned addr;
} tb_store_read_t;

tb_store_read_t solution_reads[$];

always @(posedge clk_i) begin
  if (!rst_ni) begin
    solution_reads.delete();
  end else begin
    if (`KAO_TB_STORE_SOLUTION(0).req_i && !`KAO_TB_STORE_SOLUTION(0).we_i) begin
      solution_reads.push_back('{cycle, 0, int'(`KAO_TB_STORE_SOLUTION(0).addr_i) / 16,
                               int'(`KAO_TB_STORE_SOLUTION(0).addr_i) % 16});
    end
    if (`KAO_TB_STORE_SOLUTION(1).req_i && !`KAO_TB_STORE_SOLUTION(1).we_i) begin
      solution_reads.push_back('{cycle, 1, int'(`KAO_TB_STORE_SOLUTION(1).addr_i) / 16,
                               int'(`KAO_TB_STORE_SOLUTION(1).addr_i) % 16});
    end
  end
end

// Bit positions of one word to flip
typedef int unsigned tb_bits_t[$];

function automatic tb_bits_t flip_bits(int unsigned first, int second = -1);
  tb_bits_t bits = '{first};
  if (second >= 0) bits.push_back(second);
  return bits;
endfunction

// Turn the bit positions of a FIFO word into the detectors they hold
function automatic logic [DetW-1:0] detector_mask(tb_bits_t bits);
  logic [DetW-1:0] mask = '0;
  foreach (bits[position]) mask[bits[position]] = 1'b1;
  return mask;
endfunction

// Flip requests, served by one process so that each backdoor is expanded once
// The ram field selects the solution store (2 * context + store) or the posterior bank. The
// flip takes effect in the time step of the request, because the caller waits for it.
store_e flip_request_store;
int unsigned flip_request_ram;
int unsigned flip_request_addr;
tb_bits_t flip_request_bits;
bit flip_requested = 0;

initial begin
  forever begin
    wait (flip_requested);
    foreach (flip_request_bits[position]) begin
      int unsigned addr;
      int unsigned index;

      // Assign in every pass, because an initializer runs once in a static process
      addr  = flip_request_addr;
      index = flip_request_bits[position];
      case (flip_request_store)
        StoreFifo: `KAO_TB_STORE_FIFO.flip_bit(addr, index);
        StorePrior: `KAO_TB_STORE_PRIOR.flip_bit(addr, index);
        StoreStrength: `KAO_TB_STORE_STRENGTH.flip_bit(addr, index);
        StoreObs: `KAO_TB_STORE_OBS.flip_bit(addr, index);
        StoreBest: begin
          case (flip_request_ram)
            0: `KAO_TB_STORE_SOLUTION(0).flip_bit(`KAO_TB_STORE_SOLUTION_WORD(0, addr), index);
            1: `KAO_TB_STORE_SOLUTION(0).flip_bit(`KAO_TB_STORE_SOLUTION_WORD(1, addr), index);
            2: `KAO_TB_STORE_SOLUTION(1).flip_bit(`KAO_TB_STORE_SOLUTION_WORD(0, addr), index);
            default: `KAO_TB_STORE_SOLUTION(1).flip_bit(`KAO_TB_STORE_SOLUTION_WORD(1, addr), index);
          endcase
        end
        StorePost: begin
          case (flip_request_ram)
            0: `KAO_TB_STORE_POST(0).flip_bit(addr, index);
            1: `KAO_TB_STORE_POST(1).flip_bit(addr, index);
            2: `KAO_TB_STORE_POST(2).flip_bit(addr, index);
            3: `KAO_TB_STORE_POST(3).flip_bit(addr, index);
            4: `KAO_TB_STORE_POST(4).flip_bit(addr, index);
            5: `KAO_TB_STORE_POST(5).flip_bit(addr, index);
            6: `KAO_TB_STORE_POST(6).flip_bit(addr, index);
            default: `KAO_TB_STORE_POST(7).flip_bit(addr, index);
          endcase
        end
        StoreMsg: `KAO_TB_STORE_MSG.flip_bit(addr, index);
        StoreLinePost: `KAO_TB_STORE_LINE_POST.flip_bit(addr, index);
        StoreLineMsg: `KAO_TB_STORE_LINE_MSG.flip_bit(addr, index);
        default: tb_error($sformatf("no backdoor for store %0d", flip_request_store));
      endcase
    end
    flip_requested = 0;
  end
end

// Flip bits of a stored word through the backdoor of its RAM
task automatic flip_word(store_e store, int unsigned ram, int unsigned addr, tb_bits_t bits);
  realtime requested = $realtime;
  flip_request_store = store;
  flip_request_ram = ram;
  flip_request_addr = addr;
  flip_request_bits = bits;
  flip_requested = 1;
  wait (!flip_requested);
  if ($realtime != requested) tb_error("a flip took effect after the time step of its request");
endtask

// Flip the words that a commit reads, a mask word or both solution words of a column
task automatic flip_commit_words(store_e store, int unsigned ctx, int unsigned best,
                                 int unsigned col, int addr, tb_bits_t bits,
                                 tb_bits_t candidate_bits);
  if (store == StoreObs) begin
    flip_word(StoreObs, 0, addr, bits);
  end else begin
    flip_word(StoreBest, 2 * ctx + best, col, bits);
    flip_word(StoreBest, 2 * ctx + 1 - best, col, candidate_bits);
  end
endtask

// Flip column words over the commit read of window k of a context, and nothing else. The
// solution-store read of column 0 starts that read and the read of the column ends it, and the
// mask words are read in the same 12 cycles. The solution store that is not read is the
// candidate, which no read reaches.
task automatic flip_over_commit(store_e store, int unsigned ctx, int unsigned k, int unsigned col,
                                tb_bits_t bits, tb_bits_t candidate_bits,
                                output int flipped_addr);
  longint unsigned start = cycle;
  int unsigned windows_seen = 0;
  int unsigned cursor = 0;
  int best = -1;
  flipped_addr = -1;
  while (best < 0 && cycle < start + InjectWait) begin
    @(negedge clk_i);
    while (cursor < solution_reads.size()) begin
      if (solution_reads[cursor].ctx == ctx && solution_reads[cursor].addr == 0) begin
        if (windows_seen == k) best = solution_reads[cursor].store;
        windows_seen++;
      end
      cursor++;
    end
  end
  if (best < 0) begin
    tb_error($sformatf("no commit read of window %0d of context %0d", k, ctx));
    return;
  end
  if (store == StoreObs) begin
    flipped_addr = table_addr(StoreObs, ctx, 0, col);
    if (flipped_addr < 0) return;
  end else begin
    flipped_addr = 32 * ctx + 16 * best + col;
  end
  flip_commit_words(store, ctx, best, col, flipped_addr, bits, candidate_bits);
  tb_note($sformatf("store %0d column %0d of context %0d flipped over the commit read of window %0d",
                    store, col, ctx, k));

  // Restore once the column has been read
  while (cycle < start + InjectWait) begin
    @(negedge clk_i);
    if (solution_reads[solution_reads.size()-1].addr == col) break;
  end
  repeat (3) @(negedge clk_i);
  flip_commit_words(store, ctx, best, col, flipped_addr, bits, candidate_bits);
endtask

// Wait for the first syndrome beat, after which the scoreboard holds the run
task automatic wait_running();
  while (taken_log.size() == 0) @(posedge clk_i);
endtask

// Flip a store word at the falling edge, clear of the RAM's accesses
task automatic flip_store(store_e store, int unsigned addr, tb_bits_t bits);
  @(negedge clk_i);
  flip_word(store, 0, addr, bits);
  tb_note($sformatf("flipped store %0d word 0x%03h at bits %p", store, addr, bits));
endtask

// Find a table line's address from its place among the LOAD writes
function automatic int table_addr(store_e store, int unsigned basis, int unsigned set,
                                  int unsigned col);
  int unsigned position;
  case (store)
    StorePrior: begin
      position = basis * Cols + col;
      if (position < prior_writes.size()) return prior_writes[position].addr;
    end
    StoreStrength: begin
      position = (basis * StrengthSets + set) * Cols + col;
      if (position < strength_writes.size()) return strength_writes[position].addr;
    end
    StoreObs: begin
      position = basis * Cols + col;
      if (position < obs_writes.size()) return obs_writes[position].addr;
    end
    default: ;
  endcase
  tb_error($sformatf("store %0d: no LOAD write for basis %0d set %0d column %0d", store, basis,
                     set, col));
  return -1;
endfunction

// Wait for the beat of a round and basis, then for the FIFO write that stores it
task automatic wait_fifo_write(int unsigned round, bit basis, output int addr);
  longint unsigned start = cycle;
  longint unsigned taken_cycle = 0;
  addr = -1;
  while (taken_cycle == 0 && cycle < start + InjectWait) begin
    @(posedge clk_i);
    foreach (taken_log[index]) begin
      if (taken_log[index].round == round && taken_log[index].basis == basis) begin
        taken_cycle = taken_log[index].cycle;
      end
    end
  end
  while (addr < 0 && cycle < start + InjectWait) begin
    foreach (fifo_writes[index]) begin
      if (addr < 0 && taken_cycle != 0 && fifo_writes[index].cycle >= taken_cycle) begin
        addr = fifo_writes[index].addr;
      end
    end
    if (addr < 0) @(posedge clk_i);
  end
  if (addr < 0) tb_error($sformatf("no FIFO write seen for round %0d basis %0d", round, basis));
endtask

// Match the first beat of a pass, seen at the falling edge in stage 0
function automatic bit pass_first(int unsigned ctx, beat_kind_e kind, bit restart);
  return `KAO_TB_STORE_BEAT.valid && `KAO_TB_STORE_BEAT.ctx == ctx[0] &&
      `KAO_TB_STORE_BEAT.kind == kind && `KAO_TB_STORE_BEAT.first &&
      (kind != BeatInject || `KAO_TB_STORE_BEAT.restart == restart);
endfunction

task automatic wait_pass(int unsigned ctx, beat_kind_e kind, bit restart, output bit found);
  longint unsigned start = cycle;
  found = 0;
  while (!found && cycle < start + InjectWait) begin
    @(negedge clk_i);
    found = pass_first(ctx, kind, restart);
  end
  if (!found) tb_error($sformatf("no pass of kind %0d for context %0d", kind, ctx));
endtask

// Collect the columns of a pass in issue order, from its first beat on
task automatic follow_pass(int unsigned ctx, beat_kind_e kind, output int unsigned columns[$],
                           output int unsigned set);
  columns.delete();
  set = `KAO_TB_STORE_BEAT.set;
  columns.push_back(`KAO_TB_STORE_BEAT.col);
  while (columns.size() < Cols) begin
    @(negedge clk_i);
    if (`KAO_TB_STORE_BEAT.valid && `KAO_TB_STORE_BEAT.ctx == ctx[0] &&
        `KAO_TB_STORE_BEAT.kind == kind) begin
      columns.push_back(`KAO_TB_STORE_BEAT.col);
    end
  end
endtask

// Flip a table word over one injection pass, then restore it. By default the word of the pass's
// last column is taken, so a read one beat ahead still falls inside the pass. With used_column
// the last used column of the order is taken instead and the flip lands one cycle into the pass,
// so that column must not be among the first two of the order.
task automatic flip_over_injection(store_e store, int unsigned ctx, bit restart, int unsigned skip,
                                   tb_bits_t bits, bit used_column, output int flipped_addr,
                                   output int col);
  int unsigned order[$];
  int unsigned columns[$];
  int unsigned set;
  int unsigned pass_set;
  int position = Cols - 1;
  bit found;
  flipped_addr = -1;
  col = -1;

  // Learn the injection order and pick the column
  wait_pass(ctx, BeatInject, 0, found);
  if (!found) return;
  follow_pass(ctx, BeatInject, order, set);
  if (used_column) begin
    position = -1;
    foreach (order[index]) begin
      if (column_used(model, ctx, order[index])) position = index;
    end
    if (position < 2) begin
      tb_error($sformatf("context %0d: no used column after the second beat of the injection order",
                         ctx));
      return;
    end
  end
  col = order[position];
  repeat (skip) begin
    wait_pass(ctx, BeatInject, restart, found);
    if (!found) return;
    @(negedge clk_i);
  end

  // Flip the word over the pass
  wait_pass(ctx, BeatInject, restart, found);
  if (!found) return;
  set = `KAO_TB_STORE_BEAT.set;
  flipped_addr = table_addr(store, ctx, set, col);
  if (flipped_addr < 0) return;
  if (store != StorePrior && store != StoreStrength) begin
    tb_error($sformatf("store %0d is not read by injection", store));
    return;
  end
  fork
    follow_pass(ctx, BeatInject, columns, pass_set);
    begin
      if (used_column) @(negedge clk_i);
      flip_word(store, 0, flipped_addr, bits);
    end
  join
  tb_note($sformatf(
          "store %0d word 0x%03h (column %0d, beat %0d, set %0d) flipped over an injection pass of context %0d",
          store,
          flipped_addr,
          col,
          position,
          set,
          ctx
          ));
  if (columns != order) tb_error("the injection order changed between two passes");

  // Restore after the pass
  repeat (used_column ? 9 : 8) @(negedge clk_i);
  flip_word(store, 0, flipped_addr, bits);
endtask

// Check that no window up to last was skipped, as the injections timed from leg-0 passes assume
function automatic void expect_decoded(int unsigned basis, int unsigned last);
  for (int unsigned k = 0; k <= last && k < sb.windows[basis].size(); k++) begin
    if (sb.windows[basis][k].beats[0][29]) begin
      tb_error($sformatf("basis %0d window %0d was skipped, so the injection missed its window",
                         basis, k));
    end
  end
endfunction

// Check the store counters, the error log and the interrupts after the drain
task automatic check_store_report(int unsigned corrected, int unsigned uncorrectable,
                                  store_e store, int addr, int unsigned flagged,
                                  bit at_least = 0);
  logic [ApbDataW-1:0] value;
  logic [ApbDataW-1:0] count_corrected;
  logic [ApbDataW-1:0] count_uncorrectable;
  bit want_log = corrected + uncorrectable > 0;
  apb_read(RegCntEccCorr, count_corrected);
  apb_read(RegCntEccUncorr, count_uncorrectable);
  if (count_corrected != corrected) begin
    tb_error($sformatf("CNT_ECC_CORR %0d, expected %0d", count_corrected, corrected));
  end
  if (at_least ? count_uncorrectable < uncorrectable : count_uncorrectable != uncorrectable) begin
    tb_error($sformatf("CNT_ECC_UNCORR %0d, expected %0s%0d", count_uncorrectable,
                       at_least ? "at least " : "", uncorrectable));
  end
  if (sb.count_store_err != flagged) begin
    tb_error($sformatf("%0d windows flagged STORE_ERR, expected %0d", sb.count_store_err, flagged));
  end

  // Check the error log and its clear
  apb_read(RegEccLog, value);
  if (value[EccLogValid] != want_log ||
      (want_log && (value[EccLogKind] != (uncorrectable > 0) ||
                    value[EccLogStoreLsb+:4] != store ||
                    value[EccLogAddrLsb+:EccAddrW] != addr[EccAddrW-1:0]))) begin
    tb_error($sformatf(
             "error log 0x%08h, expected %0s of store %0d at 0x%03h",
             value,
             want_log ? (uncorrectable > 0 ? "an uncorrectable error" : "a corrected error")
                      : "nothing",
             store,
             addr
             ));
  end
  apb_write(RegEccLog, EccLogClear);
  apb_read(RegEccLog, value);
  if (value[EccLogValid]) tb_error($sformatf("error log 0x%08h after its clear", value));

  // Check the interrupt bits, their enables and the level output
  apb_write(RegIrqEnable, 32'h0);
  apb_read(RegIrqStatus, value);
  if (value[IrqEccCorr] != (corrected > 0) || value[IrqStoreErr] != (uncorrectable > 0)) begin
    tb_error($sformatf(
             "IRQ_STATUS 0x%08h: ECC_CORR %0b STORE_ERR %0b, expected %0b and %0b",
             value,
             value[IrqEccCorr],
             value[IrqStoreErr],
             corrected > 0,
             uncorrectable > 0
             ));
  end
  apb_write(RegIrqStatus, '1);
  for (int position = 0; position < 2; position++) begin
    int unsigned irq_bit = (position == 0) ? IrqEccCorr : IrqStoreErr;
    apb_write(RegIrqTest, 32'h1 << irq_bit);
    wait_cycles(2);
    if (irq_o) tb_error($sformatf("irq_o high with IRQ bit %0d set and not enabled", irq_bit));
    apb_write(RegIrqEnable, 32'h1 << irq_bit);
    wait_cycles(2);
    if (!irq_o) tb_error($sformatf("irq_o low with IRQ bit %0d set and enabled", irq_bit));
    apb_write(RegIrqStatus, 32'h1 << irq_bit);
    wait_cycles(2);
    if (irq_o) tb_error($sformatf("irq_o high after IRQ bit %0d was cleared", irq_bit));
    apb_write(RegIrqEnable, 32'h0);
  end
  tb_note($sformatf(
          "store checks: %0d corrected, %0d uncorrectable, %0d windows flagged",
          count_corrected,
          count_uncorrectable,
          sb.count_store_err
          ));
endtask

// Decode a case in a model of its own before the run, to choose a word that the run uses
function automatic kao_model preview_case(kao_tb_case tcase);
  kao_model preview;
  int unsigned index;
  if (tcase == null) return null;
  preview = new();
  if (preview.load_image(tcase.image, index) != 0) begin
    tb_error($sformatf("preview: the image is rejected at word %0d", index));
    return null;
  end
  preview.start_run();
  foreach (tcase.lines[n]) begin
    preview.push_beat(tcase.lines[n].data, 16'(tcase.lines[n].round), tcase.lines[n].basis,
                      tcase.lines[n].final_flag, tcase.lines[n].last_flag);
  end
  preview.stop();

  // Predict every window without cuts
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    for (int unsigned k = 0; k < preview.window_count(basis[0]); k++) begin
      logic [31:0] beats[$];
      string why;
      if (!preview.predict_window(basis[0], k, '0, 0, beats, why)) begin
        tb_error($sformatf("preview: basis %0d window %0d: %s", basis, k, why));
        return null;
      end
    end
  end
  return preview;
endfunction

// Check that a block column has a base entry, so its lanes take part in decoding
function automatic bit column_used(kao_model source, int unsigned basis, int unsigned col);
  foreach (source.cfg[basis].entries[n]) begin
    if (source.cfg[basis].entries[n].j == col) return 1;
  end
  return 0;
endfunction

// Find a committed decision bit of 1 in a used column, from the highest column down
function automatic bit committed_one(kao_model source, int unsigned basis, int unsigned k,
                                     int unsigned lowest_col, int unsigned highest_col,
                                     output int unsigned q, output int unsigned col,
                                     output int unsigned lane);
  kao_window_state state;
  q = 0;
  col = 0;
  lane = 0;
  if (source == null || k >= source.windows[basis].size()) return 0;
  state = source.windows[basis][k];
  if (state.status[29]) return 0;
  for (int j = int'(highest_col); j >= int'(lowest_col); j--) begin
    if (!column_used(source, basis, j)) continue;
    for (int round = 0; round < CommitRounds && round < state.held; round++) begin
      for (int c = 0; c < source.cfg[basis].z; c++) begin
        if (state.hard[round][j][c]) begin
          q = round;
          col = j;
          lane = c;
          return 1;
        end
      end
    end
  end
  return 0;
endfunction

// Check that toggling committed bits of a column changes the residual that the window forwards.
// The forward folds the committed rounds into one, so two entries of a column with the same shift
// and offsets 0 and 1 cancel, as column 2 of bb72_x does.
function automatic bit forward_changes(kao_model source, int unsigned basis, int unsigned col,
                                       int unsigned lanes[$]);
  logic [Lanes-1:0] toggled[Rows] = '{default: '0};
  foreach (source.cfg[basis].entries[n]) begin
    if (source.cfg[basis].entries[n].j != col) continue;
    foreach (lanes[index]) begin
      for (int c = 0; c < source.cfg[basis].z; c++) begin
        if (source.cfg[basis].pi(c, source.cfg[basis].entries[n].a,
                                 source.cfg[basis].entries[n].b) == int'(lanes[index])) begin
          toggled[source.cfg[basis].entries[n].row][c] ^= 1'b1;
        end
      end
    end
  end
  foreach (toggled[row]) if (toggled[row] != '0) return 1;
  return 0;
endfunction

// Require a non-zero residual from window k into window k + 1, so that the match of window k + 1
// shows the forward was applied
function automatic void expect_forward(int unsigned basis, int unsigned k);
  logic [Lanes-1:0] residual = '0;
  if (sb.windows[basis].size() <= k + 1 || model.windows[basis].size() <= k + 1) begin
    tb_error($sformatf("basis %0d: window %0d never left, so the forward of window %0d is unchecked",
                       basis, k + 1, k));
    return;
  end
  for (int row = 0; row < Rows; row++) residual |= model.forwarded_residual(basis[0], k + 1, row);
  if (residual == '0) begin
    tb_error($sformatf("basis %0d window %0d forwards a zero residual, so a lost forward would pass",
                       basis, k));
  end else begin
    tb_note($sformatf("basis %0d window %0d forwards a non-zero residual into window %0d", basis,
                      k, k + 1));
  end
endfunction

// Require the round beats of a flagged window to carry the frames of the masks as read, wherever
// the window commits a 1 under the flipped mask
function automatic void check_frames_as_read(int unsigned basis, int unsigned k, int unsigned col,
                                             int unsigned lane);
  int unsigned checked = 0;
  if (sb.windows[basis].size() <= k || model.windows[basis].size() <= k) begin
    tb_error($sformatf("basis %0d window %0d never left", basis, k));
    return;
  end
  for (int unsigned q = 0; q < CommitRounds; q++) begin
    int unsigned position = 1 + q * (1 + CorrectionBeats);
    logic [ObsW-1:0] clean;
    logic [ObsW-1:0] as_read;
    if (position >= sb.windows[basis][k].beats.size()) break;
    if (!model.windows[basis][k].hard[q][col][lane]) continue;
    clean = model.frame_of(basis[0], model.windows[basis][k].hard[q], 0);
    as_read = model.frame_of(basis[0], model.windows[basis][k].hard[q], 1);
    checked++;
    if (clean == as_read || sb.windows[basis][k].beats[position][15:0] != as_read) begin
      tb_error($sformatf("basis %0d window %0d round %0d: frame 0x%04h, masks as read give 0x%04h and as loaded 0x%04h",
                         basis, k, q, sb.windows[basis][k].beats[position][15:0], as_read, clean));
    end
  end
  if (checked == 0) begin
    tb_error($sformatf("basis %0d window %0d commits no 1 in column %0d lane %0d", basis, k, col,
                       lane));
  end
  tb_note($sformatf("basis %0d window %0d: %0d round frames carry the masks as read", basis, k,
                    checked));
endfunction

// Store error tests
// Every test runs bb72_x with one injection alongside, except store_err_obs and
// store_err_obs_ring_off, which run full_size because bb72_x commits no fault in column 11. The
// names that begin with ecc_ run in the operating mode and expect a corrected error. The others
// run in debug mode and expect a detected error, which flags the windows that read it.

// Choices made before the run and results of the injection, kept for the checks after the run
int store_addr;
int store_window = -1;
int store_col = -1;
int store_lane = -1;
int unsigned store_round;
int unsigned store_basis;
tb_bits_t store_bits;
int unsigned post_cols[$];
int unsigned post_lanes[$];
int unsigned post_bank;
int unsigned post_reads = 1;
int msg_window = -1;
int unsigned msg_layer;
int unsigned msg_iteration;
int unsigned prior_passes;
int msg_choice_windows[$];
int unsigned msg_choice_iterations[$];
kao_tb_case store_case;
int line_windows[Bases];
bit line_addresses[int];

function automatic bit store_error_detected(string name);
  return name.substr(0, 2) != "ecc";
endfunction

function automatic store_e line_store_of(string name);
  return name == "store_err_line_post" ? StoreLinePost : StoreLineMsg;
endfunction

function automatic string store_case_of(string name);
  return name == "store_err_obs" || name == "store_err_obs_ring_off" ? "full_size" : "bb72_x";
endfunction

// Choose the window, column and lane of a test from a preview of its case
function automatic bit choose_store_error(string name, kao_tb_case tcase);
  kao_model preview;
  int unsigned q;
  int unsigned col;
  int unsigned lane;
  store_window = -1;
  store_basis = 0;
  store_col = Cols - 1;
  store_lane = 2;
  case (name)
    "ecc_obs", "ecc_solution", "store_err_best", "store_err_obs", "store_err_obs_ring_off",
        "store_err_post", "store_err_msg", "store_err_msg_abandoned": begin
      preview = preview_case(tcase);
      if (preview == null) return 0;
    end
    default: ;
  endcase
  case (name)

    // A committed 1 under the mask bit, so an uncorrected read would change the frame
    "ecc_obs": begin
      for (int unsigned window = 2; window < preview.windows[0].size() && store_window < 0;
           window++) begin
        if (committed_one(preview, 0, window, 1, Cols - 1, q, col, lane)) begin
          store_window = window;
          store_round = q;
          store_col = col;
          store_lane = lane;
        end
      end
      if (store_window < 0) begin
        tb_error("no X window from window 2 on commits a 1 in a used column after column 0");
        return 0;
      end
    end

    // A lane with a non-zero mask, so an uncorrected read would change the frame
    "ecc_solution": begin
      store_basis = 1;
      store_window = 3;
      store_round = 2;
      store_col = -1;
      store_lane = -1;
      for (int j = Cols - 1; j >= 1 && store_col < 0; j--) begin
        if (!column_used(preview, 1, j)) continue;
        for (int c = 0; c < preview.cfg[1].z && store_lane < 0; c++) begin
          if (preview.cfg[1].obs[j][c] != 0) store_lane = c;
        end
        if (store_lane >= 0) store_col = j;
      end
      if (store_col < 0) begin
        tb_error("no used column of Z after column 0 has an observable mask");
        return 0;
      end
    end

    // A column in which lanes 4 and 9 change the forward
    "store_err_best": begin
      int unsigned lanes[$];
      lanes.push_back(4);
      lanes.push_back(9);
      store_window = 5;
      store_col = -1;
      for (int j = Cols - 1; j >= 1 && store_col < 0 && preview.cfg[0].z > 9; j--) begin
        if (column_used(preview, 0, j) && forward_changes(preview, 0, j, lanes)) store_col = j;
      end
      if (store_col < 0) begin
        tb_error("X has no used column after column 0 in which lanes 4 and 9 change the forward");
        return 0;
      end
    end

    // The first window, X before Z, that commits a 1 in the last column and is not the last. The
    // commit read takes the columns in order, so column 11 is read last in every image.
    "store_err_obs", "store_err_obs_ring_off": begin
      for (int unsigned basis = 0; basis < Bases && store_window < 0; basis++) begin
        for (int unsigned window = 1;
             window + 1 < preview.windows[basis].size() && store_window < 0; window++) begin
          if (committed_one(preview, basis, window, Cols - 1, Cols - 1, q, col, lane)) begin
            store_basis = basis;
            store_window = window;
            store_round = q;
            store_lane = lane;
          end
        end
      end
      if (store_window < 0) begin
        tb_error($sformatf("no window before the last of its basis commits a 1 in column %0d",
                           Cols - 1));
        return 0;
      end
    end

    // The final window is skipped and commits nothing, so any lane will do
    "store_err_last": begin
      store_basis = 1;
      store_window = 9;
    end

    // Committed 1s of round 1 in a converged window whose loss changes the forward. The column is
    // picked at the run from the injection order.
    "store_err_post": begin
      post_cols.delete();
      post_lanes.delete();
      for (int unsigned window = 2;
           window + 1 < preview.windows[0].size() && post_cols.size() == 0; window++) begin
        if (preview.solution_count(0, window) <= 0) continue;
        for (int unsigned j = 0; j < Cols; j++) begin
          if (!column_used(preview, 0, j)) continue;
          for (int unsigned c = 0; c < preview.cfg[0].z; c++) begin
            int unsigned lanes[$];
            if (!preview.windows[0][window].hard[1][j][c]) continue;
            lanes.push_back(c);
            if (!forward_changes(preview, 0, j, lanes)) continue;
            post_cols.push_back(j);
            post_lanes.push_back(c);
            store_window = window;
          end
        end
      end
      if (post_cols.size() == 0) begin
        tb_error("no converged X window from window 2 on commits a 1 in round 1 that the forward shows");
        return 0;
      end
      store_col = -1;
      store_lane = -1;
    end

    // Second iteration of leg 0, in the first window that runs one
    "store_err_msg": begin
      msg_choice_windows.delete();
      msg_choice_iterations.delete();
      for (int unsigned window = 1; window < preview.windows[0].size(); window++) begin
        kao_window_state state;
        state = preview.windows[0][window];
        if (state.status[29]) break;
        if (state.leg_iterations.size() > 0 && state.leg_iterations[0] >= 2) begin
          msg_choice_windows.push_back(window);
          msg_choice_iterations.push_back(1);
          break;
        end
      end
      if (msg_choice_windows.size() == 0) begin
        tb_error("no X window from window 1 on runs a second iteration in leg 0");
        return 0;
      end
    end

    // Iteration after the converging one, in every window whose leg 0 converges
    "store_err_msg_abandoned": begin
      msg_choice_windows.delete();
      msg_choice_iterations.delete();
      for (int unsigned window = 1; window < preview.windows[0].size(); window++) begin
        kao_window_state state;
        state = preview.windows[0][window];
        if (state.status[29]) break;
        if (state.leg_iterations.size() > 0 && state.leg_unsat[0] < 0) begin
          msg_choice_windows.push_back(window);
          msg_choice_iterations.push_back(state.leg_iterations[0]);
        end
      end
      if (msg_choice_windows.size() == 0) begin
        tb_error("no X window from window 1 on converges in leg 0");
        return 0;
      end
      tb_note($sformatf("%0d X windows converge in leg 0", msg_choice_windows.size()));
    end
    default: ;
  endcase
  return 1;
endfunction

// Decode X windows 0 to k with one prior of window k changed
function automatic kao_window_state decode_with_prior(int unsigned k, int unsigned col,
                                                      int unsigned lane, int value);
  kao_model trial = new();
  int unsigned index;
  int loaded;
  logic [31:0] beats[$];
  string why;
  if (trial.load_image(store_case.image, index) != 0) return null;
  trial.start_run();
  foreach (store_case.lines[n]) begin
    trial.push_beat(store_case.lines[n].data, 16'(store_case.lines[n].round),
                    store_case.lines[n].basis, store_case.lines[n].final_flag,
                    store_case.lines[n].last_flag);
  end
  trial.stop();
  loaded = trial.cfg[0].prior[col][lane];
  for (int unsigned window = 0; window <= k; window++) begin
    bit ok;
    if (window == k) trial.cfg[0].prior[col][lane] = value;
    ok = trial.predict_window(0, window, '0, 0, beats, why);
    if (window == k) trial.cfg[0].prior[col][lane] = loaded;
    if (!ok) return null;
  end
  return trial.windows[0][k];
endfunction

// Choose a prior bit whose uncorrected reads change a beat of X window k. The flip lands on the
// second beat of the injection pass, so the first two columns of the order are not taken.
function automatic bit choose_prior_flip(int unsigned order[$], int unsigned k, output int col,
                                         output tb_bits_t bits);
  kao_model preview = preview_case(store_case);
  kao_window_state clean;
  int unsigned lanes[$];
  col = -1;
  if (preview == null || preview.windows[0].size() <= k) return 0;
  clean = preview.windows[0][k];
  if (clean.status[29] || clean.solutions == 0) begin
    tb_error($sformatf("X window %0d is skipped or finds no solution", k));
    return 0;
  end

  for (int position = int'(order.size()) - 1; position >= 2; position--) begin
    int unsigned j;
    j = order[position];
    if (!column_used(preview, 0, j)) continue;

    // Put the lanes with a committed 1 first
    lanes.delete();
    for (int unsigned c = 0; c < preview.cfg[0].z; c++) begin
      bit one;
      one = 0;
      for (int unsigned q = 0; q < WinRounds; q++) one |= clean.hard[q][j][c];
      if (one) lanes.push_front(c);
      else lanes.push_back(c);
    end

    // Try each bit of each lane
    foreach (lanes[index]) begin
      for (int bit_index = PriorW - 1; bit_index >= 0; bit_index--) begin
        int unsigned c;
        int loaded;
        int wrong;
        kao_window_state trial;
        c = lanes[index];
        loaded = preview.cfg[0].prior[j][c];
        wrong = loaded ^ (1 << bit_index);
        trial = decode_with_prior(k, j, c, wrong);
        if (trial == null) begin
          tb_error($sformatf("X window %0d cannot be decoded with a changed prior", k));
          return 0;
        end
        if (trial.status == clean.status && trial.beats == clean.beats) continue;
        col = j;
        store_lane = c;
        bits = flip_bits(PriorW * c + bit_index);
        tb_note($sformatf("prior of X column %0d lane %0d: %0d, read as %0d without correction, X window %0d then gives status 0x%08h and %0d beats for 0x%08h and %0d",
                          j, c, loaded, wrong, k, trial.status, trial.beats.size(), clean.status,
                          clean.beats.size()));
        return 1;
      end
    end
  end
  tb_error($sformatf("no single prior error of X window %0d changes a beat", k));
  return 0;
endfunction

// Hold a prior flip from the second beat of the leg-0 injection of X window k to its commit read,
// which follows the last pass of the window and comes before window k + 1 is taken
task automatic flip_prior_over_window(int unsigned k, output int flipped_addr, output int col);
  int unsigned order[$];
  int unsigned columns[$];
  int unsigned set;
  int unsigned cursor;
  longint unsigned start;
  tb_bits_t bits;
  bit found;
  bit committing = 0;
  flipped_addr = -1;
  col = -1;
  prior_passes = 0;

  // Learn the injection order and choose the bit
  wait_pass(0, BeatInject, 0, found);
  if (!found) return;
  follow_pass(0, BeatInject, order, set);
  if (!choose_prior_flip(order, k, col, bits)) return;
  repeat (k - 1) begin
    wait_pass(0, BeatInject, 0, found);
    if (!found) return;
    @(negedge clk_i);
  end

  // Flip the word one beat into the leg-0 injection of window k
  wait_pass(0, BeatInject, 0, found);
  if (!found) return;
  flipped_addr = table_addr(StorePrior, 0, 0, col);
  if (flipped_addr < 0) return;
  fork
    follow_pass(0, BeatInject, columns, set);
    begin
      @(negedge clk_i);
      flip_word(StorePrior, 0, flipped_addr, bits);
      cursor = solution_reads.size();
    end
  join
  if (columns != order) tb_error("the injection order changed between two passes");
  prior_passes = 1;
  tb_note($sformatf("prior word 0x%03h (column %0d) flipped at bits %p in the leg-0 injection of X window %0d",
                    flipped_addr, col, bits, k));

  // Count the passes up to the commit read, then restore
  start = cycle;
  while (!committing && cycle < start + InjectWait) begin
    @(negedge clk_i);
    if (`KAO_TB_STORE_BEAT.valid && `KAO_TB_STORE_BEAT.ctx == 1'b0 &&
        `KAO_TB_STORE_BEAT.kind != BeatLayer && `KAO_TB_STORE_BEAT.first) begin
      prior_passes++;
    end
    while (cursor < solution_reads.size()) begin
      if (solution_reads[cursor].ctx == 0) committing = 1;
      cursor++;
    end
  end
  if (!committing) tb_error($sformatf("no commit read of X window %0d", k));
  flip_word(StorePrior, 0, flipped_addr, bits);
  tb_note($sformatf("prior word restored at the commit read, after %0d passes", prior_passes));
endtask

function automatic string store_error_note(string name);
  case (name)
    "ecc_fifo": return "single data-bit error in the FIFO word of X round 1, which is loaded once";
    "ecc_check_bit":
    return "single check-bit error in the FIFO word of X round 2, which is loaded once";
    "ecc_fifo_twice":
    return $sformatf("single data-bit error in row 0 lane %0d of the FIFO word of X round 9, loaded by windows 1 and 2",
                     FifoTwiceLane);
    "ecc_prior":
    return {"single error in a prior word of a used column held over every pass of X window 2, ",
            "in a bit whose uncorrected reads change a beat of the window"};
    "ecc_strength":
    return "single error in a strength word of a used column over the second restart injection of Z";
    "ecc_obs":
    return $sformatf("single error in lane %0d of the column %0d mask word of X over the commit read of window %0d",
                     store_lane, store_col, store_window);
    "ecc_solution":
    return $sformatf("single errors in column %0d of both solution stores of Z over the commit read of window %0d, round %0d lane %0d",
                     store_col, store_window, store_round, store_lane);
    "store_err_best":
    return $sformatf("double error in round 1 of the column %0d best word of X at the commit read of window 5",
                     store_col);
    "store_err_fifo": return "double error in the FIFO word of X round 9, held by windows 1 and 2";
    "store_err_fifo_data":
    return "double error in data bits 3 and 10 of the FIFO word of X round 9, held by windows 1 and 2";
    "store_err_obs", "store_err_obs_ring_off", "store_err_last":
    return $sformatf("double error in lane %0d of the column %0d mask word of basis %0d over window %0d, ring %0s",
                     store_lane, store_col, store_basis, store_window,
                     name == "store_err_obs_ring_off" ? "off" : "on");
    "store_err_post":
    return $sformatf("parity error in a posterior of round 1 of X window %0d, flipped at its first solution pass",
                     store_window);
    "store_err_msg":
    return $sformatf("parity error in the message word of the first layer of X window %0d, read by iteration %0d of leg 0",
                     msg_choice_windows[0], msg_choice_iterations[0] + 1);
    "store_err_msg_abandoned":
    return {"parity error in the message word of the first layer of an X window, read only by the ",
            "iteration issued ahead of the converged verdict of leg 0"};
    "store_err_prior": return "double error in a prior word over the leg-0 injection of X window 2";
    "store_err_strength":
    return "double error in a strength word over the second restart injection of Z";
    "store_err_line_post", "store_err_line_msg":
    return $sformatf("parity error in every word of line store %0d for 16 cycles in X window 2",
                     line_store_of(name));
    default: return "";
  endcase
endfunction

task automatic test_store_error(string name);
  kao_tb_case tcase = open_case(store_case_of(name));
  if (tcase == null) return;
  cfg_debug = store_error_detected(name);
  if (name == "store_err_obs_ring_off") cfg_ring_size = 0;
  if (!choose_store_error(name, tcase)) return;
  store_case = tcase;
  tb_note(store_error_note(name));
  fork
    inject_store_error(name);
  join_none
  run_case(tcase);
  check_store_error(name);
endtask

// Inject the error of a test, waiting for the run first in debug mode
task automatic inject_store_error(string name);
  bit detected = store_error_detected(name);
  if (detected) wait_running();
  case (name)

    // One FIFO bit in the operating mode. In debug mode two bits of one segment, either two check
    // bits, so the data reads as it was written, or two data bits, which the model takes too.
    "ecc_fifo", "ecc_check_bit", "ecc_fifo_twice", "store_err_fifo", "store_err_fifo_data": begin
      int unsigned round = 9;
      store_bits = flip_bits(SynDataW, SynDataW + 1);
      case (name)
        "ecc_fifo": begin
          round = 1;
          store_bits = flip_bits(3);
        end
        "ecc_check_bit": begin
          round = 2;
          store_bits = flip_bits(SynDataW + 2);
        end
        "ecc_fifo_twice": store_bits = flip_bits(FifoTwiceLane);
        "store_err_fifo_data": store_bits = flip_bits(3, 10);
        default: ;
      endcase
      if (detected) begin
        sb.allow_store_err(0, 1, 1);
        sb.allow_store_err(0, 2, 1);
      end
      if (name == "store_err_fifo_data") sb.flip_round(0, round, detector_mask(store_bits));
      wait_fifo_write(round, 0, store_addr);
      if (store_addr >= 0) flip_store(StoreFifo, store_addr, store_bits);
    end

    // Prior bit held over every pass of X window 2
    "ecc_prior": flip_prior_over_window(2, store_addr, store_col);

    // Prior words are read by the leg-0 injection of X window 2, strength words by the second
    // restart injection of Z. ecc_strength takes lane 0 of a used column.
    "ecc_strength", "store_err_prior", "store_err_strength": begin
      bit strength = name == "ecc_strength" || name == "store_err_strength";
      store_e store = strength ? StoreStrength : StorePrior;
      int unsigned word_width = strength ? StrengthWordW : PriorWordW;
      tb_bits_t bits = flip_bits(strength ? 3 : 5);
      if (detected) bits = flip_bits(word_width, word_width + 1);
      if (name == "store_err_prior") sb.allow_store_err(0, 2, 1);
      if (name == "store_err_strength") begin
        fork
          flip_over_injection(store, 1, 1, 1, bits, 0, store_addr, store_col);
          follow_restarts(1, 2, store_window);
        join
      end else begin
        flip_over_injection(store, strength, strength, 1, bits, !detected, store_addr, store_col);
      end
    end

    // A double error in the best word takes two data bits of round 1, so the window commits
    // them as read. A double error in a mask word flags the window whose commit read found it.
    "ecc_obs", "ecc_solution", "store_err_best", "store_err_obs", "store_err_obs_ring_off",
        "store_err_last": begin
      store_e store = StoreObs;
      tb_bits_t bits;
      tb_bits_t candidate_bits;
      case (name)
        "ecc_obs": bits = flip_bits(16 * store_lane + 4);
        "ecc_solution": begin
          store = StoreBest;
          bits = flip_bits(64 * store_round + store_lane);
          candidate_bits = flip_bits(64 * 1 + 7);
        end
        "store_err_best": begin
          store = StoreBest;
          bits = flip_bits(64 * 1 + 4, 64 * 1 + 9);
        end
        default: bits = flip_bits(16 * store_lane + 3, 16 * store_lane + 9);
      endcase
      if (detected) sb.allow_store_err(store_basis, store_window, 1);
      if (detected && store == StoreObs) begin
        model.flip_obs(store_basis[0], store_col, store_lane, ObsW'(16'h0208));
      end
      flip_over_commit(store, store_basis, store_window, store_col, bits, candidate_bits,
                       store_addr);
    end

    // A posterior sign flipped after convergence, before the solution pass reads it. The lane
    // holds a committed 1, so the false solution is lighter and stays the best when a restart leg
    // finds the true one.
    "store_err_post": begin
      int unsigned order[$];
      int unsigned set;
      bit found;
      sb.allow_store_err(0, store_window, 1);
      for (int unsigned window = 0; window <= store_window; window++) begin
        wait_pass(0, BeatInject, 0, found);

        // Take the candidate whose column comes last in the injection order
        if (window == 0 && found) begin
          follow_pass(0, BeatInject, order, set);
          foreach (order[index]) begin
            foreach (post_cols[candidate]) begin
              if (post_cols[candidate] == order[index]) begin
                store_col  = post_cols[candidate];
                store_lane = post_lanes[candidate];
              end
            end
          end
        end
        @(negedge clk_i);
      end
      wait_pass(0, BeatSolve, 0, found);
      if (found && store_col >= 0) begin
        post_bank = (model.cfg[0].bank[store_col] + 1) % Slots;
        flip_word(StorePost, post_bank, store_col, flip_bits(8 * store_lane + 7));
        tb_note($sformatf("sign of lane %0d flipped in bank %0d word %0d (column %0d)", store_lane,
                          post_bank, store_col, store_col));

        // A restart injection of the window reads the word once more before it rewrites it
        do @(negedge clk_i); while (!pass_first(0, BeatInject, 0) && !pass_first(0, BeatInject, 1));
        if (`KAO_TB_STORE_BEAT.restart) post_reads = 2;
        tb_note($sformatf("the word is read %0d times before it is rewritten", post_reads));
      end
    end

    // A message read by a chosen iteration of leg 0
    "store_err_msg", "store_err_msg_abandoned": flip_message(name == "store_err_msg");

    // Parity errors in a line store of kao_post, whose index the testbench cannot follow
    "store_err_line_post", "store_err_line_msg": begin
      store_e store = line_store_of(name);
      flip_line_store(store, store == StoreLinePost ? LinePostDataW : LineMsgDataW, line_windows,
                      line_addresses);
    end

    default: tb_error($sformatf("no store error test %s", name));
  endcase
endtask

// Match the first beat of an iteration of a context
function automatic bit iteration_first(int unsigned ctx);
  return `KAO_TB_STORE_BEAT.valid && `KAO_TB_STORE_BEAT.ctx == ctx[0] &&
      `KAO_TB_STORE_BEAT.kind == BeatLayer && `KAO_TB_STORE_BEAT.first &&
      `KAO_TB_STORE_BEAT.iter_first;
endfunction

// Flip the first-layer message word as a chosen leg-0 iteration of X reads it. The word is not
// restored, because the next leg or window starts with zero messages and writes it first.
task automatic flip_message(bit feeds);
  longint unsigned start = cycle;
  int window = -1;
  int target = -1;
  int unsigned iteration = 0;
  bit leg0 = 0;
  msg_window = -1;
  while (msg_window < 0 && msg_choice_windows.size() > 0 && cycle < start + 4 * InjectWait) begin
    @(negedge clk_i);

    // Follow the windows and legs of X
    if (pass_first(0, BeatInject, 0)) begin
      window++;
      iteration = 0;
      leg0 = 1;
      target = -1;
      foreach (msg_choice_windows[index]) begin
        if (msg_choice_windows[index] == window) target = msg_choice_iterations[index];
      end
      continue;
    end
    if (pass_first(0, BeatInject, 1)) leg0 = 0;
    if (!leg0 || target < 0) continue;

    // Drop a window whose leg 0 ends before the chosen iteration issues
    if (pass_first(0, BeatSolve, 0) || pass_first(0, BeatCapture, 0)) begin
      tb_note($sformatf("X window %0d: leg 0 ended before iteration %0d issued", window,
                        target + 1));
      foreach (msg_choice_windows[index]) begin
        if (msg_choice_windows[index] == window) begin
          msg_choice_windows.delete(index);
          msg_choice_iterations.delete(index);
          break;
        end
      end
      target = -1;
      continue;
    end
    if (!iteration_first(0)) continue;

    // Flip the word that this first beat reads
    if (iteration == target) begin
      if (`KAO_TB_STORE_BEAT.zero_msg) begin
        tb_error($sformatf("X window %0d: iteration %0d of leg 0 reads no message", window,
                           iteration + 1));
        return;
      end
      msg_layer = `KAO_TB_STORE_BEAT.layer;
      msg_window = window;
      msg_iteration = iteration;
      if (feeds) sb.allow_store_err(0, window, 1);
      flip_word(StoreMsg, 0, msg_layer, flip_bits(47 * 2 + 3));
      tb_note($sformatf("message word %0d flipped at the read of iteration %0d of leg 0 of X window %0d",
                        msg_layer, iteration + 1, window));
    end
    iteration++;
  end
  if (msg_window < 0) tb_error("no chosen iteration of leg 0 issued its first beat");
endtask

// Check the report of the design after the drain
task automatic check_store_error(string name);
  bit detected = store_error_detected(name);
  bit line_test = name == "store_err_line_post" || name == "store_err_line_msg";
  store_e store;
  int addr = store_addr;
  int unsigned corrected = !detected;
  int unsigned uncorrectable = detected;
  int unsigned flagged = detected;
  bit at_least = 0;
  int unsigned flag_basis = 0;
  int unsigned flag_first = 0;
  int unsigned flag_count = detected;
  int unsigned allowed = 0;
  logic [ApbDataW-1:0] value;

  // Pick the store and the expected counts, and check what depends on the injection
  case (name)
    "ecc_fifo", "ecc_check_bit": store = StoreFifo;

    // A corrected word is not written back, so each of the two loads of the round counts it
    "ecc_fifo_twice": begin
      store = StoreFifo;
      corrected = 2;
      expect_decoded(0, 2);
      if (FifoTwiceLane >= model.cfg[0].z || model.cfg[0].beats[0] == 0) begin
        tb_error($sformatf("row 0 lane %0d of X is not decoded, so the flip cannot show",
                           FifoTwiceLane));
      end
    end
    "store_err_fifo", "store_err_fifo_data": begin
      logic [DetW-1:0] detectors = detector_mask(store_bits);
      store = StoreFifo;
      uncorrectable = 2;
      flagged = 2;
      flag_first = 1;
      flag_count = 2;
      if (name == "store_err_fifo_data" &&
          ((detectors[Lanes-1:0] & model.lane_mask(0)) != detectors[Lanes-1:0] ||
           model.cfg[0].beats[0] == 0)) begin
        tb_error("the flipped detectors of X are not decoded, so the flip cannot show");
      end
    end

    // Count one read per pass, an injection per leg and a solution pass per solution
    "ecc_prior": begin
      kao_window_state state;
      store = StorePrior;
      expect_decoded(0, 2);
      if (store_col < 0 || model.windows[0].size() <= 2) begin
        tb_error("the prior flip was not placed");
        return;
      end
      state = model.windows[0][2];
      corrected = prior_passes;
      if (state.solutions == 0 || prior_passes != state.legs + state.solutions) begin
        tb_error($sformatf("X window 2: %0d passes seen, the model gives %0d legs and %0d solutions",
                           prior_passes, state.legs, state.solutions));
      end
    end
    "store_err_prior": begin
      store = StorePrior;
      flag_first = 2;
      expect_decoded(0, 2);
    end

    // Check that the sign flip reaches a lane that the restart injection sets
    "ecc_strength": begin
      int unsigned lane = 0;
      store = StoreStrength;
      if (store_col < 0 || lane >= model.cfg[1].z) begin
        tb_error($sformatf("strength of Z column %0d lane %0d is not used, so the flip cannot show",
                           store_col, lane));
      end
    end
    "store_err_strength": begin
      if (store_window < 0) begin
        tb_error("the flipped restart injection was not matched to a window");
        return;
      end
      store = StoreStrength;
      flag_basis = 1;
      flag_first = store_window;
      expect_decoded(1, store_window);
    end

    // Check that the model's run commits a 1 under the flipped mask
    "ecc_obs": begin
      store = StoreObs;
      if (model.windows[0].size() <= store_window ||
          !model.windows[0][store_window].hard[store_round][store_col][store_lane]) begin
        tb_error($sformatf("X window %0d commits no 1 in round %0d column %0d lane %0d, so the flip cannot show",
                           store_window, store_round, store_col, store_lane));
      end
    end
    "store_err_obs", "store_err_obs_ring_off", "store_err_last": begin
      store = StoreObs;
      flag_basis = store_basis;
      flag_first = store_window;
    end

    // Check that the window commits the round, so the flipped bit would reach its frame
    "ecc_solution": begin
      store = StoreBest;
      if (model.windows[1].size() <= store_window || model.windows[1][store_window].status[29] ||
          model.windows[1][store_window].held <= store_round) begin
        tb_error($sformatf("Z window %0d does not commit round %0d, so the flip cannot show",
                           store_window, store_round));
      end
    end
    "store_err_best": begin
      store = StoreBest;
      flag_first = store_window;
    end
    "store_err_post": begin
      if (store_col < 0) begin
        tb_error("the posterior flip was not placed");
        return;
      end
      store = StorePost;
      addr = (post_bank << 9) | store_col;
      uncorrectable = post_reads;
      flag_first = store_window;
      expect_decoded(0, store_window);
    end
    "store_err_msg", "store_err_msg_abandoned": begin
      if (msg_window < 0) return;
      store = StoreMsg;
      addr = msg_layer;
      flagged = name == "store_err_msg";
      flag_first = msg_window;
      flag_count = flagged;
      expect_decoded(0, msg_window);
      if (name == "store_err_msg_abandoned") check_abandoned(msg_window, msg_iteration);
    end
    "store_err_line_post", "store_err_line_msg": begin
      store = line_store_of(name);
      flagged = sb.count_store_err;
      at_least = 1;
      flag_count = 0;
      foreach (line_windows[ctx]) begin
        if (line_windows[ctx] >= 0) begin
          expect_decoded(ctx, line_windows[ctx]);
          allowed++;
        end
      end

      // Check that the log names a word read around the flip
      addr = -1;
      apb_read(RegEccLog, value);
      if (value[EccLogValid]) addr = int'(value[EccLogAddrLsb+:EccAddrW]);
      if (!line_addresses.exists(addr)) begin
        tb_error($sformatf("error log 0x%08h names no line word read during the flip", value));
      end
    end
    default: begin
      tb_error($sformatf("no store error test %s", name));
      return;
    end
  endcase

  check_store_report(corrected, uncorrectable, store, addr, flagged, at_least);
  if (flag_count > 0) check_flagged(flag_basis, flag_first, flag_count);
  if (name == "store_err_best" || name == "store_err_post") expect_forward(0, store_window);
  if (name == "store_err_obs" || name == "store_err_obs_ring_off") begin
    check_frames_as_read(store_basis, store_window, store_col, store_lane);
  end

  // Check the final flag of the flagged window
  if (store == StoreObs && detected && sb.windows[flag_basis].size() > flag_first &&
      sb.windows[flag_basis][flag_first].beats[0][30] != (name == "store_err_last")) begin
    tb_error($sformatf("basis %0d window %0d: final flag %0b", flag_basis, flag_first,
                       sb.windows[flag_basis][flag_first].beats[0][30]));
  end

  // Only the windows with beats in flight may be flagged
  if (line_test && sb.count_store_err > allowed) begin
    tb_error($sformatf("%0d windows flagged, at most %0d had beats in flight", sb.count_store_err,
                       allowed));
  end
endtask

// Check the window whose abandoned iteration read the flip
function automatic void check_abandoned(int unsigned k, int unsigned iteration);
  logic [31:0] status;
  if (sb.windows[0].size() <= k) begin
    tb_error($sformatf("X window %0d never left", k));
    return;
  end
  status = sb.windows[0][k].beats[0];
  if (!status[25] || status[26] || status[11]) begin
    tb_error($sformatf("X window %0d: status 0x%08h, expected converged and not flagged", k,
                       status));
  end
  if (status[11]) return;
  if (model.leg_iteration_count(0, k, 0) != int'(iteration) || model.leg_score(0, k, 0) >= 0) begin
    tb_error($sformatf("X window %0d: leg 0 ran %0d iterations (score %0d), so iteration %0d was not abandoned",
                       k, model.leg_iteration_count(0, k, 0), model.leg_score(0, k, 0),
                       iteration + 1));
    return;
  end
  tb_note($sformatf("X window %0d: status 0x%08h, leg 0 converged after %0d iterations", k, status,
                    iteration));
endfunction

// Find the window of the n-th restart injection of a context and require its flag
task automatic follow_restarts(int unsigned ctx, int unsigned nth, output int window);
  longint unsigned start = cycle;
  int unsigned starts = 0;
  int unsigned restarts = 0;
  window = -1;
  while (restarts < nth && cycle < start + 4 * InjectWait) begin
    @(negedge clk_i);
    if (pass_first(ctx, BeatInject, 0)) starts++;
    if (pass_first(ctx, BeatInject, 1)) restarts++;
  end
  if (restarts < nth || starts == 0) begin
    tb_error($sformatf("no restart injection %0d of context %0d", nth, ctx));
    return;
  end
  window = starts - 1;
  sb.allow_store_err(ctx, window, 1);
  tb_note($sformatf("restart injection %0d of context %0d belongs to window %0d", nth, ctx,
                    window));
endtask

// Log the line-store accesses of kao_post as the wrapper ports present them
tb_write_t line_post_writes[$];
tb_write_t line_post_reads[$];
tb_write_t line_msg_writes[$];
tb_write_t line_msg_reads[$];

always @(posedge `KAO_TB_STORE_LINE_POST.clk_i) begin
  if (!rst_ni) begin
    line_post_writes.delete();
    line_post_reads.delete();
  end else begin
    if (`KAO_TB_STORE_LINE_POST.we_i) begin
      line_post_writes.push_back('{cycle, int'(`KAO_TB_STORE_LINE_POST.waddr_i)});
    end
    if (`KAO_TB_STORE_LINE_POST.re_i) begin
      line_post_reads.push_back('{cycle, int'(`KAO_TB_STORE_LINE_POST.raddr_i)});
    end
  end
end

always @(posedge `KAO_TB_STORE_LINE_MSG.clk_i) begin
  if (!rst_ni) begin
    line_msg_writes.delete();
    line_msg_reads.delete();
  end else begin
    if (`KAO_TB_STORE_LINE_MSG.we_i) begin
      line_msg_writes.push_back('{cycle, int'(`KAO_TB_STORE_LINE_MSG.waddr_i)});
    end
    if (`KAO_TB_STORE_LINE_MSG.re_i) begin
      line_msg_reads.push_back('{cycle, int'(`KAO_TB_STORE_LINE_MSG.raddr_i)});
    end
  end
end

// Flip one bit in every word of a line store but the skipped ones
task automatic flip_line_words(store_e store, bit skip[int], int unsigned index);
  int unsigned words[$];
  for (int unsigned address = 0; address < 32; address++) begin
    if (!skip.exists(address)) words.push_back(address);
  end
  foreach (words[position]) flip_word(store, 0, words[position], flip_bits(index));
endtask

// Flip one parity bit in every word of a line store for 16 cycles, from 4 cycles after the first
// layer beat of an iteration of X window 2. That beat wrote its words before the flip and reads
// them after it, so at least one read fails. A beat that writes a word in the interval renews its
// parity, and the restore skips that word, because flipping it again would break it.
task automatic flip_line_store(store_e store, int unsigned index, output int windows[Bases],
                               output bit addresses[int]);
  longint unsigned start = cycle;
  longint unsigned flipped;
  int unsigned starts[Bases] = '{default: 0};
  tb_write_t accesses[$];
  bit skip[int];
  bit found = 0;
  addresses.delete();
  foreach (windows[ctx]) windows[ctx] = -1;

  // Count the windows of both contexts up to a layer beat of X window 2
  while (!found && cycle < start + 4 * InjectWait) begin
    @(negedge clk_i);
    for (int unsigned ctx = 0; ctx < Bases; ctx++) begin
      if (pass_first(ctx, BeatInject, 0)) starts[ctx]++;
    end
    found = starts[0] >= 3 && `KAO_TB_STORE_BEAT.valid && `KAO_TB_STORE_BEAT.ctx == 1'b0 &&
        `KAO_TB_STORE_BEAT.kind == BeatLayer && `KAO_TB_STORE_BEAT.first &&
        `KAO_TB_STORE_BEAT.iter_first;
  end
  if (!found) begin
    tb_error("no layer beat of X window 2");
    return;
  end
  repeat (4) begin
    @(negedge clk_i);
    for (int unsigned ctx = 0; ctx < Bases; ctx++) begin
      if (pass_first(ctx, BeatInject, 0)) starts[ctx]++;
    end
  end

  // Allow the windows with beats in flight
  for (int unsigned ctx = 0; ctx < Bases; ctx++) begin
    if (starts[ctx] == 0) continue;
    windows[ctx] = starts[ctx] - 1;
    sb.allow_store_err(ctx, windows[ctx]);
  end

  // Flip every word, then restore those not written since
  flipped = cycle;
  flip_line_words(store, skip, index);
  tb_note($sformatf("line store %0d: parity flipped in every word at cycle %0d, in flight %0d and %0d",
                    store, flipped, windows[0], windows[1]));
  repeat (16) @(negedge clk_i);
  if (store == StoreLinePost) accesses = line_post_writes;
  else accesses = line_msg_writes;
  foreach (accesses[position]) begin
    if (accesses[position].cycle + 2 >= flipped) skip[accesses[position].addr] = 1;
  end
  flip_line_words(store, skip, index);
  tb_note($sformatf("%0d words restored at cycle %0d, %0d rewritten in between", 32 - skip.size(),
                    cycle, skip.size()));

  // Keep the addresses read while a flip could be seen
  repeat (8) @(negedge clk_i);
  if (store == StoreLinePost) accesses = line_post_reads;
  else accesses = line_msg_reads;
  foreach (accesses[position]) begin
    if (accesses[position].cycle + 2 >= flipped) addresses[accesses[position].addr] = 1;
  end
endtask

// Check the flags and escalations of the flagged windows of a basis
task automatic check_flagged(int unsigned basis, int unsigned first, int unsigned count);
  foreach (sb.windows[basis][k]) begin
    logic [31:0] status = sb.windows[basis][k].beats[0];
    bit want = k >= first && k < first + count;
    if (status[11] != want) begin
      tb_error($sformatf("basis %0d window %0d: STORE_ERR %0b, expected %0b", basis, k, status[11],
                         want));
    end
    if (want && (status[25] || !status[26] || status[31] != (cfg_ring_size != 0))) begin
      tb_error($sformatf("basis %0d window %0d: flagged with status 0x%08h", basis, k, status));
    end
    tb_note($sformatf("basis %0d window %0d: status 0x%08h%0s", basis, k, status,
                      !status[11] ? "" : status[30] ? ", flagged and final, forwards nothing" :
                      ", flagged, forwards its residual"));
  end
endtask

`endif
