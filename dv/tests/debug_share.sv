// Deadline share after a debug window ahead

// Deadlines from the readout beat at the reset DEADLINE: the window ahead of the last window
// of Z, and the last windows
localparam int unsigned ShareLater = DeadlineSpec / 4 + ForwardAllowance;
localparam int unsigned ShareAhead = DeadlineSpec - ShareLater;
localparam int unsigned ShareLast = DeadlineSpec;

// DEBUG is set this many cycles after the readout beat, before any window with later windows
// has ended, and cleared halfway between the two deadlines above
localparam int unsigned ShareSetAt = 200;
localparam int unsigned ShareClearAt = (ShareAhead + ShareLast) / 2;

// The verdict of an iteration reaches kao_sched at most 17 cycles after its last beat issues.
// A window cut at its deadline therefore issues a beat no earlier than this before it.
localparam int unsigned CutIssueLag = 32;

// Last issued beat of every decoded window of a context, in window order
function automatic void window_last_issue(int unsigned ctx, ref longint unsigned last_issue[$]);
  last_issue.delete();
  foreach (issued[index]) begin
    if (issued[index].ctx != ctx) continue;
    if (issued[index].first && issued[index].kind == BeatInject && !issued[index].restart) begin
      last_issue.push_back(issued[index].cycle);
    end
    if (last_issue.size() != 0) last_issue[$] = issued[index].cycle;
  end
endfunction

// Deadline of window k as the decoding chapter gives it, from the later of its last round's
// arrival and the cycle in which the last round became known
function automatic longint exact_deadline(int unsigned basis, int unsigned k, int unsigned deadline);
  int later = int'(sb.expected_windows(basis)) - 1 - int'(k);
  int record = (k > 0 && sb.window_debug(basis, k - 1)) ? int'(RecordAllowance) : 0;
  int allowance;
  longint reference = sb.deadline_reference(basis, k);
  if (reference < 0) return -1;
  if (later > 2) later = 2;
  if (later < 0) later = 0;
  allowance = int'(deadline) - later * (int'(deadline) / 4 + int'(ForwardAllowance) + record);
  if (allowance < 0) allowance = 0;
  return reference + longint'(allowance);
endfunction

// Check every deadline cut was taken at or after its deadline, from the issue log
function automatic void check_cut_issue(int unsigned deadline);
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    longint unsigned last_issue[$];
    int unsigned ordinal = 0;
    window_last_issue(basis, last_issue);
    foreach (sb.windows[basis][k]) begin
      logic [31:0] status = sb.windows[basis][k].beats[0];
      longint deadline_cycle;
      longint margin;
      if (status[29]) continue;
      ordinal++;
      if (!status[28]) continue;
      deadline_cycle = exact_deadline(basis, k, deadline);
      if (ordinal > last_issue.size() || deadline_cycle < 0) begin
        tb_error($sformatf("basis %0d window %0d: no issued beat or no deadline reference", basis,
                           k));
        continue;
      end
      margin = longint'(last_issue[ordinal-1]) - deadline_cycle;
      tb_note($sformatf("basis %0d window %0d: deadline at %0d, last beat issued %0d cycles after it, %s",
                        basis, k, deadline_cycle, margin, window_text(basis, k)));
      if (margin + longint'(CutIssueLag) < 0) begin
        tb_error($sformatf("basis %0d window %0d: cut at the deadline, but its last beat issued %0d cycles before the deadline at %0d",
                           basis, k, -margin, deadline_cycle));
      end
    end
  end
endfunction

// Set DEBUG after the readout beat and clear it between the two deadlines
task automatic share_schedule(int unsigned other);
  longint known;
  while (sb.known_cycle[other] == 0) @(posedge clk_i);
  known = longint'(sb.known_cycle[other]);
  while (cycle < known + ShareSetAt) @(posedge clk_i);
  cfg_debug = 1;
  apb_write(RegBlockBase + RegCtrl, CtrlDebug);
  tb_note($sformatf("share: DEBUG set at +%0d after the readout beat", cycle - known));
  while (cycle < known + ShareClearAt) @(posedge clk_i);
  cfg_debug = 0;
  apb_write(RegBlockBase + RegCtrl, 0);
  tb_note($sformatf("share: DEBUG cleared at +%0d, window ahead due at +%0d, last window at +%0d",
                    cycle - known, ShareAhead, ShareLast));
endtask

task automatic test_debug_share();
  kao_tb_case tcase = open_case("debug_clear_deadline");
  int last_round[Bases];
  int unsigned other;
  longint port_max = 0;
  bit schedule_done = 0;
  if (tcase == null) return;
  last_round[0] = tcase.info_int("last_round_x", -1);
  last_round[1] = tcase.info_int("last_round_z", -1);

  // Start in the operating mode without the last-round flag
  cfg_debug = 0;
  u_source.last_mode = LastClear;
  start_at_reset_deadline(tcase);
  port_watch_start();
  other = 1 - code.memory_basis;

  // Tell the scoreboard which windows end in debug mode: those with later windows that end
  // after the readout beat
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    int unsigned last_window = last_round[basis] / CommitRounds;
    for (int unsigned k = WinRounds / CommitRounds; k < last_window; k++) sb.plan_debug(basis, k, 1);
  end
  fork
    begin
      share_schedule(other);
      schedule_done = 1;
    end
  join_none
  u_source.play(tcase.lines);
  while (!schedule_done) @(posedge clk_i);
  wait_cycles(u_source.pace);
  end_case();
  port_watch = 0;
  issue_log_on = 0;
  check_no_last_flag();

  // Check the last windows of the other basis ran to their deadlines, and when each cut came
  check_last_cut(other, last_round[other]);
  check_cut_issue(cfg_deadline);

  // Check every TLAST and the counter against the limit
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    check_port_latency(basis, port_tlast[basis].size(), last_round[basis], port_max);
  end
  tb_note($sformatf("share: largest latency %0d cycles at the ports, %0d below the limit, CNT_MAX_LATENCY %0d",
                    port_max, longint'(CommitLimit) - port_max, counters[CntMaxLatency]));
  if (counters[CntMaxLatency] > CommitLimit) begin
    tb_error($sformatf("CNT_MAX_LATENCY %0d above the limit of %0d", counters[CntMaxLatency],
                       CommitLimit));
  end
endtask
