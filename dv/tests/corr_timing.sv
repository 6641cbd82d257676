// Correlated mode timing and control

// A context that issues nothing for this long is taken to wait. Layers of one context alone
// issue with hazard gaps of some 20 cycles, so the other context counts as decoding when it
// issued within the active span.
localparam int unsigned WaitQuiet = 100;
localparam int unsigned WaitActive = 48;

// The delivery is requested once the solution pass has answered and takes 16 cycles, so a
// reset this long after the last beat of that pass is taken to fall inside the copy
localparam int unsigned CopyQuiet = 24;

localparam int unsigned TriggerLimit = 200000;

// Cut kinds, in the order of the status beat flags
localparam int unsigned FlagWatermark = 0;
localparam int unsigned FlagDeadline = 1;

typedef enum int unsigned {
  PlaceCopyWait,
  PlacePartnerWait,
  PlacePhase2
} corr_place_e;

// One setting of a sweep run
typedef struct {
  string name;
  bit debug;
  int unsigned watermark;
  int unsigned deadline;
} corr_setting_t;

// Phase injections and the last issued beat of each context
bit corr_watch;
longint unsigned corr_last_issue[Contexts];
bit corr_last_solve[Contexts];
int unsigned corr_phase1_starts[Contexts];
int unsigned corr_phase2_of[Contexts];

`ifdef KAO_TB_ISSUED
always @(posedge clk_i) begin
  if (corr_watch && rst_ni && `KAO_TB_ISSUED.valid) begin
    int unsigned ctx;
    ctx = `KAO_TB_ISSUED.ctx;
    corr_last_issue[ctx] = cycle;
    corr_last_solve[ctx] = `KAO_TB_ISSUED.kind == BeatSolve && `KAO_TB_ISSUED.last;
    if (`KAO_TB_ISSUED.first && `KAO_TB_ISSUED.kind == BeatInject &&
        !`KAO_TB_ISSUED.restart) begin
      if (`KAO_TB_ISSUED.corr) corr_phase2_of[ctx] = corr_phase1_starts[ctx];
      else corr_phase1_starts[ctx]++;
    end
  end
end
`endif

function automatic void corr_watch_start();
  for (int unsigned ctx = 0; ctx < Contexts; ctx++) begin
    corr_last_issue[ctx] = cycle;
    corr_last_solve[ctx] = 0;
    corr_phase1_starts[ctx] = 0;
    corr_phase2_of[ctx] = 0;
  end
  corr_watch = 1;
endfunction

// The window ahead of the partner left the frame stream after window k of a basis, by more
// than the longest frame, so the receiving slot was never free while window k waited
localparam int unsigned FrameMargin = 110;

function automatic bit corr_slot_held(int unsigned basis, int unsigned k);
  int unsigned other = 1 - basis;
  if (k == 0 || k - 1 >= sb.windows[other].size()) return 0;
  return sb.windows[other][k-1].end_cycle > sb.windows[basis][k].end_cycle + FrameMargin;
endfunction

// Sort the windows of the last run by where a cut ended correlated mode
function automatic void corr_sort(output int unsigned hits[PlacePhase2+1][FlagDeadline+1]);
  hits = '{default: '{default: 0}};
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    for (int unsigned k = 0; k < model.windows[basis].size(); k++) begin
      logic [31:0] status;
      no_phase2_e reason = model.no_phase2_reason(basis[0], k);
      phase2_e outcome = model.phase2_outcome(basis[0], k);
      corr_place_e place;
      if (k >= sb.windows[basis].size()) continue;
      status = sb.windows[basis][k].beats[0];
      if (outcome == Phase2Cut) begin
        place = PlacePhase2;
      end else if (reason inside {NoPhase2Watermark, NoPhase2Deadline, NoPhase2BothCuts}) begin
        bit first_cut = model.windows[basis][k].first_cut;

        // The partner ran phase 2 on a copy from this window, got none at all, or still held
        // the previous copy when this window ended. A window cut inside phase 1 still goes on
        // to deliver, so only a cut in the copy wait leaves its partner without a copy.
        if (!first_cut && model.phase2_outcome(!basis[0], k) != Phase2None) begin
          place = PlacePartnerWait;
        end else if (model.no_phase2_reason(!basis[0], k) == NoPhase2PartnerCut) begin
          place = PlaceCopyWait;
        end else if (!first_cut && corr_slot_held(basis, k)) begin
          place = PlaceCopyWait;
        end else begin
          continue;
        end
      end else begin
        continue;
      end
      if (status[27]) hits[place][FlagWatermark]++;
      if (status[28]) hits[place][FlagDeadline]++;
      tb_note($sformatf("basis %0d window %0d: %s cut, %s", basis, k, place.name(),
                        window_text(basis, k)));
    end
  end
