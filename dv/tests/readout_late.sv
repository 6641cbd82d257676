// Readout beat at its latest without the last-round flag

// Latest readout beat after the first beat of the last syndrome round, in a stream that leaves
// the last-round flag clear: one round and the pacing jitter
localparam int unsigned PacingJitter = 80;
localparam int unsigned ReadoutDelayMax = RoundCycles + PacingJitter;
localparam int unsigned DeadlineSpec = 3420;

// The source takes two cycles to put a beat on the port, so the readout beat is offered early
localparam int unsigned ReadoutOffer = 2;

// Reset, check the DEADLINE reset value, load and RUN with it, and leave the stream to the caller
task automatic start_at_reset_deadline(kao_tb_case tcase);
  logic [ApbDataW-1:0] value;
  reset_dut();
  apb_read(RegDeadline, value);
  tb_note($sformatf("DEADLINE reads %0d after reset", value));
  if (value != DeadlineSpec) begin
    tb_error($sformatf("DEADLINE reads %0d after reset, expected %0d", value, DeadlineSpec));
  end
  cfg_deadline = value;
  code.parse(tcase.image);
  load_checked(tcase.image, random_image_base());
  issue_log_start();
  fw_run();
  ring_consumer_on = cfg_ring_size != 0;
  fork
    if (ring_consumer_on) ring_consumer();
  join_none
endtask

// Send the syndrome rounds at the normal pace and the readout beat a given delay after the
// first beat of the last syndrome round, which is the X beat
task automatic play_readout_at(kao_tb_case tcase, int unsigned other, int last_round,
                               int unsigned delay, output longint readout_cycle);
  tb_line_t syndrome_lines[$];
  tb_line_t readout_lines[$];
  int unsigned saved_jitter;
  foreach (tcase.lines[index]) begin
    if (tcase.lines[index].final_flag) readout_lines.push_back(tcase.lines[index]);
    else syndrome_lines.push_back(tcase.lines[index]);
  end
  u_source.play(syndrome_lines);
  readout_cycle = -1;
  if (last_round < 0 || last_round >= port_arrival[0].size()) begin
    tb_error($sformatf("round %0d never arrived", last_round));
    return;
  end
  while (cycle < port_arrival[0][last_round] + delay - ReadoutOffer) @(posedge clk_i);
  saved_jitter = u_source.jitter;
  u_source.jitter = 0;
  u_source.play(readout_lines);
  u_source.jitter = saved_jitter;
  readout_cycle = longint'(sb.known_cycle[other]);
endtask

// Check the latency of every window from its deadline reference against CNT_MAX_LATENCY
function automatic void check_counter_latency(bit debug);
  longint reference_max = 0;
  longint counter_max = longint'(counters[CntMaxLatency]);
  longint allowance = LatencySlack + (debug ? 2 * (1 + (CorrectionBeats + 1) * CommitRounds) : 0);
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    for (int unsigned k = 0; k < port_tlast[basis].size(); k++) begin
      longint reference = sb.deadline_reference(basis, k);
      if (reference < 0) continue;
      if (longint'(port_tlast[basis][k]) - reference > reference_max) begin
        reference_max = longint'(port_tlast[basis][k]) - reference;
      end
    end
  end
  tb_note($sformatf(
          "largest latency %0d cycles at the ports from the deadline reference, CNT_MAX_LATENCY %0d",
          reference_max, counter_max));
  if (counter_max > CommitLimit) begin
    tb_error($sformatf("CNT_MAX_LATENCY %0d above the limit of %0d", counter_max, CommitLimit));
  end
  if (counter_max > reference_max + DeadlineSlack || reference_max > counter_max + allowance) begin
    tb_error($sformatf("CNT_MAX_LATENCY %0d, port figure from the reference %0d, allowed %0d above the counter",
                       counter_max, reference_max, allowance));
  end
endfunction

// Check both last windows of a basis carry the deadline flag
function automatic void check_last_cut(int unsigned basis, int last_round);
  int unsigned last_window = last_round / CommitRounds;
  for (int unsigned k = last_window - 1; k <= last_window; k++) begin
    if (k >= sb.windows[basis].size()) begin
      tb_error($sformatf("basis %0d window %0d did not leave", basis, k));
    end else if (!sb.windows[basis][k].beats[0][28]) begin
      tb_error($sformatf("basis %0d window %0d was not cut at the deadline (%s)", basis, k,
                         window_text(basis, k)));
    end
  end
endfunction

task automatic readout_late_run(kao_tb_case tcase, bit debug, inout longint worst);
  int last_round[Bases];
  int unsigned other;
  longint readout_cycle;
  longint port_max = 0;
  last_round[0] = tcase.info_int("last_round_x", -1);
  last_round[1] = tcase.info_int("last_round_z", -1);
  tb_note($sformatf("readout late in the %s mode, readout beat %0d cycles after the last syndrome round",
                    mode_name(debug), ReadoutDelayMax));

  // Start without the last-round flag
  cfg_debug = debug;
  u_source.last_mode = LastClear;
  start_at_reset_deadline(tcase);
  port_watch_start();
  other = 1 - code.memory_basis;
  play_readout_at(tcase, other, last_round[other], ReadoutDelayMax, readout_cycle);
  wait_cycles(u_source.pace);
  end_case();
  port_watch = 0;
  issue_log_on = 0;
  check_no_last_flag();

  // Check the readout beat came at the largest delay
  if (readout_cycle >= 0) begin
    longint gap = readout_cycle - longint'(port_arrival[0][last_round[other]]);
    tb_note($sformatf("readout beat taken %0d cycles after the first beat of round %0d", gap,
                      last_round[other]));
    if (gap != ReadoutDelayMax) begin
      tb_error($sformatf("readout beat %0d cycles after the last round, expected %0d", gap,
                         ReadoutDelayMax));
    end
  end

  // Check the last windows of the other basis ran to their deadlines and every TLAST
  check_last_cut(other, last_round[other]);
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    check_port_latency(basis, port_tlast[basis].size(), last_round[basis], port_max);
  end
  tb_note($sformatf("largest latency %0d cycles at the ports after the last round, %0d below the limit",
                    port_max, CommitLimit - port_max));
  check_counter_latency(debug);
  if (port_max > worst) worst = port_max;
endtask

task automatic test_readout_late();
  kao_tb_case tcase = open_case("debug_clear_deadline");
  longint worst = 0;
  if (tcase == null) return;
  readout_late_run(tcase, 1, worst);
  readout_late_run(tcase, 0, worst);
  tb_note($sformatf("readout late: largest latency %0d cycles at the ports, limit %0d", worst,
                    CommitLimit));
endtask
