// DEBUG cleared in the last windows of a basis

// DEBUG is set again at several points in the last full iteration before the deadline of the
// window ahead, so that window still decodes at the write and ends in debug mode.
localparam int unsigned SetLead = 8;
localparam int unsigned SetStep = 12;
localparam int unsigned SetPoints = 8;

// The readout beat is offered this many cycles before it is due, which the source takes to put
// it on the port, so it is taken exactly one round after the last syndrome round.
localparam int unsigned ReadoutLead = 2;

// The stalled consumer is held from before the window ahead commits until after the last
// window has ended, and CNT_WINDOWS is read shortly before the release.
localparam int unsigned HoldLead = 300;
localparam int unsigned HoldTail = 500;
localparam int unsigned HoldRead = 60;

string worst_plan;

// Deadline of the window ahead of the last window of Z from the readout beat. Every run starts
// in debug mode and writes DEBUG only after the readout beat, so the window before it has
// ended in debug mode and the share carries the record allowance.
function automatic int unsigned ahead_deadline();
  return cfg_deadline - (cfg_deadline / 4 + ForwardAllowance + RecordAllowance);
endfunction

function automatic int unsigned last_deadline();
  return cfg_deadline;
endfunction

typedef enum int unsigned {
  ClearNever,
  ClearAfterAhead,
  ClearAroundAhead,
  ClearInHold
} clear_plan_e;

function automatic string clear_plan_text(clear_plan_e plan);
  case (plan)
    ClearNever: return "DEBUG set throughout";
    ClearAfterAhead: return "DEBUG cleared after the window ahead has ended";
    ClearAroundAhead: return "DEBUG cleared while the window ahead decodes and set before it ends";
    default: return "DEBUG cleared behind a held consumer";
  endcase
endfunction

task automatic wait_until(longint unsigned target);
  while (cycle < target) @(posedge clk_i);
endtask

// Last issued beat of a context before its last leg-0 injection, and its very last beat
function automatic void context_ends(int unsigned ctx, output longint ahead_end,
                                     output longint last_end);
  int last_start = -1;
  ahead_end = -1;
  last_end  = -1;
  foreach (issued[index]) begin
    if (issued[index].ctx != ctx) continue;
    if (issued[index].first && issued[index].kind == BeatInject && !issued[index].restart) begin
      last_start = index;
    end
  end
  foreach (issued[index]) begin
    if (issued[index].ctx != ctx) continue;
    if (last_start >= 0 && index < last_start) ahead_end = longint'(issued[index].cycle);
    last_end = longint'(issued[index].cycle);
  end
endfunction

// DEBUG writes and the consumer hold, timed from the readout beat
task automatic clear_schedule(clear_plan_e plan, int unsigned other, int unsigned set_offset,
                              output longint known, output longint hold_start,
                              output longint hold_end);
  logic [ApbDataW-1:0] committed;
  int unsigned windows_total;
  hold_start = -1;
  hold_end   = -1;
  while (sb.known_cycle[other] == 0) @(posedge clk_i);
  known = longint'(sb.known_cycle[other]);
  windows_total = sb.expected_windows(0) + sb.expected_windows(1);
  tb_note($sformatf(
          "clear: last rounds known at %0d, window ahead due at +%0d, last window at +%0d",
          known,
          ahead_deadline(),
          last_deadline()
          ));
  case (plan)
    ClearAfterAhead: begin
      wait_until(known + (ahead_deadline() + last_deadline()) / 2);
      write_debug(0);
      tb_note($sformatf("clear: DEBUG cleared at +%0d", cycle - known));
    end
    ClearAroundAhead: begin
      wait_until(known + ahead_deadline() / 2);
      write_debug(0);
      tb_note($sformatf("clear: DEBUG cleared at +%0d", cycle - known));
      wait_until(known + set_offset);
      write_debug(1);
      tb_note($sformatf("clear: DEBUG set again at +%0d", cycle - known));
    end
    ClearInHold: begin
      wait_until(known + ahead_deadline() - HoldLead);
      u_sink.hold = 1;
      hold_start = longint'(cycle);
      tb_note($sformatf("clear: consumer held at +%0d", cycle - known));
      wait_until(known + (ahead_deadline() + last_deadline()) / 2);
      write_debug(0);
      tb_note($sformatf("clear: DEBUG cleared at +%0d", cycle - known));

      // Check both windows ahead sit in their records and both last windows wait at commit
      wait_until(known + last_deadline() + HoldTail - HoldRead);
      apb_read(counter_reg(CntWindows), committed);
      tb_note($sformatf(
              "clear: CNT_WINDOWS %0d of %0d windows before the release, %0d have left",
              committed,
              windows_total,
              sb.count_windows
              ));
      if (committed != windows_total - Bases) begin
        tb_error($sformatf(
                 "clear: CNT_WINDOWS %0d while the consumer is held, expected %0d (the last window of each basis waits at commit)",
                 committed,
                 windows_total - Bases
                 ));
      end
      wait_until(known + last_deadline() + HoldTail);
      u_sink.hold = 0;
      hold_end = longint'(cycle);
      tb_note($sformatf("clear: consumer released at +%0d", cycle - known));
    end
    default: ;
  endcase