endfunction

function automatic string corr_hits_text(int unsigned hits[PlacePhase2+1][FlagDeadline+1]);
  string text = "";
  for (int place = PlaceCopyWait; place <= PlacePhase2; place++) begin
    corr_place_e value = corr_place_e'(place);
    text = {text, $sformatf(" %s %0d/%0d", value.name(), hits[place][FlagWatermark],
                            hits[place][FlagDeadline])};
  end
  return {"cuts (watermark/deadline):", text};
endfunction

// Run a case with the given cut settings and check it against the model
task automatic corr_cut_run(corr_setting_t setting,
                            output int unsigned hits[PlacePhase2+1][FlagDeadline+1]);
  kao_tb_case tcase = open_case(setting.name);
  int unsigned ends[Phase2Cut+1];
  int unsigned reasons[NoPhase2BothCuts+1];
  hits = '{default: '{default: 0}};
  if (tcase == null) return;
  tb_note($sformatf("corr: %s in the %s mode, FIFO_WMARK %0d, DEADLINE %0d", setting.name,
                    mode_name(setting.debug), setting.watermark, setting.deadline));
  cfg_debug = setting.debug;
  cfg_watermark = setting.watermark;
  cfg_deadline = setting.deadline;
  run_case(tcase);
  cfg_watermark = WatermarkReset;
  cfg_deadline = DeadlineReset;
  if (!model.corr_mode) tb_error("the model did not take correlated mode from the image");
  corr_tally(ends, reasons);
  corr_report(ends, reasons);
  corr_sort(hits);
  tb_note({"corr: ", corr_hits_text(hits)});
endtask

// Run the settings in turn until one reaches a cut of the asked kind at the asked place
task automatic corr_sweep(corr_place_e place, int cut, corr_setting_t settings[$]);
  int unsigned hits[PlacePhase2+1][FlagDeadline+1];
  foreach (settings[index]) begin
    int unsigned found;
    corr_cut_run(settings[index], hits);
    found = (cut < 0) ? hits[place][FlagWatermark] + hits[place][FlagDeadline] : hits[place][cut];
    tb_note($sformatf("corr: run %0d of %0d gives %0d %s cuts of the kind asked", index + 1,
                      settings.size(), found, place.name()));
    if (found != 0) return;
  end
  tb_error($sformatf("no run of the sweep reached a %s cut%s", place.name(),
                     (cut < 0) ? "" : ((cut == FlagWatermark) ? " by the watermark" : " by the deadline")));
endtask

function automatic corr_setting_t corr_setting(string name, bit debug, int unsigned watermark,
                                               int unsigned deadline);
  corr_setting_t setting;
  setting.name = name;
  setting.debug = debug;
  setting.watermark = watermark;
  setting.deadline = deadline;
  return setting;
endfunction

task automatic test_corr_copy_cut();
  int unsigned levels[8] = '{4, 5, 3, 6, 2, 7, 1, 0};
  corr_setting_t settings[$];
  foreach (levels[index]) begin
    settings.push_back(corr_setting("corr_hard_z", index[0], levels[index], DeadlineReset));
  end
  settings.push_back(corr_setting("corr_bb72", 0, 0, DeadlineReset));
  settings.push_back(corr_setting("corr_hgp", 1, 0, DeadlineReset));
  corr_sweep(PlaceCopyWait, -1, settings);
endtask

