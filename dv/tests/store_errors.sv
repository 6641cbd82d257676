// Store protection at the top level

`ifndef KAO_GATE

localparam int unsigned FifoWordW = SynDataW + secded_check_width(SynDataW, EccSegmentW);
localparam int unsigned PriorStoreW = PriorWordW + secded_check_width(PriorWordW, EccSegmentW);
localparam int unsigned StrengthStoreW =
    StrengthWordW + secded_check_width(StrengthWordW, EccSegmentW);
localparam int unsigned ObsStoreW = ObsWordW + secded_check_width(ObsWordW, EccSegmentW);
localparam int unsigned HardStoreW = HardWordW + secded_check_width(HardWordW, EccSegmentW);
localparam int unsigned BankStoreW = PostWordW + PostWordW / EccSegmentW;
localparam int unsigned MsgStoreW = MsgWordW + Lanes;
localparam int unsigned LinePostDataW = Slots * PostWordW;
localparam int unsigned LinePostStoreW = LinePostDataW + LinePostDataW / EccSegmentW;
localparam int unsigned LineMsgDataW = $bits(kao_post_pkg::edge_line_t);
localparam int unsigned LineMsgStoreW =
    LineMsgDataW + (LineMsgDataW + EccSegmentW - 1) / EccSegmentW;
localparam int unsigned FlipW = 2048;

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
    if (u_dut.u_ingress.u_fifo.req_i && u_dut.u_ingress.u_fifo.we_i) begin
      fifo_writes.push_back('{cycle, int'(u_dut.u_ingress.u_fifo.addr_i)});
    end
    if (u_dut.u_relay.u_prior.req_i && u_dut.u_relay.u_prior.we_i) begin
      prior_writes.push_back('{cycle, int'(u_dut.u_relay.u_prior.addr_i)});
    end
    if (u_dut.u_relay.u_strength.req_i && u_dut.u_relay.u_strength.we_i) begin
      strength_writes.push_back('{cycle, int'(u_dut.u_relay.u_strength.addr_i)});
    end
    if (u_dut.u_commit.u_obs_table.req_i && u_dut.u_commit.u_obs_table.we_i) begin
      obs_writes.push_back('{cycle, int'(u_dut.u_commit.u_obs_table.addr_i)});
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
    if (u_dut.u_relay.g_context[0].g_store[0].u_store.req_i &&
        !u_dut.u_relay.g_context[0].g_store[0].u_store.we_i) begin
      solution_reads.push_back('{cycle, 0, 0, int'(u_dut.u_relay.g_context[0].g_store[0].u_store.addr_i)});
    end
    if (u_dut.u_relay.g_context[0].g_store[1].u_store.req_i &&
        !u_dut.u_relay.g_context[0].g_store[1].u_store.we_i) begin
      solution_reads.push_back('{cycle, 0, 1, int'(u_dut.u_relay.g_context[0].g_store[1].u_store.addr_i)});
    end
    if (u_dut.u_relay.g_context[1].g_store[0].u_store.req_i &&
        !u_dut.u_relay.g_context[1].g_store[0].u_store.we_i) begin
      solution_reads.push_back('{cycle, 1, 0, int'(u_dut.u_relay.g_context[1].g_store[0].u_store.addr_i)});
    end
    if (u_dut.u_relay.g_context[1].g_store[1].u_store.req_i &&
        !u_dut.u_relay.g_context[1].g_store[1].u_store.we_i) begin
      solution_reads.push_back('{cycle, 1, 1, int'(u_dut.u_relay.g_context[1].g_store[1].u_store.addr_i)});
    end
  end
end

task automatic flip_solution(int unsigned ctx, int unsigned store, int unsigned addr,
                             logic [FlipW-1:0] mask);
  case ({ctx[0], store[0]})
    2'b00: u_dut.u_relay.g_context[0].g_store[0].u_store.flip(addr, HardStoreW'(mask));
    2'b01: u_dut.u_relay.g_context[0].g_store[1].u_store.flip(addr, HardStoreW'(mask));
    2'b10: u_dut.u_relay.g_context[1].g_store[0].u_store.flip(addr, HardStoreW'(mask));
    default: u_dut.u_relay.g_context[1].g_store[1].u_store.flip(addr, HardStoreW'(mask));
  endcase
endtask

// Flip column words over the commit read of window k of a context, and nothing else. The
// solution-store read of column 0 starts that read and the read of the column ends it, and the
// mask words are read in the same 12 cycles. The solution store that is not read is the
// candidate, which no read reaches.
task automatic flip_over_commit(store_e store, int unsigned ctx, int unsigned k, int unsigned col,
                                logic [FlipW-1:0] mask, logic [FlipW-1:0] candidate_mask,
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
    u_dut.u_commit.u_obs_table.flip(flipped_addr, ObsStoreW'(mask));
  end else begin
    flip_solution(ctx, best, col, mask);
    flip_solution(ctx, 1 - best, col, candidate_mask);
    flipped_addr = 32 * ctx + 16 * best + col;
  end
  tb_note($sformatf("store %0d column %0d of context %0d flipped over the commit read of window %0d",
                    store, col, ctx, k));

  // Restore once the column has been read
  while (cycle < start + InjectWait) begin
    @(negedge clk_i);
    if (solution_reads[solution_reads.size()-1].addr == col) break;
  end
  repeat (3) @(negedge clk_i);
  if (store == StoreObs) begin
    u_dut.u_commit.u_obs_table.flip(flipped_addr, ObsStoreW'(mask));
  end else begin
    flip_solution(ctx, best, col, mask);
    flip_solution(ctx, 1 - best, col, candidate_mask);
  end
endtask

task automatic flip_bank(int unsigned bank, int unsigned addr, logic [FlipW-1:0] mask);
  case (bank)
    0: u_dut.u_post.g_bank[0].u_bank.flip(addr, BankStoreW'(mask));
    1: u_dut.u_post.g_bank[1].u_bank.flip(addr, BankStoreW'(mask));
    2: u_dut.u_post.g_bank[2].u_bank.flip(addr, BankStoreW'(mask));
    3: u_dut.u_post.g_bank[3].u_bank.flip(addr, BankStoreW'(mask));
    4: u_dut.u_post.g_bank[4].u_bank.flip(addr, BankStoreW'(mask));
    5: u_dut.u_post.g_bank[5].u_bank.flip(addr, BankStoreW'(mask));
    6: u_dut.u_post.g_bank[6].u_bank.flip(addr, BankStoreW'(mask));
    default: u_dut.u_post.g_bank[7].u_bank.flip(addr, BankStoreW'(mask));
  endcase
endtask

// Wait for the first syndrome beat, after which the scoreboard holds the run
task automatic wait_running();
  while (taken_log.size() == 0) @(posedge clk_i);
endtask

function automatic logic [FlipW-1:0] flip_bits(int unsigned first, int second = -1);
  logic [FlipW-1:0] mask = '0;
  mask[first] = 1'b1;
  if (second >= 0) mask[second] = 1'b1;
  return mask;
endfunction

// Flip a store word at the falling edge, clear of the RAM's accesses
task automatic flip_store(store_e store, int unsigned addr, logic [FlipW-1:0] mask);
  @(negedge clk_i);
  case (store)
    StoreFifo: u_dut.u_ingress.u_fifo.flip(addr, FifoWordW'(mask));
    StorePrior: u_dut.u_relay.u_prior.flip(addr, PriorStoreW'(mask));
    StoreStrength: u_dut.u_relay.u_strength.flip(addr, StrengthStoreW'(mask));
    StoreObs: u_dut.u_commit.u_obs_table.flip(addr, ObsStoreW'(mask));
    default: tb_error($sformatf("no backdoor for store %0d", store));
  endcase
  tb_note($sformatf("flipped store %0d word 0x%03h with 0x%0h", store, addr, mask));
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
  return u_dut.u_sched.beat_o.valid && u_dut.u_sched.beat_o.ctx == ctx[0] &&
      u_dut.u_sched.beat_o.kind == kind && u_dut.u_sched.beat_o.first &&
      (kind != BeatInject || u_dut.u_sched.beat_o.restart == restart);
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
  set = u_dut.u_sched.beat_o.set;
  columns.push_back(u_dut.u_sched.beat_o.col);
  while (columns.size() < Cols) begin
    @(negedge clk_i);
    if (u_dut.u_sched.beat_o.valid && u_dut.u_sched.beat_o.ctx == ctx[0] &&
        u_dut.u_sched.beat_o.kind == kind) begin
      columns.push_back(u_dut.u_sched.beat_o.col);
    end
  end
endtask

// Flip a table word over one injection pass, then restore it. The word of the pass's last
// column is taken, so a read one beat ahead still falls inside the pass.
task automatic flip_over_injection(store_e store, int unsigned ctx, bit restart, int unsigned skip,
                                   logic [FlipW-1:0] mask, output int flipped_addr);
  int unsigned order[$];
  int unsigned columns[$];
  int unsigned set;
  bit found;
  flipped_addr = -1;

  // Learn the injection order from an earlier pass of the context
  wait_pass(ctx, BeatInject, 0, found);
  if (!found) return;
  follow_pass(ctx, BeatInject, order, set);
  repeat (skip) begin
    wait_pass(ctx, BeatInject, restart, found);
    if (!found) return;
    @(negedge clk_i);
  end

  // Flip the word over the pass
  wait_pass(ctx, BeatInject, restart, found);
  if (!found) return;
  set = u_dut.u_sched.beat_o.set;
  flipped_addr = table_addr(store, ctx, set, order[Cols-1]);
  if (flipped_addr < 0) return;
  case (store)
    StorePrior: u_dut.u_relay.u_prior.flip(flipped_addr, PriorStoreW'(mask));
    StoreStrength: u_dut.u_relay.u_strength.flip(flipped_addr, StrengthStoreW'(mask));
    default: tb_error($sformatf("store %0d is not read by injection", store));
  endcase
  tb_note($sformatf(
          "store %0d word 0x%03h (column %0d, set %0d) flipped over an injection pass of context %0d",
          store,
          flipped_addr,
          order[Cols-1],
          set,
          ctx
          ));
  follow_pass(ctx, BeatInject, columns, set);
  if (columns != order) tb_error("the injection order changed between two passes");
  repeat (8) @(negedge clk_i);
  case (store)
    StorePrior: u_dut.u_relay.u_prior.flip(flipped_addr, PriorStoreW'(mask));
    default: u_dut.u_relay.u_strength.flip(flipped_addr, StrengthStoreW'(mask));
  endcase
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

// Flip a table word of the used column that an injection pass reads last, then restore it. The
// flip lands one cycle into the pass, so the column must not be among the first two of the order.
task automatic flip_used_over_injection(store_e store, int unsigned ctx, bit restart,
                                        int unsigned skip, logic [FlipW-1:0] mask,
                                        output int flipped_addr, output int col);
  int unsigned order[$];
  int unsigned columns[$];
  int unsigned set;
  int unsigned unused_set;
  int position = -1;
  bit found;
  flipped_addr = -1;
  col = -1;

  // Learn the injection order and pick the column
  wait_pass(ctx, BeatInject, 0, found);
  if (!found) return;
  follow_pass(ctx, BeatInject, order, set);
  foreach (order[index]) begin
    if (column_used(model, ctx, order[index])) position = index;
  end
  if (position < 2) begin
    tb_error($sformatf("context %0d: no used column after the second beat of the injection order",
                       ctx));
    return;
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
  set = u_dut.u_sched.beat_o.set;
  flipped_addr = table_addr(store, ctx, set, col);
  if (flipped_addr < 0) return;
  fork
    follow_pass(ctx, BeatInject, columns, unused_set);
    flip_store(store, flipped_addr, mask);
  join
  tb_note($sformatf("store %0d word 0x%03h (column %0d, beat %0d, set %0d) flipped over an injection pass of context %0d",
                    store, flipped_addr, col, position, set, ctx));
  if (columns != order) tb_error("the injection order changed between two passes");
  repeat (8) @(negedge clk_i);
  flip_store(store, flipped_addr, mask);
endtask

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

// Corrected errors in the operating mode

task automatic test_ecc_fifo(bit check_bit);
  kao_tb_case tcase = open_case("bb72_x");
  int addr;
  int unsigned round = check_bit ? 2 : 1;
  cfg_debug = 0;
  tb_note($sformatf("single %0s error in the FIFO word of X round %0d, which is loaded once",
                    check_bit ? "check-bit" : "data-bit", round));
  fork
    begin
      wait_fifo_write(round, 0, addr);
      if (addr >= 0) flip_store(StoreFifo, addr, flip_bits(check_bit ? SynDataW + 2 : 3));
    end
  join_none
  run_case(tcase);
  check_store_report(1, 0, StoreFifo, addr, 0);
endtask

// A corrected word is not written back, so each of the two loads of the round counts it
task automatic test_ecc_fifo_twice();
  kao_tb_case tcase = open_case("bb72_x");
  int addr;
  int unsigned lane = 3;
  cfg_debug = 0;
  tb_note($sformatf("single data-bit error in row 0 lane %0d of the FIFO word of X round 9, loaded by windows 1 and 2",
                    lane));
  fork
    begin
      wait_fifo_write(9, 0, addr);
      if (addr >= 0) flip_store(StoreFifo, addr, flip_bits(lane));
    end
  join_none
  run_case(tcase);
  if (tcase == null) return;
  expect_decoded(0, 2);

  // Check that the bit is a detector the windows decode
  if (lane >= model.cfg[0].z || model.cfg[0].beats[0] == 0) begin
    tb_error($sformatf("row 0 lane %0d of X is not decoded, so the flip cannot show", lane));
  end
  check_store_report(2, 0, StoreFifo, addr, 0);
endtask

task automatic test_ecc_prior();
  kao_tb_case tcase = open_case("bb72_x");
  int addr;
  int col = -1;
  int unsigned lane = 0;
  cfg_debug = 0;
  tb_note("single error in a prior word of a used column over the leg-0 injection of X window 2");
  fork
    flip_used_over_injection(StorePrior, 0, 0, 1, flip_bits(6 * lane + 5), addr, col);
  join_none
  run_case(tcase);
  if (tcase == null) return;
  expect_decoded(0, 2);

  // Check that an uncorrected flip would change a prior the injection uses
  if (col < 0 || lane >= model.cfg[0].z || model.cfg[0].prior[col][lane] == 0) begin
    tb_error($sformatf("prior of X column %0d lane %0d is not used, so the flip cannot show", col,
                       lane));
  end else begin
    tb_note($sformatf("prior of X column %0d lane %0d: %0d, %0d with the flip", col, lane,
                      model.cfg[0].prior[col][lane], model.cfg[0].prior[col][lane] ^ 32));
  end
  check_store_report(1, 0, StorePrior, addr, 0);
endtask

task automatic test_ecc_strength();
  kao_tb_case tcase = open_case("bb72_x");
  int addr;
  int col = -1;
  int unsigned lane = 0;
  cfg_debug = 0;
  tb_note("single error in a strength word of a used column over the second restart injection of Z");
  fork
    flip_used_over_injection(StoreStrength, 1, 1, 1, flip_bits(4 * lane + 3), addr, col);
  join_none
  run_case(tcase);
  if (tcase == null) return;

  // Check that the sign flip reaches a lane that the restart injection sets
  if (col < 0 || lane >= model.cfg[1].z) begin
    tb_error($sformatf("strength of Z column %0d lane %0d is not used, so the flip cannot show",
                       col, lane));
  end
  check_store_report(1, 0, StoreStrength, addr, 0);
endtask

// The mask bit must meet a committed 1, so the frame would change if the read were not corrected
task automatic test_ecc_obs();
  kao_tb_case tcase = open_case("bb72_x");
  kao_model preview = preview_case(tcase);
  int addr;
  int k = -1;
  int unsigned q;
  int unsigned col;
  int unsigned lane;
  cfg_debug = 0;
  if (preview == null) return;
  for (int unsigned window = 2; window < preview.windows[0].size() && k < 0; window++) begin
    if (committed_one(preview, 0, window, 1, Cols - 1, q, col, lane)) k = window;
  end
  if (k < 0) begin
    tb_error("no X window from window 2 on commits a 1 in a used column after column 0");
    return;
  end
  tb_note($sformatf("single error in lane %0d of the column %0d mask word of X over the commit read of window %0d",
                    lane, col, k));
  fork
    flip_over_commit(StoreObs, 0, k, col, flip_bits(16 * lane + 4), '0, addr);
  join_none
  run_case(tcase);

  // Check that the model's run commits a 1 under the flipped mask
  if (model.windows[0].size() <= k || !model.windows[0][k].hard[q][col][lane]) begin
    tb_error($sformatf("X window %0d commits no 1 in round %0d column %0d lane %0d, so the flip cannot show",
                       k, q, col, lane));
  end
  check_store_report(1, 0, StoreObs, addr, 0);
endtask

// The flipped committed bit has a non-zero mask, so an uncorrected read would change the frame
task automatic test_ecc_solution();
  kao_tb_case tcase = open_case("bb72_x");
  kao_model preview = preview_case(tcase);
  int addr;
  int col = -1;
  int lane = -1;
  int unsigned q = 2;
  int unsigned k = 3;
  cfg_debug = 0;
  if (preview == null) return;
  for (int j = Cols - 1; j >= 1 && col < 0; j--) begin
    if (!column_used(preview, 1, j)) continue;
    for (int c = 0; c < preview.cfg[1].z && lane < 0; c++) begin
      if (preview.cfg[1].obs[j][c] != 0) lane = c;
    end
    if (lane >= 0) col = j;
  end
  if (col < 0) begin
    tb_error("no used column of Z after column 0 has an observable mask");
    return;
  end
  tb_note($sformatf("single errors in column %0d of both solution stores of Z over the commit read of window %0d, round %0d lane %0d",
                    col, k, q, lane));
  fork
    flip_over_commit(StoreBest, 1, k, col, flip_bits(64 * q + lane), flip_bits(64 * 1 + 7), addr);
  join_none
  run_case(tcase);

  // Check that the window commits the round, so the flipped bit would reach its frame
  if (model.windows[1].size() <= k || model.windows[1][k].status[29] ||
      model.windows[1][k].held <= q) begin
    tb_error($sformatf("Z window %0d does not commit round %0d, so the flip cannot show", k, q));
  end
  check_store_report(1, 0, StoreBest, addr, 0);
endtask

// Detected errors in debug mode

// Two data bits of round 1 in the best word, so the window commits them as read
task automatic test_store_err_best();
  kao_tb_case tcase = open_case("bb72_x");
  kao_model preview = preview_case(tcase);
  int addr;
  int col = -1;
  int unsigned lanes[$];
  cfg_debug = 1;
  if (preview == null) return;
  lanes.push_back(4);
  lanes.push_back(9);
  for (int j = Cols - 1; j >= 1 && col < 0 && preview.cfg[0].z > 9; j--) begin
    if (column_used(preview, 0, j) && forward_changes(preview, 0, j, lanes)) col = j;
  end
  if (col < 0) begin
    tb_error("X has no used column after column 0 in which lanes 4 and 9 change the forward");
    return;
  end
  tb_note($sformatf("double error in round 1 of the column %0d best word of X at the commit read of window 5",
                    col));
  fork
    begin
      wait_running();
      sb.allow_store_err(0, 5, 1);
      flip_over_commit(StoreBest, 0, 5, col, flip_bits(64 * 1 + 4, 64 * 1 + 9), '0, addr);
    end
  join_none
  run_case(tcase);
  check_store_report(0, 1, StoreBest, addr, 1);
  check_flagged(0, 5, 1);
  expect_forward(0, 5);
endtask

// Two check bits of one segment, so the data reads as it was written
task automatic test_store_err_fifo();
  kao_tb_case tcase = open_case("bb72_x");
  int addr;
  cfg_debug = 1;
  tb_note("double error in the FIFO word of X round 9, held by windows 1 and 2");
  fork
    begin
      wait_running();
      sb.allow_store_err(0, 1, 1);
      sb.allow_store_err(0, 2, 1);
      wait_fifo_write(9, 0, addr);
      if (addr >= 0) flip_store(StoreFifo, addr, flip_bits(SynDataW, SynDataW + 1));
    end
  join_none
  run_case(tcase);
  check_store_report(0, 2, StoreFifo, addr, 2);
  check_flagged(0, 1, 2);
endtask

// Two data bits of one segment, so both windows that load the round decode it as read
task automatic test_store_err_fifo_data();
  kao_tb_case tcase = open_case("bb72_x");
  int addr;
  logic [DetW-1:0] flip = DetW'(flip_bits(3, 10));
  cfg_debug = 1;
  tb_note("double error in data bits 3 and 10 of the FIFO word of X round 9, held by windows 1 and 2");
  fork
    begin
      wait_running();
      sb.allow_store_err(0, 1, 1);
      sb.allow_store_err(0, 2, 1);
      sb.flip_round(0, 9, flip);
      wait_fifo_write(9, 0, addr);
      if (addr >= 0) flip_store(StoreFifo, addr, flip_bits(3, 10));
    end
  join_none
  run_case(tcase);
  if (tcase == null) return;
  if ((flip[Lanes-1:0] & model.lane_mask(0)) != flip[Lanes-1:0] || model.cfg[0].beats[0] == 0) begin
    tb_error("the flipped detectors of X are not decoded, so the flip cannot show");
  end
  check_store_report(0, 2, StoreFifo, addr, 2);
  check_flagged(0, 1, 2);
endtask

// A double error in a mask word flags the window whose commit read found it. The commit read
// takes the columns in order, so column 11 is read last in every image. Its lane must commit a 1
// in the flagged window, which needs an image that uses column 11, except in the final window,
// which is skipped and commits nothing. In full_size only Z commits faults in column 11 before
// its last window.
task automatic test_store_err_obs(bit ring_on, bit last_window);
  kao_tb_case tcase = open_case(last_window ? "bb72_x" : "full_size");
  kao_model preview;
  int addr;
  int unsigned basis = last_window ? 1 : 0;
  int unsigned col = Cols - 1;
  int k = last_window ? 9 : -1;
  int unsigned q = 0;
  int unsigned found_col;
  int unsigned lane = 2;
  logic [ObsW-1:0] mask_flip = ObsW'(16'h0208);
  cfg_debug = 1;
  if (!ring_on) cfg_ring_size = 0;

  // Choose the first window, X before Z, that commits a 1 in the last column and is not the last
  if (!last_window) begin
    preview = preview_case(tcase);
    if (preview == null) return;
    for (int unsigned candidate = 0; candidate < Bases && k < 0; candidate++) begin
      for (int unsigned window = 1; window + 1 < preview.windows[candidate].size() && k < 0;
           window++) begin
        if (committed_one(preview, candidate, window, col, col, q, found_col, lane)) begin
          basis = candidate;
          k = window;
        end
      end
    end
    if (k < 0) begin
      tb_error($sformatf("no window before the last of its basis commits a 1 in column %0d", col));
      return;
    end
  end
  tb_note($sformatf("double error in lane %0d of the column %0d mask word of basis %0d over window %0d, ring %0s",
                    lane, col, basis, k, ring_on ? "on" : "off"));
  fork
    begin
      wait_running();
      sb.allow_store_err(basis, k, 1);
      model.flip_obs(basis[0], col, lane, mask_flip);
      flip_over_commit(StoreObs, basis, k, col, flip_bits(16 * lane + 3, 16 * lane + 9), '0,
                       addr);
    end
  join_none
  run_case(tcase);
  if (tcase == null) return;
  check_store_report(0, 1, StoreObs, addr, 1);
  check_flagged(basis, k, 1);
  if (sb.windows[basis].size() > k && sb.windows[basis][k].beats[0][30] != last_window) begin
    tb_error($sformatf("basis %0d window %0d: final flag %0b", basis, k,
                       sb.windows[basis][k].beats[0][30]));
  end
  if (!last_window) check_frames_as_read(basis, k, col, lane);
endtask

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

// A posterior sign flipped after convergence, before the solution pass reads it. The flipped lane
// holds a committed 1, so the false solution is lighter and stays the best when a restart leg finds
// the true one, and its forward is not zero.
task automatic test_store_err_post();
  kao_tb_case tcase = open_case("bb72_x");
  kao_model preview = preview_case(tcase);
  int unsigned bank;
  int unsigned reads = 1;
  int unsigned order[$];
  int unsigned set;
  int unsigned k = 0;
  int unsigned candidate_cols[$];
  int unsigned candidate_lanes[$];
  int col = -1;
  int lane = -1;
  bit found;
  cfg_debug = 1;
  if (preview == null) return;

  // Collect the committed 1s of round 1 whose loss changes the forward
  for (int unsigned window = 2; window + 1 < preview.windows[0].size() &&
       candidate_cols.size() == 0; window++) begin
    if (preview.solution_count(0, window) <= 0) continue;
    for (int unsigned j = 0; j < Cols; j++) begin
      if (!column_used(preview, 0, j)) continue;
      for (int unsigned c = 0; c < preview.cfg[0].z; c++) begin
        int unsigned lanes[$];
        if (!preview.windows[0][window].hard[1][j][c]) continue;
        lanes.push_back(c);
        if (!forward_changes(preview, 0, j, lanes)) continue;
        candidate_cols.push_back(j);
        candidate_lanes.push_back(c);
        k = window;
      end
    end
  end
  if (candidate_cols.size() == 0) begin
    tb_error("no converged X window from window 2 on commits a 1 in round 1 that the forward shows");
    return;
  end
  tb_note($sformatf("parity error in a posterior of round 1 of X window %0d, flipped at its first solution pass",
                    k));
  fork
    begin
      wait_running();
      sb.allow_store_err(0, k, 1);
      for (int unsigned window = 0; window <= k; window++) begin
        wait_pass(0, BeatInject, 0, found);

        // Take the candidate whose column comes last in the injection order
        if (window == 0 && found) begin
          follow_pass(0, BeatInject, order, set);
          foreach (order[index]) begin
            foreach (candidate_cols[candidate]) begin
              if (candidate_cols[candidate] == order[index]) begin
                col = candidate_cols[candidate];
                lane = candidate_lanes[candidate];
              end
            end
          end
        end
        @(negedge clk_i);
      end
      wait_pass(0, BeatSolve, 0, found);
      if (found && col >= 0) begin
        bank = (model.cfg[0].bank[col] + 1) % Slots;
        flip_bank(bank, col, flip_bits(8 * lane + 7));
        tb_note($sformatf("sign of lane %0d flipped in bank %0d word %0d (column %0d)", lane, bank,
                          col, col));

        // A restart injection of the window reads the word once more before it rewrites it
        do @(negedge clk_i); while (!pass_first(0, BeatInject, 0) && !pass_first(0, BeatInject, 1));
        if (u_dut.u_sched.beat_o.restart) reads = 2;
        tb_note($sformatf("the word is read %0d times before it is rewritten", reads));
      end
    end
  join_none
  run_case(tcase);
  if (tcase == null) return;
  if (col < 0) begin
    tb_error("the posterior flip was not placed");
    return;
  end
  expect_decoded(0, k);
  check_store_report(0, reads, StorePost, (bank << 9) | col, 1);
  check_flagged(0, k, 1);
  expect_forward(0, k);
endtask

// A message read by a later iteration of leg 0. An iteration that was abandoned after a
// converged verdict may or may not flag the window, so the flag is required only when the model's
// leg 0 ran that iteration.
task automatic test_store_err_msg();
  kao_tb_case tcase = open_case("bb72_x");
  int unsigned window = 0;
  int unsigned layer = 0;
  int unsigned iteration = 0;
  bit leg0 = 0;
  bit done = 0;
  cfg_debug = 1;
  tb_note("parity error in the message word of the first layer of X window 1 or later, at an iteration after the first");
  fork
    begin
      wait_running();
      while (!done) begin
        @(negedge clk_i);
        if (pass_first(0, BeatInject, 0)) begin
          window++;
          iteration = 0;
          leg0 = 1;
        end else if (pass_first(0, BeatInject, 1)) begin
          leg0 = 0;
        end else if (u_dut.u_sched.beat_o.valid && u_dut.u_sched.beat_o.ctx == 1'b0 &&
                     u_dut.u_sched.beat_o.kind == BeatLayer && u_dut.u_sched.beat_o.first &&
                     u_dut.u_sched.beat_o.iter_first) begin
          iteration++;
          if (leg0 && window >= 2 && !u_dut.u_sched.beat_o.zero_msg) begin
            layer = u_dut.u_sched.beat_o.layer;
            sb.allow_store_err(0, window - 1);
            u_dut.u_msg.u_store.flip(layer, MsgStoreW'(flip_bits(47 * 2 + 3)));
            tb_note($sformatf("message word %0d flipped at iteration %0d of leg 0 of X window %0d",
                              layer, iteration, window - 1));
            done = 1;
          end
        end
      end
    end
  join_none
  run_case(tcase);
  if (window >= 1) expect_decoded(0, window - 1);
  check_store_report(0, 1, StoreMsg, layer, sb.count_store_err);
  if (sb.count_store_err > 1) tb_error($sformatf("%0d windows flagged", sb.count_store_err));
  if (window >= 1 && sb.windows[0].size() >= window) begin
    kao_window_state state = model.windows[0][window-1];
    bit flagged = sb.windows[0][window-1].beats[0][11];
    if (!flagged && (state.leg_iterations.size() == 0 || state.leg_iterations[0] >= iteration)) begin
      tb_error($sformatf("X window %0d: not flagged, but leg 0 ran iteration %0d that read the word",
                         window - 1, iteration));
    end
    tb_note($sformatf("X window %0d: STORE_ERR %0b", window - 1, flagged));
  end
endtask

// Two check bits of one segment of a prior word, read once by the leg-0 injection of X window 2
task automatic test_store_err_prior();
  kao_tb_case tcase = open_case("bb72_x");
  int addr;
  cfg_debug = 1;
  tb_note("double error in a prior word over the leg-0 injection of X window 2");
  fork
    begin
      wait_running();
      sb.allow_store_err(0, 2, 1);
      flip_over_injection(StorePrior, 0, 0, 1, flip_bits(PriorWordW, PriorWordW + 1), addr);
    end
  join_none
  run_case(tcase);
  expect_decoded(0, 2);
  check_store_report(0, 1, StorePrior, addr, 1);
  check_flagged(0, 2, 1);
endtask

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

// The same in a strength word, read once by the second restart injection of Z
task automatic test_store_err_strength();
  kao_tb_case tcase = open_case("bb72_x");
  int addr;
  int window = -1;
  cfg_debug = 1;
  tb_note("double error in a strength word over the second restart injection of Z");
  fork
    begin
      wait_running();
      fork
        flip_over_injection(StoreStrength, 1, 1, 1, flip_bits(StrengthWordW, StrengthWordW + 1),
                            addr);
        follow_restarts(1, 2, window);
      join
    end
  join_none
  run_case(tcase);
  if (window < 0) begin
    tb_error("the flipped restart injection was not matched to a window");
    return;
  end
  expect_decoded(1, window);
  check_store_report(0, 1, StoreStrength, addr, 1);
  check_flagged(1, window, 1);
endtask

// Log the line-store accesses of kao_post as the wrapper ports present them
tb_write_t line_post_writes[$];
tb_write_t line_post_reads[$];
tb_write_t line_msg_writes[$];
tb_write_t line_msg_reads[$];

always @(posedge u_dut.u_post.u_line_post.clk_i) begin
  if (!rst_ni) begin
    line_post_writes.delete();
    line_post_reads.delete();
  end else begin
    if (u_dut.u_post.u_line_post.we_i) begin
      line_post_writes.push_back('{cycle, int'(u_dut.u_post.u_line_post.waddr_i)});
    end
    if (u_dut.u_post.u_line_post.re_i) begin
      line_post_reads.push_back('{cycle, int'(u_dut.u_post.u_line_post.raddr_i)});
    end
  end
end

always @(posedge u_dut.u_post.u_line_msg.clk_i) begin
  if (!rst_ni) begin
    line_msg_writes.delete();
    line_msg_reads.delete();
  end else begin
    if (u_dut.u_post.u_line_msg.we_i) begin
      line_msg_writes.push_back('{cycle, int'(u_dut.u_post.u_line_msg.waddr_i)});
    end
    if (u_dut.u_post.u_line_msg.re_i) begin
      line_msg_reads.push_back('{cycle, int'(u_dut.u_post.u_line_msg.raddr_i)});
    end
  end
end

task automatic flip_line_words(store_e store, bit skip[int], logic [FlipW-1:0] mask);
  for (int unsigned address = 0; address < 32; address++) begin
    if (skip.exists(address)) continue;
    if (store == StoreLinePost) begin
      u_dut.u_post.u_line_post.flip(address, LinePostStoreW'(mask));
    end else begin
      u_dut.u_post.u_line_msg.flip(address, LineMsgStoreW'(mask));
    end
  end
endtask

// Flip one parity bit in every word of a line store for 16 cycles, from 4 cycles after the first
// layer beat of an iteration of X window 2. That beat wrote its words before the flip and reads
// them after it, so at least one read fails. A beat that writes a word in the interval renews its
// parity, and the restore skips that word, because flipping it again would break it.
task automatic flip_line_store(store_e store, logic [FlipW-1:0] mask, output int windows[Bases],
                               output bit addresses[int]);
  longint unsigned start = cycle;
  longint unsigned flipped;
  int unsigned starts[Bases] = '{default: 0};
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
    found = starts[0] >= 3 && u_dut.u_sched.beat_o.valid && u_dut.u_sched.beat_o.ctx == 1'b0 &&
        u_dut.u_sched.beat_o.kind == BeatLayer && u_dut.u_sched.beat_o.first &&
        u_dut.u_sched.beat_o.iter_first;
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
  flip_line_words(store, skip, mask);
  tb_note($sformatf("line store %0d: parity flipped in every word at cycle %0d, in flight %0d and %0d",
                    store, flipped, windows[0], windows[1]));
  repeat (16) @(negedge clk_i);
  if (store == StoreLinePost) begin
    foreach (line_post_writes[index]) begin
      if (line_post_writes[index].cycle + 2 >= flipped) skip[line_post_writes[index].addr] = 1;
    end
  end else begin
    foreach (line_msg_writes[index]) begin
      if (line_msg_writes[index].cycle + 2 >= flipped) skip[line_msg_writes[index].addr] = 1;
    end
  end
  flip_line_words(store, skip, mask);
  tb_note($sformatf("%0d words restored at cycle %0d, %0d rewritten in between", 32 - skip.size(),
                    cycle, skip.size()));

  // Keep the addresses read while a flip could be seen
  repeat (8) @(negedge clk_i);
  if (store == StoreLinePost) begin
    foreach (line_post_reads[index]) begin
      if (line_post_reads[index].cycle + 2 >= flipped) addresses[line_post_reads[index].addr] = 1;
    end
  end else begin
    foreach (line_msg_reads[index]) begin
      if (line_msg_reads[index].cycle + 2 >= flipped) addresses[line_msg_reads[index].addr] = 1;
    end
  end
endtask

// Parity errors in a line store of kao_post, whose index the testbench cannot follow
task automatic test_store_err_line(store_e store);
  kao_tb_case tcase = open_case("bb72_x");
  int windows[Bases];
  bit addresses[int];
  logic [ApbDataW-1:0] value;
  int addr = -1;
  int unsigned allowed = 0;
  int unsigned data_width = store == StoreLinePost ? LinePostDataW : LineMsgDataW;
  cfg_debug = 1;
  tb_note($sformatf("parity error in every word of line store %0d for 16 cycles in X window 2",
                    store));
  fork
    begin
      wait_running();
      flip_line_store(store, flip_bits(data_width), windows, addresses);
    end
  join_none
  run_case(tcase);
  foreach (windows[ctx]) begin
    if (windows[ctx] >= 0) begin
      expect_decoded(ctx, windows[ctx]);
      allowed++;
    end
  end

  // Check that the log names a word read around the flip
  apb_read(RegEccLog, value);
  if (value[EccLogValid]) addr = int'(value[EccLogAddrLsb+:EccAddrW]);
  if (!addresses.exists(addr)) begin
    tb_error($sformatf("error log 0x%08h names no line word read during the flip", value));
  end
  check_store_report(0, 1, store, addr, sb.count_store_err, 1);
  if (sb.count_store_err > allowed) begin
    tb_error($sformatf("%0d windows flagged, at most %0d had beats in flight", sb.count_store_err,
                       allowed));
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
