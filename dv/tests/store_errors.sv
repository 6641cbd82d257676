// Store protection at the top level

`ifndef KAO_GATE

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

// Bit positions of one word to flip
typedef int unsigned tb_bits_t[$];

function automatic tb_bits_t flip_bits(int unsigned first, int second = -1);
  tb_bits_t bits = '{first};
  if (second >= 0) bits.push_back(second);
  return bits;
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
        StoreFifo: u_dut.u_ingress.u_fifo.flip_bit(addr, index);
        StorePrior: u_dut.u_relay.u_prior.flip_bit(addr, index);
        StoreStrength: u_dut.u_relay.u_strength.flip_bit(addr, index);
        StoreObs: u_dut.u_commit.u_obs_table.flip_bit(addr, index);
        StoreBest: begin
          case (flip_request_ram)
            0: u_dut.u_relay.g_context[0].g_store[0].u_store.flip_bit(addr, index);
            1: u_dut.u_relay.g_context[0].g_store[1].u_store.flip_bit(addr, index);
            2: u_dut.u_relay.g_context[1].g_store[0].u_store.flip_bit(addr, index);
            default: u_dut.u_relay.g_context[1].g_store[1].u_store.flip_bit(addr, index);
          endcase
        end
        StorePost: begin
          case (flip_request_ram)
            0: u_dut.u_post.g_bank[0].u_bank.flip_bit(addr, index);
            1: u_dut.u_post.g_bank[1].u_bank.flip_bit(addr, index);
            2: u_dut.u_post.g_bank[2].u_bank.flip_bit(addr, index);
            3: u_dut.u_post.g_bank[3].u_bank.flip_bit(addr, index);
            4: u_dut.u_post.g_bank[4].u_bank.flip_bit(addr, index);
            5: u_dut.u_post.g_bank[5].u_bank.flip_bit(addr, index);
            6: u_dut.u_post.g_bank[6].u_bank.flip_bit(addr, index);
            default: u_dut.u_post.g_bank[7].u_bank.flip_bit(addr, index);
          endcase
        end
        StoreMsg: u_dut.u_msg.u_store.flip_bit(addr, index);
        StoreLinePost: u_dut.u_post.u_line_post.flip_bit(addr, index);
        StoreLineMsg: u_dut.u_post.u_line_msg.flip_bit(addr, index);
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
                                   tb_bits_t bits, output int flipped_addr);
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
  if (store != StorePrior && store != StoreStrength) begin
    tb_error($sformatf("store %0d is not read by injection", store));
    return;
  end
  flip_word(store, 0, flipped_addr, bits);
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

// Store error tests
// Every test runs bb72_x with one injection alongside. The names that begin with ecc_ run in
// the operating mode and expect a corrected error. The others run in debug mode and expect a
// detected error, which flags the windows that read it.

// Results of the injection, kept for the checks after the run
int store_addr;
int store_window = -1;
int unsigned post_bank;
int unsigned post_reads = 1;
int unsigned msg_window;
int unsigned msg_layer;
int unsigned msg_iteration;
int line_windows[Bases];
bit line_addresses[int];

function automatic bit store_error_detected(string name);
  return name.substr(0, 2) != "ecc";
endfunction

function automatic store_e line_store_of(string name);
  return name == "store_err_line_post" ? StoreLinePost : StoreLineMsg;
endfunction

function automatic string store_error_note(string name);
  case (name)
    "ecc_fifo": return "single data-bit error in the FIFO word of X round 1, which is loaded once";
    "ecc_check_bit":
    return "single check-bit error in the FIFO word of X round 2, which is loaded once";
    "ecc_prior": return "single error in a prior word over the leg-0 injection of X window 2";
    "ecc_strength": return "single error in a strength word over the second restart injection of Z";
    "ecc_obs": return "single error in the column 11 mask word of X over the commit read of window 3";
    "ecc_solution":
    return "single errors in column 11 of both solution stores of Z over the commit read of window 3";
    "store_err_best":
    return "double error in round 1 of the column 11 best word of X at the commit read of window 5";
    "store_err_fifo": return "double error in the FIFO word of X round 9, held by windows 1 and 2";
    "store_err_obs", "store_err_obs_ring_off", "store_err_last": begin
      bit last_window = name == "store_err_last";
      return $sformatf("double error in the column 11 mask word of basis %0d over window %0d, ring %0s",
                       last_window, last_window ? 9 : 4,
                       name == "store_err_obs_ring_off" ? "off" : "on");
    end
    "store_err_post":
    return "parity error in a posterior of round 1 of X window 2, flipped at its first solution pass";
    "store_err_msg":
    return {"parity error in the message word of the first layer of X window 1 or later, ",
            "at an iteration after the first"};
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
  kao_tb_case tcase = open_case("bb72_x");
  cfg_debug = store_error_detected(name);
  if (name == "store_err_obs_ring_off") cfg_ring_size = 0;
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

    // One FIFO bit in the operating mode. In debug mode two check bits of one segment, so the
    // data reads as it was written.
    "ecc_fifo", "ecc_check_bit", "store_err_fifo": begin
      int unsigned round = 9;
      tb_bits_t bits = flip_bits(SynDataW, SynDataW + 1);
      if (name == "ecc_fifo") begin
        round = 1;
        bits  = flip_bits(3);
      end else if (name == "ecc_check_bit") begin
        round = 2;
        bits  = flip_bits(SynDataW + 2);
      end else begin
        sb.allow_store_err(0, 1, 1);
        sb.allow_store_err(0, 2, 1);
      end
      wait_fifo_write(round, 0, store_addr);
      if (store_addr >= 0) flip_store(StoreFifo, store_addr, bits);
    end

    // Prior words are read by the leg-0 injection of X window 2, strength words by the second
    // restart injection of Z
    "ecc_prior", "ecc_strength", "store_err_prior", "store_err_strength": begin
      bit strength = name == "ecc_strength" || name == "store_err_strength";
      store_e store = strength ? StoreStrength : StorePrior;
      int unsigned word_width = strength ? StrengthWordW : PriorWordW;
      tb_bits_t bits = flip_bits(strength ? 3 : 5);
      if (detected) bits = flip_bits(word_width, word_width + 1);
      if (name == "store_err_prior") sb.allow_store_err(0, 2, 1);
      if (name == "store_err_strength") begin
        fork
          flip_over_injection(store, 1, 1, 1, bits, store_addr);
          follow_restarts(1, 2, store_window);
        join
      end else begin
        flip_over_injection(store, strength, strength, 1, bits, store_addr);
      end
    end

    // A double error in the best word takes two data bits of round 1, so the window commits
    // them as read. A double error in the last column's mask word flags the window whose
    // commit read found it.
    "ecc_obs", "ecc_solution", "store_err_best", "store_err_obs", "store_err_obs_ring_off",
        "store_err_last": begin
      store_e store = StoreObs;
      int unsigned basis = 0;
      int unsigned k = 3;
      tb_bits_t bits;
      tb_bits_t candidate_bits;
      case (name)
        "ecc_obs": bits = flip_bits(16 * 3 + 4);
        "ecc_solution": begin
          store = StoreBest;
          basis = 1;
          bits = flip_bits(64 * 2 + 5);
          candidate_bits = flip_bits(64 * 1 + 7);
        end
        "store_err_best": begin
          store = StoreBest;
          k = 5;
          bits = flip_bits(64 * 1 + 4, 64 * 1 + 9);
        end
        default: begin
          basis = name == "store_err_last";
          k = basis ? 9 : 4;
          bits = flip_bits(16 * 2 + 3, 16 * 3 + 9);
        end
      endcase
      if (detected) sb.allow_store_err(basis, k, 1);
      if (detected && store == StoreObs) begin
        model.flip_obs(basis[0], Cols - 1, 2, 16'h1 << 3);
        model.flip_obs(basis[0], Cols - 1, 3, 16'h1 << 9);
      end
      flip_over_commit(store, basis, k, Cols - 1, bits, candidate_bits, store_addr);
    end

    // A posterior sign flipped after convergence, before the solution pass reads it
    "store_err_post": begin
      bit found;
      sb.allow_store_err(0, 2, 1);
      for (int unsigned window = 0; window < 3; window++) begin
        wait_pass(0, BeatInject, 0, found);
        @(negedge clk_i);
      end
      wait_pass(0, BeatSolve, 0, found);
      if (found) begin
        post_bank = (model.cfg[0].bank[Cols-1] + 1) % Slots;
        flip_word(StorePost, post_bank, Cols - 1, flip_bits(8 * 4 + 7));
        tb_note($sformatf("sign of lane 4 flipped in bank %0d word %0d", post_bank, Cols - 1));

        // A restart injection of the window reads the word once more before it rewrites it
        do @(negedge clk_i); while (!pass_first(0, BeatInject, 0) && !pass_first(0, BeatInject, 1));
        if (u_dut.u_sched.beat_o.restart) post_reads = 2;
        tb_note($sformatf("the word is read %0d times before it is rewritten", post_reads));
      end
    end

    // A message read by a later iteration of leg 0
    "store_err_msg": begin
      bit leg0 = 0;
      bit done = 0;
      while (!done) begin
        @(negedge clk_i);
        if (pass_first(0, BeatInject, 0)) begin
          msg_window++;
          msg_iteration = 0;
          leg0 = 1;
        end else if (pass_first(0, BeatInject, 1)) begin
          leg0 = 0;
        end else if (u_dut.u_sched.beat_o.valid && u_dut.u_sched.beat_o.ctx == 1'b0 &&
                     u_dut.u_sched.beat_o.kind == BeatLayer && u_dut.u_sched.beat_o.first &&
                     u_dut.u_sched.beat_o.iter_first) begin
          msg_iteration++;
          if (leg0 && msg_window >= 2 && !u_dut.u_sched.beat_o.zero_msg) begin
            msg_layer = u_dut.u_sched.beat_o.layer;
            sb.allow_store_err(0, msg_window - 1);
            flip_word(StoreMsg, 0, msg_layer, flip_bits(47 * 2 + 3));
            tb_note($sformatf("message word %0d flipped at iteration %0d of leg 0 of X window %0d",
                              msg_layer, msg_iteration, msg_window - 1));
            done = 1;
          end
        end
      end
    end

    // Parity errors in a line store of kao_post, whose index the testbench cannot follow
    "store_err_line_post", "store_err_line_msg": begin
      store_e store = line_store_of(name);
      flip_line_store(store, store == StoreLinePost ? LinePostDataW : LineMsgDataW, line_windows,
                      line_addresses);
    end

    default: tb_error($sformatf("no store error test %s", name));
  endcase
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
    "store_err_fifo": begin
      store = StoreFifo;
      uncorrectable = 2;
      flagged = 2;
      flag_first = 1;
      flag_count = 2;
    end
    "ecc_prior", "store_err_prior": begin
      store = StorePrior;
      flag_first = 2;
      expect_decoded(0, 2);
    end
    "ecc_strength": store = StoreStrength;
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
    "ecc_obs": store = StoreObs;
    "store_err_obs", "store_err_obs_ring_off", "store_err_last": begin
      store = StoreObs;
      flag_basis = name == "store_err_last";
      flag_first = flag_basis ? 9 : 4;
    end
    "ecc_solution": store = StoreBest;
    "store_err_best": begin
      store = StoreBest;
      flag_first = 5;
    end
    "store_err_post": begin
      store = StorePost;
      addr = (post_bank << 9) | (Cols - 1);
      uncorrectable = post_reads;
      flag_first = 2;
      expect_decoded(0, 2);
    end
    "store_err_msg": begin
      store = StoreMsg;
      addr = msg_layer;
      flagged = sb.count_store_err;
      flag_count = 0;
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

  // Check the final flag of the flagged window
  if (store == StoreObs && detected && sb.windows[flag_basis].size() > flag_first &&
      sb.windows[flag_basis][flag_first].beats[0][30] != (name == "store_err_last")) begin
    tb_error($sformatf("basis %0d window %0d: final flag %0b", flag_basis, flag_first,
                       sb.windows[flag_basis][flag_first].beats[0][30]));
  end

  // An iteration that was abandoned after a converged verdict may or may not flag the window,
  // so the flag is required only when the leg 0 of the model ran that iteration
  if (name == "store_err_msg") begin
    if (sb.count_store_err > 1) tb_error($sformatf("%0d windows flagged", sb.count_store_err));
    if (msg_window >= 1 && sb.windows[0].size() >= msg_window) begin
      kao_window_state state = model.windows[0][msg_window-1];
      bit flagged_window = sb.windows[0][msg_window-1].beats[0][11];
      if (!flagged_window &&
          (state.leg_iterations.size() == 0 || state.leg_iterations[0] >= msg_iteration)) begin
        tb_error($sformatf("X window %0d: not flagged, but leg 0 ran iteration %0d that read the word",
                           msg_window - 1, msg_iteration));
      end
      tb_note($sformatf("X window %0d: STORE_ERR %0b", msg_window - 1, flagged_window));
    end
  end

  // Only the windows with beats in flight may be flagged
  if (line_test && sb.count_store_err > allowed) begin
    tb_error($sformatf("%0d windows flagged, at most %0d had beats in flight", sb.count_store_err,
                       allowed));
  end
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

// Check the flags, forwards and escalations of the flagged windows of a basis
task automatic check_flagged(int unsigned basis, int unsigned first, int unsigned count);
  int unsigned forwards = 0;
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
    if (want && !status[30]) forwards++;
    tb_note($sformatf("basis %0d window %0d: status 0x%08h%0s", basis, k, status,
                      !status[11] ? "" : status[30] ? ", flagged and final, forwards nothing" :
                      ", flagged, forwards its residual"));
  end
  if (model.forward_count() < forwards) begin
    tb_error($sformatf("the model forwards %0d residuals, fewer than the %0d flagged windows",
                       model.forward_count(), forwards));
  end
endtask

`endif