task automatic test_corr_wait_cut(bit watermark);
  corr_setting_t settings[$];
  if (watermark) begin
    for (int unsigned level = 0; level < 4; level++) begin
      settings.push_back(corr_setting("corr_hard_z", level[0], level, DeadlineReset));
    end
    settings.push_back(corr_setting("corr_bb72", 0, 0, DeadlineReset));
    settings.push_back(corr_setting("corr_hgp", 1, 0, DeadlineReset));
    settings.push_back(corr_setting("corr_late", 0, 2, DeadlineReset));
    corr_sweep(PlacePartnerWait, FlagWatermark, settings);
  end else begin
    for (int unsigned step = 0; step < 5; step++) begin
      settings.push_back(corr_setting("corr_bb72", step[0], WatermarkReset, 600 + 350 * step));
    end
    settings.push_back(corr_setting("corr_hard_z", 0, WatermarkReset, 1500));
    settings.push_back(corr_setting("corr_hgp", 1, WatermarkReset, 1000));
    corr_sweep(PlacePartnerWait, FlagDeadline, settings);
  end
endtask

task automatic test_corr_phase2_cut(bit watermark);
  corr_setting_t settings[$];
  if (watermark) begin
    for (int unsigned level = 0; level < 4; level++) begin
      settings.push_back(corr_setting("corr_hard_z", level[0], level, DeadlineReset));
    end
    settings.push_back(corr_setting("corr_hgp", 0, 0, DeadlineReset));
    settings.push_back(corr_setting("corr_hgp_z", 1, 1, DeadlineReset));
    settings.push_back(corr_setting("corr_bb72", 0, 0, DeadlineReset));
    settings.push_back(corr_setting("corr_late", 1, 0, DeadlineReset));
    corr_sweep(PlacePhase2, FlagWatermark, settings);
  end else begin
    for (int unsigned step = 0; step < 6; step++) begin
      settings.push_back(corr_setting("corr_bb72", step[0], WatermarkReset, 700 + 250 * step));
    end
    settings.push_back(corr_setting("corr_hgp", 0, WatermarkReset, 1200));
    settings.push_back(corr_setting("corr_hgp_z", 1, WatermarkReset, 1600));
    corr_sweep(PlacePhase2, FlagDeadline, settings);
  end
endtask

// Check every TLAST after its window's last round and CNT_MAX_LATENCY against the ports
task automatic corr_check_latency(kao_tb_case tcase, bit debug, inout longint worst);
  int last_round[Bases];
  longint port_max = 0;
  last_round[0] = tcase.info_int("last_round_x", -1);
  last_round[1] = tcase.info_int("last_round_z", -1);
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    if (port_tlast[basis].size() != last_round[basis] / CommitRounds + 1) begin
      tb_error($sformatf("basis %0d: %0d windows left the frame stream, expected %0d", basis,
                         port_tlast[basis].size(), last_round[basis] / CommitRounds + 1));
    end
    check_port_latency(basis, port_tlast[basis].size(), last_round[basis], port_max);
  end
  tb_note($sformatf("corr: largest latency %0d cycles at the ports after the last round, limit %0d",
                    port_max, CommitLimit));
  check_counter_latency(debug);
  if (port_max > worst) worst = port_max;
endtask

// Readout beat at its latest without the last-round flag, before an all-zero last Z window
task automatic corr_late_run(kao_tb_case tcase, bit debug, inout longint worst);
  int last_round[Bases];
  int unsigned other;
  int unsigned last_window;
  longint readout_cycle;
  last_round[0] = tcase.info_int("last_round_x", -1);
  last_round[1] = tcase.info_int("last_round_z", -1);
  tb_note($sformatf("corr: late readout in the %s mode, %0d cycles after the last syndrome round",
                    mode_name(debug), ReadoutDelayMax));

  // Start at the reset DEADLINE without the last-round flag
  cfg_debug = debug;
  u_source.last_mode = LastClear;
  start_at_reset_deadline(tcase);
  port_watch_start();
  corr_watch_start();
  other = 1 - code.memory_basis;
  play_readout_at(tcase, other, last_round[other], ReadoutDelayMax, readout_cycle);
  wait_cycles(u_source.pace);
  end_case();
  port_watch = 0;
  corr_watch = 0;
  issue_log_on = 0;
  u_source.last_mode = LastAtReadout;
  check_no_last_flag();

  // Check the readout beat came at the largest delay
  if (readout_cycle >= 0 && last_round[other] < port_arrival[0].size()) begin
    longint gap = readout_cycle - longint'(port_arrival[0][last_round[other]]);
    tb_note($sformatf("corr: readout beat taken %0d cycles after the first beat of round %0d", gap,
                      last_round[other]));
    if (gap != ReadoutDelayMax) begin
      tb_error($sformatf("readout beat %0d cycles after the last round, expected %0d", gap,
                         ReadoutDelayMax));
    end
  end

  // Check the case still has its all-zero last window and its hard partner
  last_window = last_round[other] / CommitRounds;
  if (last_window < sb.windows[other].size() && !sb.windows[other][last_window].beats[0][29]) begin
    tb_error($sformatf("basis %0d window %0d is not all-zero (%s)", other, last_window,
                       window_text(other, last_window)));
  end
  if (last_window < sb.windows[code.memory_basis].size()) begin
    tb_note($sformatf("corr: partner window %0d of basis %0d: %s", last_window, code.memory_basis,
                      window_text(code.memory_basis, last_window)));
  end
  corr_check_latency(tcase, debug, worst);
