// Correlated mode outcomes, store errors and long runs

// Relay state of block 0 reached by path
`define KAO_TB_CORR_COND(ctx) u_dut.u_relay.u_corr.g_cond[ctx].u_store
`define KAO_TB_CORR_BEST_PTR u_dut.u_relay.best_ptr_q
`define KAO_TB_CORR_XCHG_REQ u_dut.xchg_req
`define KAO_TB_CORR_XCHG_DONE u_dut.xchg_done
`define KAO_TB_CORR_XCHG_COPY u_dut.xchg_copy
`define KAO_TB_CORR_BEAT u_dut.u_sched.beat_o

// Check that a partner D1 sets paired columns of the receiver only in rounds outside the given
// range, and at least once there
function automatic bit paired_only_outside(kao_window_state partner, int unsigned receiver_basis,
                                           int unsigned first_shared, int unsigned last_shared);
  bit outside = 0;
  for (int q = 0; q < WinRounds; q++) begin
    for (int j = 0; j < Cols; j++) begin
      int p = model.cfg[receiver_basis].partner[j];
      logic [Lanes-1:0] bits;
      if (p < 0) continue;
      bits = partner.first_hard[q][p] & model.lane_mask(receiver_basis);
      if (bits == '0) continue;
      if (q >= int'(first_shared) && q <= int'(last_shared)) return 0;
      outside = 1;
    end
  end
  return outside;
endfunction

// Check that a partner D1 sets no paired column of the receiver in any round
function automatic bit paired_none(kao_window_state partner, int unsigned receiver_basis);
  for (int q = 0; q < WinRounds; q++) begin
    for (int j = 0; j < Cols; j++) begin
      int p = model.cfg[receiver_basis].partner[j];
      if (p >= 0 && (partner.first_hard[q][p] & model.lane_mask(receiver_basis)) != '0) return 0;
    end
  end
  return 1;
endfunction

// Judge one window against the outcome that a test asks for
function automatic bit corr_outcome_met(string name, int unsigned basis, int unsigned k,
                                        output string text);
  kao_window_state w = model.windows[basis][k];
  kao_window_state partner = null;
  logic [31:0] status = sb.windows[basis][k].beats[0];
  bit correlated = status[10];
  bit converged = status[25];
  int held = w.held;
  text = "";
  if (k < model.windows[!basis].size()) partner = model.windows[!basis][k];
  case (name)
    "corr_lower": begin
      text = $sformatf("W2 %0d below W1' %0d", w.weight_second, w.weight_first);
      return w.phase2_outcome == Phase2Lower && correlated && converged &&
          w.weight_second < w.weight_first;
    end
    "corr_kept": begin
      text = $sformatf("W2 %0d, W1' %0d", w.weight_second, w.weight_first);
      return w.phase2_outcome == Phase2NotLower && !correlated && w.first_solutions > 0 &&
          w.weight_second >= w.weight_first;
    end
    "corr_rescue": begin
      text = "phase 1 found no solution";
      return w.phase2_outcome == Phase2Rescue && correlated && converged && w.first_solutions == 0;
    end
    "corr_cap": begin
      text = $sformatf("%0d phase-2 iterations", w.phase2_iterations);
      return w.phase2_outcome == Phase2Cap && !correlated && w.phase2_iterations == model.corr_cap;
    end
    "corr_skip_zero_partner": begin
      text = "the partner window is all-zero";
      return w.no_phase2 == NoPhase2TokenAllZero && partner != null && partner.skipped &&
          sb.windows[!basis][k].beats[0][29];
    end
    "corr_skip_no_paired": begin
      text = "the partner D1 sets no paired column";
      return w.no_phase2 == NoPhase2TokenNoPaired && partner != null && !partner.skipped &&
          paired_none(
          partner, basis
      );
    end
    "corr_skip_readout": begin
      text = "readout window of the memory basis";
      return w.no_phase2 == NoPhase2NoPartner && basis == model.mem_basis && status[30] &&
          k >= sb.windows[!basis].size();
    end
    "corr_skip_unequal": begin
      if (partner == null) return 0;
      text = $sformatf("the window holds %0d rounds, its partner %0d", held, partner.held);
      return w.no_phase2 == NoPhase2TokenNoPaired && held != partner.held && paired_only_outside(
          partner, basis, (k == 0) ? 1 : 0, ((held < partner.held) ? held : partner.held) - 1
      );
    end
    "corr_skip_round0": begin
      if (partner == null) return 0;
      text = "the partner D1 sets paired columns in round 0 only";
      return k == 0 && w.no_phase2 == NoPhase2TokenNoPaired && paired_only_outside(
          partner, basis, 1, WinRounds - 1
      );
    end
    default: return 0;
  endcase
endfunction

function automatic string corr_outcome_case(string name);
  case (name)
    "corr_lower", "corr_cap": return "corr_bb72";
    "corr_kept": return "corr_hgp_z";
    "corr_rescue", "corr_skip_no_paired": return "corr_hgp";
    "corr_skip_zero_partner": return "corr_bb72_quiet";
    "corr_skip_readout", "corr_skip_unequal": return "corr_bb72_z";
    "corr_skip_round0": return "corr_round0";
    default: return "";
  endcase
endfunction

// Run a case chosen for one outcome and require at least one window with it, in agreement with
// the case notes. corr_kept runs in the operating mode, the others in debug mode.
task automatic test_corr_outcome(string name);
  kao_tb_case tcase = open_case(corr_outcome_case(name));
  int unsigned ends[Phase2Cut+1];
  int unsigned reasons[NoPhase2BothCuts+1];
  int unsigned found = 0;
  string kinds[Bases][$];
  if (tcase == null) return;
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    if (!corr_notes(tcase, basis, kinds[basis])) begin
      tb_error($sformatf("%s: no phase2 line of basis %0d in the case notes", tcase.dir, basis));
      return;
    end
  end
  tb_note($sformatf("%s: running %s", name, corr_outcome_case(name)));
  cfg_debug = name != "corr_kept";
  run_case(tcase);
  corr_tally(ends, reasons);
  corr_report(ends, reasons);

  // Find the windows with the outcome
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    for (int unsigned k = 0; k < model.windows_predicted(basis[0]); k++) begin
      string text;
      string seen;
      if (k >= sb.windows[basis].size()) continue;
      if (!corr_outcome_met(name, basis, k, text)) continue;
      found++;
      tb_note(
          $sformatf(
          "basis %0d window %0d: %s, status 0x%08h", basis, k, text, sb.windows[basis][k].beats[0]
          ));
      if (k >= kinds[basis].size() || !corr_kind_matches(basis, k, kinds[basis][k], seen)) begin
        tb_error($sformatf(
                 "basis %0d window %0d: %s from the beats, the case notes differ", basis, k, seen));
      end
    end
  end
  if (found == 0) tb_error($sformatf("%s: no window of %s has the outcome", name, tcase.dir));
  else tb_note($sformatf("%s: %0d windows with the outcome", name, found));
endtask

// Pick one of two words for a message
function automatic string corr_word(bit choice, string chosen, string other);
  if (choice) return chosen;
  return other;
endfunction

// Random Y-correlated stream with the mode set, in either output mode
task automatic test_corr_long(string name, bit debug);
  kao_tb_case tcase = open_case(name, 1);
  int unsigned ends[Phase2Cut+1];
  int unsigned reasons[NoPhase2BothCuts+1];
  if (tcase == null) return;
  cfg_debug = debug;
  tb_note($sformatf(
          "%s: %0d beats, %s mode", name, tcase.lines.size(), corr_word(debug, "debug", "operating")
          ));
  run_case(tcase);
  corr_tally(ends, reasons);
  corr_report(ends, reasons);
  if (!model.corr_mode) tb_error("the model did not take correlated mode from the image");
  if (counters[CntCorrLegs] == 0) tb_error("no phase 2 ran in the whole stream");
  if (counters[CntCorrWins] == 0) tb_error("no window committed a phase-2 decision");
  if (sb.mismatches != 0) tb_error($sformatf("%0d model mismatches", sb.mismatches));
endtask

`ifndef KAO_GATE
`ifdef KAO_TB_CORR_RTL

// Store errors in correlated mode

localparam int unsigned CorrPriorLambda1Lsb = 384;
localparam int unsigned CorrPriorCheckLsb = 768;
localparam int unsigned CorrSolutionCheckLsb = 512;

int corr_store_basis;
int corr_store_window;
int corr_store_col;
int corr_store_lane;
int corr_store_round;
int corr_store_addr;
int unsigned corr_store_reads;
bit corr_flip_done;

// Match the first beat of a leg-0 or a phase-2 injection pass of a context
function automatic bit corr_inject_first(int unsigned ctx, bit phase2);
  return `KAO_TB_CORR_BEAT.valid && `KAO_TB_CORR_BEAT.ctx == ctx[0] &&
      `KAO_TB_CORR_BEAT.kind == BeatInject && `KAO_TB_CORR_BEAT.first &&
      !`KAO_TB_CORR_BEAT.restart && `KAO_TB_CORR_BEAT.corr == phase2;
endfunction

// Wait for the nth injection pass of a kind of a context, counted from 0
task automatic corr_wait_inject(int unsigned ctx, bit phase2, int unsigned nth, output bit found);
  longint unsigned start = cycle;
  int unsigned seen = 0;
  found = 0;
  while (!found && cycle < start + InjectWait) begin
    @(negedge clk_i);
    if (corr_inject_first(ctx, phase2)) begin
      if (seen == nth) found = 1;
      seen++;
    end
  end
  if (!found) begin
    tb_error($sformatf(
             "no %s injection %0d of context %0d", corr_word(phase2, "phase-2", "leg-0"), nth, ctx
             ));
  end
endtask

// Count the windows of a basis up to k that decode, to find the pass of window k
function automatic int unsigned corr_decoded_before(kao_model source, int unsigned basis,
                                                    int unsigned k, bit phase2);
  int unsigned count = 0;
  for (int unsigned window = 0; window < k; window++) begin
    kao_window_state w = source.windows[basis][window];
    if (phase2 ? w.phase2 : !w.skipped) count++;
  end
  return count;
endfunction

// Hold a flip of a prior or conditioning word over one injection pass of a context, then
// restore it
task automatic corr_flip_over_pass(store_e store, int unsigned ctx, bit phase2, int unsigned nth,
                                   int unsigned addr, tb_bits_t bits);
  bit found;
  int unsigned columns[$];
  int unsigned set;
  corr_wait_inject(ctx, phase2, nth, found);
  if (!found) return;
  fork
    follow_pass(ctx, BeatInject, columns, set);
    flip_word(store, 0, addr, bits);
  join
  corr_flip_done = 1;
  tb_note($sformatf(
          "store %0d word 0x%03h flipped at bits %p over %s injection %0d of context %0d",
          store,
          addr,
          bits,
          corr_word(
              phase2, "phase-2", "leg-0"
          ),
          nth,
          ctx
          ));
  repeat (8) @(negedge clk_i);
  flip_word(store, 0, addr, bits);
endtask

// Flip a conditioning word from the phase-2 injection of a window to its commit read. The word
// is rewritten only by the next copy into the context, which comes after that commit.
task automatic corr_flip_cond(int unsigned ctx, int unsigned nth, int unsigned col, tb_bits_t bits);
  bit found;
  int unsigned columns[$];
  int unsigned set;
  int unsigned cursor;
  longint unsigned start;
  bit committing = 0;
  corr_wait_inject(ctx, 1, nth, found);
  if (!found) return;
  fork
    follow_pass(ctx, BeatInject, columns, set);
    begin
      case (ctx)
        0: `KAO_TB_CORR_COND(0).flip_bit(col, bits[0]);
        default: `KAO_TB_CORR_COND(1).flip_bit(col, bits[0]);
      endcase
      if (bits.size() > 1) begin
        case (ctx)
          0: `KAO_TB_CORR_COND(0).flip_bit(col, bits[1]);
          default: `KAO_TB_CORR_COND(1).flip_bit(col, bits[1]);
        endcase
      end
    end
  join
  cursor = solution_reads.size();
  corr_flip_done = 1;
  tb_note($sformatf(
          "conditioning word %0d of context %0d flipped at bits %p over phase-2 injection %0d",
          col,
          ctx,
          bits,
          nth
          ));

  // Restore at the commit read, the first solution-store read after the injection pass
  start = cycle;
  while (!committing && cycle < start + InjectWait) begin
    @(negedge clk_i);
    while (cursor < solution_reads.size()) begin
      if (solution_reads[cursor].ctx == ctx && solution_reads[cursor].addr == 0) committing = 1;
      cursor++;
    end
  end
  if (!committing) tb_error($sformatf("no commit read of context %0d after phase 2", ctx));
  foreach (bits[position]) begin
    case (ctx)
      0: `KAO_TB_CORR_COND(0).flip_bit(col, bits[position]);
      default: `KAO_TB_CORR_COND(1).flip_bit(col, bits[position]);
    endcase
  end
  tb_note("conditioning word restored at the commit read");
endtask

// Flip a best-store word of the sender when its copy starts and restore it at xchg_done
task automatic corr_flip_copy(int unsigned ctx, int unsigned nth, int unsigned col, tb_bits_t bits);
  longint unsigned start = cycle;
  int unsigned seen = 0;
  bit previous = 0;
  bit found = 0;
  int unsigned best;
  while (!found && cycle < start + InjectWait) begin
    @(negedge clk_i);
    if (`KAO_TB_CORR_XCHG_REQ[ctx] && !previous) begin
      if (seen == nth) found = 1;
      seen++;
    end
    previous = `KAO_TB_CORR_XCHG_REQ[ctx];
  end
  if (!found) begin
    tb_error($sformatf("no copy request %0d of context %0d", nth, ctx));
    return;
  end
  best = `KAO_TB_CORR_BEST_PTR[ctx];
  corr_store_addr = 32 * ctx + 16 * best + col;
  flip_word(StoreBest, 2 * ctx + best, col, bits);
  corr_flip_done = 1;
  tb_note($sformatf(
          "best word %0d of context %0d (store %0d) flipped at bits %p at copy request %0d",
          col,
          ctx,
          best,
          bits,
          nth
          ));
  while (!`KAO_TB_CORR_XCHG_DONE[ctx] && cycle < start + InjectWait) @(negedge clk_i);
  if (`KAO_TB_CORR_XCHG_COPY[ctx]) tb_error("the sender delivered a copy after an uncorrectable read");
  @(negedge clk_i);
  flip_word(StoreBest, 2 * ctx + best, col, bits);
  tb_note("best word restored after xchg_done");
endtask

// Choose a window of a basis that runs phase 2 with a set conditioning bit in a paired column.
// With quiet_partner the partner window must run no phase 2, so that a flag of this window after
// its delivery cannot meet a phase 2 that used its copy.
function automatic bit corr_choose_phase2(kao_model preview, int unsigned basis, bit quiet_partner);
  for (int k = int'(preview.windows[basis].size()) - 1; k >= 1; k--) begin
    kao_window_state w = preview.windows[basis][k];
    if (!w.phase2 || w.phase2_outcome == Phase2Cap) continue;
    if (quiet_partner && k < int'(preview.windows[!basis].size()) &&
        preview.windows[!basis][k].phase2) begin
      continue;
    end
    for (int j = 0; j < Cols; j++) begin
      if (preview.cfg[basis].partner[j] < 0) continue;
      for (int q = 0; q < WinRounds; q++) begin
        for (int c = 0; c < preview.cfg[basis].z; c++) begin
          if (!w.cond[q][j][c]) continue;
          corr_store_basis = basis;
          corr_store_window = k;
          corr_store_col = j;
          corr_store_round = q;
          corr_store_lane = c;
          return 1;
        end
      end
    end
  end
  return 0;
endfunction

// Choose a window whose phase 1 is decoded, after another decoded window, and whose partner
// runs phase 2 on its copy
function automatic bit corr_choose_sender(kao_model preview, int unsigned basis);
  for (int k = 1; k < int'(preview.windows[basis].size()); k++) begin
    if (preview.windows[basis][k].skipped) continue;
    if (corr_decoded_before(preview, basis, k, 0) == 0) continue;
    if (k >= int'(preview.windows[!basis].size()) || !preview.windows[!basis][k].phase2) continue;
    corr_store_basis  = basis;
    corr_store_window = k;
    return 1;
  end
  return 0;
endfunction

// Decode a correlated case before the run. A window of one basis can need the phase 1 of its
// partner, so the bases are predicted in turn rather than one after the other.
function automatic kao_model corr_preview(kao_tb_case tcase);
  kao_model preview = new();
  int unsigned index;
  bit progress = 1;
  string why[Bases];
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

  // Predict the next window of each basis in turn until neither moves on
  while (progress) begin
    progress = 0;
    for (int unsigned basis = 0; basis < Bases; basis++) begin
      int unsigned k = preview.windows_predicted(basis[0]);
      logic [31:0] beats[$];
      why[basis] = "";
      if (k >= preview.window_count(basis[0])) continue;
      if (preview.predict_window(basis[0], k, '0, 0, beats, why[basis])) progress = 1;
    end
  end
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    if (preview.windows_predicted(basis[0]) != preview.window_count(basis[0])) begin
      tb_error($sformatf(
               "preview: basis %0d stops at window %0d: %s",
               basis,
               preview.windows_predicted(
                   basis[0]
               ),
               why[basis]
               ));
      return null;
    end
  end
  return preview;
endfunction

function automatic string corr_store_case(string name);
  return name == "corr_err_phase1" ? "corr_bb72" : "corr_hgp";
endfunction

// Store errors in correlated mode. Every test runs in debug mode, where the model takes the
// committed bits of a flagged window from its correction beats, except corr_ecc_cond and
// corr_ecc_prior, whose corrected errors must leave every beat as the model predicts it.
task automatic test_corr_store(string name);
  kao_tb_case tcase = open_case(corr_store_case(name));
  kao_model preview;
  bit detected = name.substr(0, 7) == "corr_err";
  kao_window_state clean_partner;
  if (tcase == null) return;
  preview = corr_preview(tcase);
  if (preview == null) return;
  corr_store_window = -1;
  corr_store_addr = -1;
  corr_flip_done = 0;

  // Pick the window from the run without the error
  case (name)
    "corr_err_phase1", "corr_err_copy": begin
      if (!corr_choose_sender(preview, 0)) begin
        tb_error("no X window whose partner runs phase 2 on its copy");
        return;
      end
    end
    default: begin
      if (!corr_choose_phase2(
              preview, 1, detected
          ) && !corr_choose_phase2(
              preview, 0, detected
          )) begin
        tb_error("no window with a converged phase 2 on a set conditioning bit of a paired column");
        return;
      end
    end
  endcase
  clean_partner = null;
  if (corr_store_window < int'(preview.windows[!corr_store_basis].size())) begin
    clean_partner = preview.windows[!corr_store_basis][corr_store_window];
  end
  tb_note($sformatf(
          "%s: %s, basis %0d window %0d, column %0d, round %0d, lane %0d",
          name,
          corr_store_case(
              name
          ),
          corr_store_basis,
          corr_store_window,
          corr_store_col,
          corr_store_round,
          corr_store_lane
          ));

  cfg_debug = detected;
  fork
    corr_inject(name, preview);
  join_none
  run_case(tcase);
  corr_check_store(name, clean_partner);
endtask

task automatic corr_inject(string name, kao_model preview);
  int unsigned basis = corr_store_basis;
  int unsigned k = corr_store_window;
  wait_running();

  // Allow the flag once the run has started, because the start clears the scoreboard
  if (name.substr(0, 7) == "corr_err") sb.allow_store_err(basis, k, 1);
  case (name)

    // Two check bits of segment 0 of the prior word of the last used column in injection order,
    // over the leg-0 injection of the window. Window 0 gives the order.
    "corr_err_phase1": begin
      int unsigned order[$];
      int unsigned set;
      bit found;
      corr_wait_inject(basis, 0, 0, found);
      if (!found) return;
      follow_pass(basis, BeatInject, order, set);
      corr_store_col = -1;
      foreach (order[index]) begin
        if (column_used(preview, basis, order[index])) corr_store_col = order[index];
      end
      corr_store_addr = table_addr(StorePrior, basis, 0, corr_store_col);
      if (corr_store_addr < 0) return;
      corr_flip_over_pass(StorePrior, basis, 0, corr_decoded_before(preview, basis, k, 0) - 1,
                          corr_store_addr, flip_bits(CorrPriorCheckLsb, CorrPriorCheckLsb + 1));
    end

    // Two check bits of round 1 of the first paired column that the copy reads
    "corr_err_copy": begin
      int unsigned copies = 0;
      corr_store_col = -1;
      for (int j = 0; j < Cols && corr_store_col < 0; j++) begin
        if (preview.cfg[!basis].partner[j] >= 0) corr_store_col = preview.cfg[!basis].partner[j];
      end

      // Count the copy requests of the windows before, which skipped windows make too
      for (int unsigned window = 0; window < k; window++) begin
        if (window < preview.windows[!basis].size()) copies++;
      end
      corr_flip_copy(basis, copies, corr_store_col, flip_bits(
                     CorrSolutionCheckLsb + 8, CorrSolutionCheckLsb + 9));
    end

    // One or two bits of the Lambda1 of the lane that the phase-2 injection conditions
    "corr_ecc_prior", "corr_err_prior": begin
      int unsigned lsb = CorrPriorLambda1Lsb + 6 * corr_store_lane;
      corr_store_addr = table_addr(StorePrior, basis, 0, corr_store_col);
      if (corr_store_addr < 0) return;
      corr_flip_over_pass(StorePrior, basis, 1, corr_decoded_before(preview, basis, k, 1),
                          corr_store_addr, name == "corr_ecc_prior" ? flip_bits(lsb + 5
                          ) : flip_bits(lsb + 4, lsb + 5));
    end

    // The set conditioning bit, alone or with the next lane of its round
    "corr_ecc_cond", "corr_err_cond": begin
      int unsigned position = 64 * corr_store_round + corr_store_lane;
      int unsigned other = 64 * corr_store_round + (corr_store_lane ^ 1);
      corr_store_addr = 16 * basis + corr_store_col;
      corr_flip_cond(basis, corr_decoded_before(preview, basis, k, 1), corr_store_col,
                     name == "corr_ecc_cond" ? flip_bits(position) : flip_bits(position, other));
    end
    default: tb_error($sformatf("no correlated store test %s", name));
  endcase
endtask

// Check the counts, the log, the flags and the partner after the run
task automatic corr_check_store(string name, kao_window_state clean_partner);
  bit detected = name.substr(0, 7) == "corr_err";
  int unsigned basis = corr_store_basis;
  int unsigned k = corr_store_window;
  int unsigned reads = 1;
  bit at_least = 0;
  store_e store = StorePrior;
  kao_window_state w;
  if (!corr_flip_done || k >= model.windows[basis].size() || k >= sb.windows[basis].size()) begin
    tb_error($sformatf(
             "%s: the flip was not placed or basis %0d window %0d never left", name, basis, k));
    return;
  end
  w = model.windows[basis][k];
  case (name)
    "corr_err_copy": store = StoreBest;
    "corr_ecc_cond", "corr_err_cond": begin
      store = StoreCond;

      // The phase-2 solution pass reads the word again when phase 2 converges
      if (detected) begin
        reads = 1;
        at_least = 1;
      end else begin
        reads = 1 + (w.phase2_outcome inside {Phase2Lower, Phase2NotLower, Phase2Rescue});
      end
    end
    default: ;
  endcase
  tb_note($sformatf(
          "%s: expecting %0d reads%s of store %0d word 0x%03h",
          name,
          reads,
          corr_word(
              at_least, " or more", ""
          ),
          store,
          corr_store_addr
          ));
  check_store_report(detected ? 0 : reads, detected ? reads : 0, store, corr_store_addr, detected,
                     at_least);
  if (detected) begin
    check_flagged(basis, k, 1);
    check_flagged(!basis, 0, 0);
  end
  if (at_least) begin
    logic [ApbDataW-1:0] count;
    apb_read(RegCntEccUncorr, count);
    if (count > 2)
      tb_error($sformatf("CNT_ECC_UNCORR %0d, phase 2 reads the word at most twice", count));
  end

  // A corrected error leaves the window as predicted, phase 2 included
  if (!detected) begin
    if (!w.phase2 || w.adopted || sb.windows[basis][k].beats[0][11]) begin
      tb_error($sformatf("basis %0d window %0d: no phase 2 predicted or flagged", basis, k));
    end
    return;
  end

  // A phase-1 or copy error turns the copy into a token, so the partner runs no phase 2
  if (name == "corr_err_phase1" || name == "corr_err_copy") begin
    kao_window_state partner;
    if (k >= model.windows[!basis].size() || clean_partner == null || !clean_partner.phase2) begin
      tb_error($sformatf("partner window %0d ran no phase 2 in the run without the error", k));
      return;
    end
    partner = model.windows[!basis][k];
    if (partner.phase2 || partner.adopted || sb.windows[!basis][k].beats[0][10]) begin
      tb_error($sformatf(
               "partner window %0d ran phase 2 after a token (%s)", k, partner.no_phase2.name()));
    end else begin
      tb_note($sformatf(
              "partner window %0d ran no phase 2 (%s), status 0x%08h",
              k,
              partner.no_phase2.name(),
              sb.windows[!basis][k].beats[0]
              ));
    end
  end
endtask

`else

// Fail at once where the RTL has no conditioning store or exchange to flip and follow
task automatic test_corr_store(string name);
  tb_error($sformatf("%s: the RTL of this build has no correlated mode (kao_relay_corr)", name));
endtask

`endif
`endif