endtask

// Check every TLAST of a held run, allowing the limit from the end of the hold
function automatic void check_held_latency(int unsigned basis, int last_round, longint hold_start,
                                           longint hold_end);
  for (int unsigned k = 0; k < port_tlast[basis].size(); k++) begin
    int last;
    longint arrival;
    longint latency;
    longint allowed = CommitLimit;
    if (!port_window_latency(basis, k, last_round, last, arrival, latency)) continue;
    if (longint'(port_tlast[basis][k]) >= hold_start && arrival < hold_end + StallRecovery) begin
      allowed = ((arrival > hold_end) ? arrival : hold_end) + CommitLimit - arrival;
    end
    tb_note($sformatf(
            "basis %0d window %0d: TLAST %0d cycles after round %0d, allowed %0d, %s",
            basis,
            k,
            latency,
            last,
            allowed,
            window_text(basis, k)
            ));
    if (latency > allowed) begin
      tb_error($sformatf(
               "basis %0d window %0d: TLAST %0d cycles after its last round, allowed %0d",
               basis,
               k,
               latency,
               allowed
               ));
    end
  end
endfunction

// One run of the case with the given DEBUG plan
task automatic clear_run(kao_tb_case tcase, clear_plan_e plan, inout longint worst,
                         input int unsigned set_point = 0);
  int last_round[Bases];
  int unsigned other;
  int unsigned last_window;
  longint known = 0;
  longint hold_start = -1;
  longint hold_end = -1;
  longint port_max = 0;
  longint ahead_end;
  longint last_end;
  longint counter_max;
  int unsigned set_offset;
  bit schedule_done = 0;
  tb_line_t syndrome_lines[$];
  tb_line_t readout_lines[$];
  int unsigned saved_jitter;
  last_round[0] = tcase.info_int("last_round_x", -1);
  last_round[1] = tcase.info_int("last_round_z", -1);
  tb_note($sformatf("clear: run with %s", clear_plan_text(plan)));

  // Start in debug mode without the last-round flag, at the reset DEADLINE
  cfg_debug = 1;
  u_source.last_mode = LastClear;
  u_sink.hold = 0;
  start_at_reset_deadline(tcase);
  port_watch_start();
  other = 1 - code.memory_basis;
  set_offset = ahead_deadline() - SetLead - set_point * SetStep;

  // Tell the scoreboard which last windows end after the clear
  if (plan == ClearAfterAhead || plan == ClearInHold) begin
    for (int unsigned basis = 0; basis < Bases; basis++) begin
      sb.plan_debug(basis, last_round[basis] / CommitRounds, 0);
    end
  end

  // Send the syndrome rounds at the normal pace while the schedule runs
  foreach (tcase.lines[index]) begin
    if (tcase.lines[index].final_flag) readout_lines.push_back(tcase.lines[index]);
    else syndrome_lines.push_back(tcase.lines[index]);
  end
  fork
    begin
      clear_schedule(plan, other, set_offset, known, hold_start, hold_end);
      schedule_done = 1;
    end
  join_none
  u_source.play(syndrome_lines);

  // Send the readout beat one round after the last syndrome round, the latest the deadline
  // budget allows for
  if (last_round[other] < port_arrival[other].size()) begin
    wait_until(port_arrival[other][last_round[other]] + RoundCycles - ReadoutLead);
  end
  saved_jitter = u_source.jitter;
  u_source.jitter = 0;
  u_source.play(readout_lines);
  u_source.jitter = saved_jitter;
  while (!schedule_done) @(posedge clk_i);
  wait_cycles(u_source.pace);
  end_case();
  port_watch = 0;

  check_no_last_flag();

  // Check the stimulus cut both last windows of the other basis at the deadline
  last_window = last_round[other] / CommitRounds;
  for (int unsigned k = last_window - 1; k <= last_window; k++) begin
    if (k >= sb.windows[other].size()) begin
      tb_error($sformatf("basis %0d window %0d did not leave", other, k));
    end else if (!sb.windows[other][k].beats[0][28]) begin
      tb_error($sformatf(
               "basis %0d window %0d was not cut at the deadline (%s)", other, k, window_text(other, k)
               ));
    end
  end

  // Report when the window ahead left and when the last window issued its last beat
  context_ends(other, ahead_end, last_end);
  if (last_round[other] >= port_arrival[other].size()) begin
    tb_error($sformatf("basis %0d: round %0d never arrived", other, last_round[other]));
  end else begin
    longint gap = known - longint'(port_arrival[other][last_round[other]]);
    tb_note($sformatf(
            "clear: readout beat taken %0d cycles after round %0d of basis %0d",
            gap,
            last_round[other],
            other
            ));
    if (gap != RoundCycles) begin
      tb_error($sformatf("clear: readout beat %0d cycles after the last round, expected %0d", gap,
                         RoundCycles));
    end
  end
  if (last_window - 1 < port_tlast[other].size()) begin
    tb_note($sformatf(
            "clear: basis %0d window %0d issued its last beat at +%0d and left at +%0d, window %0d issued its last beat at +%0d",
            other,
            last_window - 1,
            ahead_end - known,
            longint'(port_tlast[other][last_window-1]) - known,
            last_window,
            last_end - known
            ));
  end

  // Check the window ahead still decoded when DEBUG was set again
  if (plan == ClearAroundAhead && ahead_end < known + set_offset) begin
    tb_error($sformatf(
             "clear: basis %0d window %0d issued its last beat at +%0d, before DEBUG was set again",
             other,
             last_window - 1,
             ahead_end - known
             ));
  end

  // Check no deadline cut came early, with the record allowance of the window before it
  check_cut_issue(cfg_deadline);

  // Check every TLAST against the arrival of its window's last round
  if (plan == ClearInHold) begin
    for (int unsigned basis = 0; basis < Bases; basis++) begin
      check_held_latency(basis, last_round[basis], hold_start, hold_end);
    end
  end else begin
    for (int unsigned basis = 0; basis < Bases; basis++) begin
      check_port_latency(basis, port_tlast[basis].size(), last_round[basis], port_max);
    end
  end

  // Check the counter against the limit, which holds only with TREADY high
  counter_max = longint'(counters[CntMaxLatency]);
  if (plan == ClearInHold) begin
    tb_note($sformatf("clear: CNT_MAX_LATENCY %0d behind the held consumer", counter_max));
    return;
  end
  tb_note($sformatf(
          "clear: largest latency %0d cycles at the ports, %0d below the limit, CNT_MAX_LATENCY %0d",
          port_max,
          CommitLimit - port_max,
          counter_max
          ));
  if (counter_max > CommitLimit) begin
    tb_error($sformatf("CNT_MAX_LATENCY %0d above the limit of %0d", counter_max, CommitLimit));
  end
  if (port_max > worst) begin
    worst = port_max;
    worst_plan = clear_plan_text(plan);
    if (plan == ClearAroundAhead) worst_plan = $sformatf("%s, set at +%0d", worst_plan, set_offset);
  end
endtask

task automatic test_debug_clear_deadline();
  kao_tb_case tcase = open_case("debug_clear_deadline");
  longint worst = 0;
  if (tcase == null) return;
  clear_run(tcase, ClearNever, worst);
  clear_run(tcase, ClearAfterAhead, worst);
  for (int unsigned point = 0; point < SetPoints; point++) begin
    clear_run(tcase, ClearAroundAhead, worst, point);
  end
  clear_run(tcase, ClearInHold, worst);
  tb_note($sformatf(
          "clear: largest latency %0d cycles at the ports over the runs with TREADY high (%s), limit %0d",
          worst,
          worst_plan,
          CommitLimit
          ));
endtask