endtask

task automatic test_corr_late_readout();
  kao_tb_case tcase = open_case("corr_late");
  longint worst = 0;
  if (tcase == null) return;
  corr_late_run(tcase, 0, worst);
  corr_late_run(tcase, 1, worst);
  tb_note($sformatf("corr: largest latency %0d cycles at the ports over both modes, limit %0d",
                    worst, CommitLimit));
endtask

// Deadline shares at the reset DEADLINE, with the last-round flag set
task automatic test_corr_deadline_share();
  string names[2] = '{"corr_late", "corr_hard_z"};
  longint worst = 0;
  foreach (names[index]) begin
    for (int unsigned debug = 0; debug < 2; debug++) begin
      kao_tb_case tcase = open_case(names[index]);
      int unsigned ends[Phase2Cut+1];
      int unsigned reasons[NoPhase2BothCuts+1];
      if (tcase == null) return;
      tb_note($sformatf("corr: %s in the %s mode at the reset DEADLINE", names[index],
                        mode_name(debug[0])));
      cfg_debug = debug[0];
      start_at_reset_deadline(tcase);
      port_watch_start();
      u_source.play(tcase.lines);
      wait_cycles(u_source.pace);
      end_case();
      port_watch = 0;
      issue_log_on = 0;
      corr_tally(ends, reasons);
      corr_report(ends, reasons);
      if (model.corr_legs == 0) tb_error("no phase 2 started");
      corr_check_latency(tcase, debug[0], worst);
    end
  end
  tb_note($sformatf("corr: largest latency %0d cycles at the ports, limit %0d", worst,
                    CommitLimit));
endtask

// True when X decodes window k, has been quiet since its phase 1, and Z is decoding window
// k - 1 (copy wait) or window k (partner wait)
function automatic bit corr_in_wait(bit partner_wait, output int unsigned k);
  int unsigned x_started = corr_phase1_starts[0];
  k = 0;
  if (x_started < 2) return 0;
  k = x_started - 1;
  if (corr_phase2_of[0] == x_started) return 0;
  if (sb.windows[0].size() != k) return 0;
  if (cycle - corr_last_issue[0] < WaitQuiet || cycle - corr_last_issue[1] > WaitActive) return 0;
  if (partner_wait) return sb.windows[1].size() == k && corr_phase1_starts[1] == k + 1;
  return sb.windows[1].size() == k - 1 && corr_phase1_starts[1] == k;
endfunction

// CTRL.STOP while X waits for its copy or for the partner's
task automatic test_corr_stop_wait(bit partner_wait);
  kao_tb_case tcase = open_case("corr_hard_z");
  string label = partner_wait ? "partner wait" : "copy wait";
  int unsigned ends[Phase2Cut+1];
  int unsigned reasons[NoPhase2BothCuts+1];
  int unsigned k = 0;
  int unsigned waited = 0;
  bit found = 0;
  if (tcase == null) return;
  cfg_debug = 0;
  reset_dut();
  code.parse(tcase.image);
  load_checked(tcase.image, random_image_base());
  corr_watch_start();
  fw_run();
  fork
    u_source.play(tcase.lines);
  join_none
  wait (u_source.busy);

  // Find the wait with no beat on the port, then halt the stream and STOP
  while (!found && u_source.busy && waited < TriggerLimit) begin
    @(posedge clk_i);
    waited++;
    found = corr_in_wait(partner_wait, k) && u_source.queue_line.size() == 0 && !syn_tvalid_i;
  end
  if (!found) begin
    tb_error($sformatf("no %s of X seen before the stream ended", label));
    while (u_source.busy) @(posedge clk_i);
    end_case();
    corr_watch = 0;
    return;
  end
  u_source.abort = 1;
  fw_stop();
  tb_note($sformatf("corr: STOP in the %s of X window %0d, %0d cycles after its last beat", label,
                    k, cycle - corr_last_issue[0]));
  while (u_source.busy) @(posedge clk_i);

  // Drain and check the run
  fw_drain();
  ring_consumer_on = 0;
  wait_cycles(500);
  finish_checks();
  corr_watch = 0;
  corr_tally(ends, reasons);
  corr_report(ends, reasons);
  tb_note($sformatf("corr: last rounds %0d and %0d after the STOP", sb.last_round[0],
                    sb.last_round[1]));
endtask

// Reset during the copy of an X window, then a whole run
task automatic test_corr_reset_copy();
  kao_tb_case tcase = open_case("corr_hard_z");
  int unsigned k = 0;
  int unsigned waited = 0;
  bit found = 0;
  tb_line_t next_line;
  if (tcase == null) return;
  cfg_debug = 1;
  cfg_ring_consume = 0;
  reset_dut();
  code.parse(tcase.image);
  load_checked(tcase.image, random_image_base());
  corr_watch_start();
  fw_run();
  fork
    u_source.play(tcase.lines);
  join_none
  wait (u_source.busy);

  // Find an X window right after its phase-1 solution pass, with the receiving slot of Z free
  while (!found && u_source.busy && waited < TriggerLimit) begin
    @(posedge clk_i);
    waited++;
    k = corr_phase1_starts[0] - 1;
    found = corr_phase1_starts[0] >= 3 && corr_phase2_of[0] != corr_phase1_starts[0] &&
        corr_last_solve[0] && cycle - corr_last_issue[0] == CopyQuiet &&
        sb.windows[0].size() == k && sb.windows[1].size() >= k && !apb_busy;
  end
  if (!found) begin
    tb_error("no X window seen at the end of its phase 1");
    return;
  end

  // Reset, and stop the source while the block is held
  #(rng.between(100, 1700));
  rst_ni = 1'b0;
  psel_i <= 1'b0;
  penable_i <= 1'b0;
  tb_note($sformatf("corr: reset %0d cycles after the solution pass of X window %0d", CopyQuiet,
                    k));
  u_source.abort = 1;
  wait_cycles(rng.between(2, 12));
  while (u_source.busy) @(posedge clk_i);
  u_source.flush();
  corr_watch = 0;

  // Offer the next beat from the first edge after the release
  next_line = tcase.lines[(2 * u_source.sent_rounds) % tcase.lines.size()];
  u_source.queue_beat(next_line, next_line.basis || next_line.final_flag, 1'b0);
  release_and_check("reset during a copy");
  rst_ni = 1'b0;
  wait_cycles(2);
  u_source.flush();
  cfg_ring_consume = 1;

  // Run the whole case again
  run_case(tcase);
  if (model.corr_legs == 0) tb_error("no phase 2 started in the run after the reset");
endtask

// LOAD that clears correlated mode and one that sets it, between runs without a reset
task automatic test_corr_load_mode();
  kao_tb_case mode_set = open_case("corr_bb72");
  kao_tb_case mode_clear = open_case("corr_bb72");
  int unsigned ends[Phase2Cut+1];
  int unsigned reasons[NoPhase2BothCuts+1];
  if (mode_set == null || mode_clear == null) return;
  mode_clear.image[1][24] = 1'b0;
  image_seal(mode_clear.image);
  cfg_debug = 1;

  // Mode set, then cleared, then set again
  for (int unsigned run = 0; run < 3; run++) begin
    bit corr = (run != 1);
    tb_note($sformatf("corr: run %0d with correlated mode %s", run, corr ? "set" : "clear"));
    start_case(corr ? mode_set : mode_clear, run == 0);
    end_case();
    corr_tally(ends, reasons);
    corr_report(ends, reasons);
    if (model.corr_mode != corr) tb_error($sformatf("the model took mode %0b from the image", model.corr_mode));
    if (corr && model.corr_legs == 0) tb_error("no phase 2 started with the mode set");
    if (!corr && (counters[CntCorrLegs] != 0 || counters[CntCorrWins] != 0)) begin
      tb_error($sformatf("mode clear: CNT_CORR_LEGS %0d, CNT_CORR_WINS %0d", counters[CntCorrLegs],
                         counters[CntCorrWins]));
    end
    if (!corr && reasons[NoPhase2ModeClear] != sb.count_windows) begin
      tb_error($sformatf("mode clear: %0d of %0d windows have the mode-clear reason",
                         reasons[NoPhase2ModeClear], sb.count_windows));
    end
  end
endtask

// Full-size rate with phase 2 in both bases
task automatic test_corr_full_rate();
  kao_tb_case tcase = open_case("corr_full");
  real per_iteration;
  int unsigned checked;
  int unsigned ends[Phase2Cut+1];
  int unsigned reasons[NoPhase2BothCuts+1];
  if (tcase == null) return;
  cfg_debug = 0;
  u_source.pace = RoundCycles;
  tb_note($sformatf("corr: full size with the mode set at %0d-cycle pacing", RoundCycles));
  issue_log_start();
  corr_watch_start();
  run_case(tcase);
  issue_log_on = 0;
  corr_watch = 0;
  corr_tally(ends, reasons);
  corr_report(ends, reasons);

  // Check phase 2 ran in both bases
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    int unsigned runs = 0;
    for (int unsigned k = 0; k < model.windows[basis].size(); k++) begin
      if (model.phase2_outcome(basis[0], k) != Phase2None) runs++;
    end
    tb_note($sformatf("corr: basis %0d ran phase 2 in %0d windows", basis, runs));
    if (runs == 0) tb_error($sformatf("basis %0d ran no phase 2", basis));
  end

  // Check the steady-state rate and the engine budget
  check_steady_rate(checked);
  if (counters[CntIterations] == 0) begin
    tb_error("no iteration counted");
    return;
  end
  per_iteration = 2.0 * real'(counters[CntEngineActive]) / real'(counters[CntIterations]);
  tb_note($sformatf(
          "corr: %0d iterations, %0d engine cycles, %0.1f engine cycles per iteration over both windows (budget %0.0f)",
          counters[CntIterations], counters[CntEngineActive], per_iteration, EngineBudget));
  if (per_iteration > EngineBudget) begin
    tb_error($sformatf("%0.1f engine cycles per iteration exceed the budget of %0.0f",
                       per_iteration, EngineBudget));
  end
endtask

// All-zero window cut in its token wait

// Longest time from the start of the stream to the token wait of the target
localparam int unsigned TokenWaitLimit = 200000;

// True while the target basis has sent every window before k and the other basis still
// decodes its window k - 1, so the receiving slot still holds the delivery for that window
function automatic bit corr_token_held(int unsigned basis, int unsigned k);
  int unsigned other = 1 - basis;
  return sb.windows[basis].size() == k && sb.windows[other].size() == k - 1 &&
      corr_phase1_starts[other] == k && cycle - corr_last_issue[other] <= WaitActive;
endfunction

// Run corr_late with DEADLINE 65,535 and write 0 while the last window of Z waits to
// deliver its token
task automatic corr_zero_cut_run(kao_tb_case tcase, bit debug, output bit reached);
  int unsigned memory_basis = tcase.info_int("memory_basis", 0);
  int unsigned basis = 1 - memory_basis;
  int unsigned other = memory_basis;
  int unsigned k = tcase.info_int(basis ? "last_round_z" : "last_round_x", 0) / CommitRounds;
  int unsigned partners = tcase.info_int(other ? "last_round_z" : "last_round_x", 0) / CommitRounds + 1;
  int unsigned ends[Phase2Cut+1];
  int unsigned reasons[NoPhase2BothCuts+1];
  int unsigned zero_cuts = 0;
  longint unsigned since;
  longint unsigned written = 0;
  longint unsigned waited = 0;
  bit found = 0;
  logic [31:0] status;
  reached = 0;
  tb_note($sformatf("corr: %s in the %s mode, basis %0d window %0d as the target", tcase.dir,
                    mode_name(debug), basis, k));

  // Start with no deadline cut
  cfg_debug = debug;
  cfg_deadline = DeadlineLarge;
  start_without_stream(tcase);
  corr_watch_start();
  fork
    u_source.play(tcase.lines);
  join_none
  wait (u_source.busy);

  // Wait until the target has waited for the slot for a while
  since = cycle;
  while (waited < TokenWaitLimit && sb.windows[basis].size() <= k) begin
    @(posedge clk_i);
    waited++;
    if (!corr_token_held(basis, k)) begin
      since = cycle;
    end else if (cycle - since >= WaitQuiet) begin
      found = 1;
      break;
    end
  end

  // Cut it through the deadline, then remove the cut once it has left
  if (found) begin
    apb_write(RegDeadline, 0);
    written = cycle;
    cfg_deadline = 0;
    tb_note($sformatf("corr: DEADLINE 0 at cycle %0d, %0d cycles into the wait of window %0d", written,
                      written - since, k));
    while (sb.windows[basis].size() <= k && cycle < written + CommitWait) @(posedge clk_i);
    apb_write(RegDeadline, DeadlineLarge);
    tb_note($sformatf("corr: window %0d left %0d cycles after the write, DEADLINE %0d again", k,
                      cycle - written, DeadlineLarge));
  end else begin
    tb_error($sformatf(
             "basis %0d window %0d was never seen waiting while basis %0d decoded window %0d (%s)",
             basis, k, other, k - 1, window_text(basis, k)));
  end

  // Drain and check every window against the model
  while (u_source.busy) @(posedge clk_i);
  wait_cycles(u_source.pace);
  end_case();
  corr_watch = 0;
  corr_tally(ends, reasons);
  corr_report(ends, reasons);
  if (!model.corr_mode) tb_error("the model did not take correlated mode from the image");

  // Check the target is all-zero, has a partner and carries the deadline flag
  if (k >= sb.windows[basis].size()) begin
    tb_error($sformatf("basis %0d window %0d never left", basis, k));
    return;
  end
  status = sb.windows[basis][k].beats[0];
  tb_note($sformatf("corr: basis %0d window %0d: %s", basis, k, status_text(status)));
  if (partners <= k || sb.windows[other].size() <= k) begin
    tb_error($sformatf("basis %0d window %0d has no partner window", basis, k));
  end
  if (!status[29] || status_legs(status) != 0 || status_iterations(status) != 0) begin
    tb_error($sformatf("basis %0d window %0d is not skipped as all-zero", basis, k));
  end else if (!status[28]) begin
    tb_error($sformatf("basis %0d window %0d waited for its token slot past DEADLINE 0 without the deadline flag",
                       basis, k));
  end else if (found) begin
    reached = 1;
  end
  if (k < model.windows[basis].size() && model.no_phase2_reason(basis[0], k) != NoPhase2AllZero) begin
    tb_error($sformatf("the model gives basis %0d window %0d the reason %s", basis, k,
                       model.no_phase2_reason(basis[0], k).name()));
  end

  // Check the deadline cut counter takes every all-zero window with the flag
  for (int unsigned side = 0; side < Bases; side++) begin
    foreach (sb.windows[side][index]) begin
      zero_cuts += sb.windows[side][index].beats[0][29] && sb.windows[side][index].beats[0][28];
    end
  end
  tb_note($sformatf("corr: %0d all-zero windows with the deadline flag, CNT_DL_CUTS %0d", zero_cuts,
                    counters[CntDeadlineCuts]));
  if (counters[CntDeadlineCuts] < zero_cuts) begin
    tb_error($sformatf("CNT_DL_CUTS %0d counts fewer than the %0d all-zero windows with the flag",
                       counters[CntDeadlineCuts], zero_cuts));
  end
  cfg_deadline = DeadlineReset;
endtask

task automatic test_corr_zero_token_cut();
  kao_tb_case tcase = open_case("corr_late");
  string kinds[$];
  int unsigned hits = 0;
  int unsigned basis;
  if (tcase == null) return;

  // Check the case notes still give an all-zero last window in the other basis
  basis = 1 - tcase.info_int("memory_basis", 0);
  if (!corr_notes(tcase, basis, kinds) || kinds[kinds.size()-1] != "skipped") begin
    tb_error($sformatf("corr_late: the case notes give no all-zero last window of basis %0d", basis));
    return;
  end

  // Run both output modes
  for (int unsigned debug = 0; debug < 2; debug++) begin
    bit reached;
    corr_zero_cut_run(tcase, debug[0], reached);
    hits += reached;
  end
  tb_note($sformatf("corr: %0d of 2 runs cut an all-zero window in its token wait", hits));
endtask
