// Correlated mode after a cut of phase 1

`ifndef KAO_GATE
`ifdef KAO_TB_CORR_RTL

// DEADLINE pulses and their spacing, in cycles
localparam int unsigned PulseLowMin = 50;
localparam int unsigned PulseLowMax = 500;
localparam int unsigned PulseHoldMin = 5;
localparam int unsigned PulseHoldMax = 100;
localparam int unsigned PulseDelayMin = 0;
localparam int unsigned PulseDelayMax = 40;

// Y and single fault rates in units of 1/10,000 per column lane and round. With bursts set,
// each group of four rounds takes the single rate times 0, 1 or 6 in one basis, so that the
// windows of one basis run longer than those of the other.
localparam int unsigned BurstScale[3] = '{0, 1, 6};

typedef struct {
  int unsigned rounds;
  int unsigned y_rate;
  int unsigned single_rate;
  bit bursts;
  bit pulses;
  int unsigned pace;
  int unsigned watermark;
  int unsigned image_seed;
} cut_setting_t;

// Last phase-1 beat of each decoded window of block 0, in issue order per basis
bit cut_watch;
bit cut_in_phase2[Bases];
longint unsigned cut_phase1_end[Bases][$];
int unsigned cut_restarts;
bit cut_pulsing;

`ifdef KAO_TB_ISSUED
always @(posedge clk_i) begin
  if (cut_watch && rst_ni && `KAO_TB_ISSUED.valid && `KAO_TB_ISSUED.ctx < Bases) begin
    int unsigned ctx;
    ctx = `KAO_TB_ISSUED.ctx;
    if (`KAO_TB_ISSUED.kind == BeatInject && `KAO_TB_ISSUED.first && !`KAO_TB_ISSUED.restart) begin
      if (`KAO_TB_ISSUED.corr) begin
        cut_in_phase2[ctx] = 1;
      end else begin
        cut_phase1_end[ctx].push_back(cycle);
        cut_in_phase2[ctx] = 0;
      end
    end else if (!cut_in_phase2[ctx] && cut_phase1_end[ctx].size() != 0) begin
      cut_phase1_end[ctx][$] = cycle;
    end
    if (`KAO_TB_ISSUED.kind == BeatInject && `KAO_TB_ISSUED.first && `KAO_TB_ISSUED.restart) begin
      cut_restarts++;
    end
  end
end
`endif

function automatic void cut_watch_start();
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    cut_phase1_end[basis].delete();
    cut_in_phase2[basis] = 0;
  end
  cut_restarts = 0;
  cut_watch = 1;
endfunction

// corr_bb72 with Lambda 24 on every column lane, Lambda1 of 10 to 24, leg caps of 3 to 10,
// a phase-2 cap of 2 to 10 and one solution, with a random stream of Y faults
function automatic kao_tb_case cut_case(cut_setting_t setting);
  kao_tb_case base_case = open_case("corr_bb72");
  kao_tb_case tcase;
  kao_tb_rng pick = new(setting.image_seed, 83);
  kao_model tables = new();
  int unsigned index;
  int unsigned leg_limit;
  int unsigned used[Bases][$];
  logic [Cols*Lanes-1:0] faults_now[Bases];
  logic [Cols*Lanes-1:0] faults_before[Bases];
  logic [DetW-1:0] measured[Bases];
  logic [SynDataW-1:0] beat_data[Bases];
  int unsigned scale = 1;
  int unsigned burst_basis = 0;
  if (base_case == null) return null;
  tcase = new(base_case.dir);
  tcase.image = base_case.image;

  // Set the parameters and the priors, then seal the image again
  leg_limit = pick.between(2, 4);
  tcase.image[1][7:4] = 4'(leg_limit);
  tcase.image[1][11:8] = 4'd1;
  tcase.image[1][37:32] = 6'(pick.between(2, 10));
  tcase.image[2] = '0;
  for (int unsigned leg = 0; leg < leg_limit; leg++) tcase.image[2][6*leg+:6] = 6'(pick.between(3, 10));
  code.parse(tcase.image);
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    for (int unsigned col = 0; col < Cols; col++) begin
      for (int unsigned lane = 0; lane < code.lanes[basis]; lane++) begin
        int unsigned word = SectionBase[basis] + SectionPriors + PriorWordsPerCol * col + lane / 8;
        tcase.image[word][8*(lane%8)+:8] = 8'd24;
        tcase.image[word+CondPriorWords][8*(lane%8)+:8] = 8'(pick.between(10, 24));
      end
    end
  end
  image_seal(tcase.image);
  if (tables.load_image(tcase.image, index) != int'(CfgOk) || !tables.corr_mode) begin
    tb_error($sformatf("the image with new priors is refused at word %0d", index));
    return null;
  end
  tb_note($sformatf(
          "image: %0d legs, caps 0x%012h, phase-2 cap %0d, one solution",
          leg_limit,
          tcase.image[2][47:0],
          tables.corr_cap
          ));

  // Take the columns that the entries of each basis touch
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    for (int unsigned row = 0; row < Rows; row++) begin
      foreach (code.entries[basis][row][position]) begin
        int unsigned column = code.entries[basis][row][position].col;
        bit seen = 0;
        foreach (used[basis][other]) if (used[basis][other] == column) seen = 1;
        if (!seen) used[basis].push_back(column);
      end
    end
    faults_before[basis] = '0;
    measured[basis] = '0;
  end

  // Draw Y faults on paired columns and single faults elsewhere, none in the last two rounds
  for (int unsigned round_index = 0; round_index < setting.rounds; round_index++) begin
    faults_now[0] = '0;
    faults_now[1] = '0;
    if (setting.bursts && round_index % CommitRounds == 0) begin
      scale = BurstScale[pick.below(3)];
      burst_basis = pick.below(Bases);
    end
    if (round_index + 2 < setting.rounds) begin
      for (int unsigned basis = 0; basis < Bases; basis++) begin
        foreach (used[basis][position]) begin
          int unsigned column = used[basis][position];
          int partner = tables.cfg[basis].partner[column];
          for (int unsigned lane = 0; lane < code.lanes[basis]; lane++) begin
            if (partner >= 0 && basis == 0 && pick.below(10000) < setting.y_rate) begin
              faults_now[0][column*Lanes+lane] = 1'b1;
              faults_now[1][partner*Lanes+lane] = 1'b1;
            end
            if (partner < 0 && pick.below(10000) < (basis == burst_basis ? scale : 1) * setting.single_rate) begin
              faults_now[basis][column*Lanes+lane] = 1'b1;
            end
          end
        end
      end
    end

    // Send the measurement words of X, then Z
    for (int unsigned basis = 0; basis < Bases; basis++) begin
      tb_line_t line;
      measured[basis] ^= code.syndrome(basis, round_index, -1, faults_now[basis], faults_before[basis]);
      faults_before[basis] = faults_now[basis];
      beat_data[basis] = '0;
      for (int unsigned row = 0; row < Rows; row++) begin
        beat_data[basis][row*(SynDataW/Rows)+:Lanes] = measured[basis][row*Lanes+:Lanes];
      end
      line.round = RoundW'(round_index);
      line.basis = basis[0];
      line.final_flag = 0;
      line.last_flag = 0;
      line.data = beat_data[basis];
      tcase.lines.push_back(line);
    end
  end

  // Close with a readout round that adds no detector
  tcase.add_readout(setting.rounds, bit'(code.memory_basis), beat_data[code.memory_basis]);
  return tcase;
endfunction

// Write DEADLINE low for a short hold after each start of a phase 1 of block 0
task automatic cut_pulses(kao_tb_rng pick, output int unsigned pulses);
  pulses = 0;
  while (sb.accepted_rounds < WinRounds && cut_pulsing) @(posedge clk_i);
  cfg_deadline = PulseLowMin;
  while (cut_pulsing) begin
    int unsigned starts = cut_phase1_end[0].size() + cut_phase1_end[1].size();
    while (cut_pulsing && cut_phase1_end[0].size() + cut_phase1_end[1].size() == starts) begin
      @(posedge clk_i);
    end
    if (!cut_pulsing) break;
    wait_cycles(pick.between(PulseDelayMin, PulseDelayMax));
    apb_write(RegDeadline, pick.between(PulseLowMin, PulseLowMax));
    wait_cycles(pick.between(PulseHoldMin, PulseHoldMax));
    apb_write(RegDeadline, DeadlineReset);
    pulses++;
  end
endtask

// Write FIFO_WMARK to 0 for a short hold after a restart leg of block 0 starts while a FIFO
// holds a round, then back to its setting
task automatic cut_wmark_pulses(kao_tb_rng pick, int unsigned watermark, output int unsigned pulses);
  pulses = 0;
  while (cut_pulsing) begin
    int unsigned starts = cut_restarts;
    logic [ApbDataW-1:0] level;
    while (cut_pulsing && cut_restarts == starts) @(posedge clk_i);
    if (!cut_pulsing) break;
    apb_read(block_reg(0, RegFifoLevel), level);
    if (level[6:0] == 0 && level[22:16] == 0) continue;
    apb_write(RegWatermark, 0);
    wait_cycles(pick.between(PulseHoldMin, PulseHoldMax));
    apb_write(RegWatermark, watermark);
    pulses++;
  end
endtask

// Windows whose phase 1 a cut of the given kind ended and whose partner ended its own phase 1
// later, offering a copy, without a cut before its delivery. Under the watermark only a cut
// of a restart leg counts.
function automatic int unsigned cut_then_copy(bit watermark);
  int unsigned found = 0;
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    for (int unsigned k = 0; k < model.windows[basis].size(); k++) begin
      kao_window_state window = model.windows[basis][k];
      kao_window_state partner;
      logic [Lanes-1:0] cond[WinRounds][Cols];
      int unsigned mine;
      int unsigned theirs;
      string missing = "";
      if (!window.first_cut || k >= model.windows[!basis].size()) continue;
      partner = model.windows[!basis][k];
      mine = corr_decoded_before(model, basis, k, 0);
      theirs = corr_decoded_before(model, !basis, k, 0);
      if (watermark ? (!window.status[27] || window.first_legs < 2) : !window.status[28]) begin
        missing = "not the cut kind counted";
      end else if (partner.skipped || partner.adopted) begin
        missing = "partner skipped or flagged";
      end else if (model.offer_of(partner, window.held, cond) != OfferCopy) begin
        missing = "partner offers a token";
      end else if (!partner.phase2 && partner.status[28:27] != 2'b00) begin
        missing = "partner cut before or after its delivery";
      end else if (mine >= cut_phase1_end[basis].size() || theirs >= cut_phase1_end[!basis].size()) begin
        missing = "phase 1 not seen at beat_o";
      end else if (cut_phase1_end[!basis][theirs] <= cut_phase1_end[basis][mine]) begin
        missing = "partner phase 1 ended first";
      end
      if (missing != "") begin
        tb_note($sformatf("basis %0d window %0d: phase 1 cut (%s), not counted: %s", basis, k,
                          window_text(basis, k), missing));
        continue;
      end
      found++;
      tb_note($sformatf(
              "basis %0d window %0d: phase 1 cut (%s) at %0d, partner phase 1 ends at %0d, partner %s",
              basis,
              k,
              window_text(basis, k),
              cut_phase1_end[basis][mine],
              cut_phase1_end[!basis][theirs],
              partner.phase2 ? "ran phase 2" : partner.no_phase2.name()
              ));
    end
  end
  return found;
endfunction

// Run one setting and check it against the model, with DEADLINE pulses or a low watermark
task automatic cut_run(cut_setting_t setting, bit watermark, output int unsigned found);
  kao_tb_case tcase = cut_case(setting);
  kao_tb_rng pick = new(seed, 97);
  int unsigned ends[Phase2Cut+1];
  int unsigned reasons[NoPhase2BothCuts+1];
  int unsigned pulses = 0;
  string shape = "";
  found = 0;
  if (tcase == null) return;
  if (setting.bursts) shape = " with bursts";
  tb_note($sformatf(
          "cut run: %0d rounds, Y rate %0d, single rate %0d per 10,000%s, pace %0d, FIFO_WMARK %0d",
          setting.rounds,
          setting.y_rate,
          setting.single_rate,
          shape,
          setting.pace,
          setting.watermark
          ));
  cfg_debug = 1;
  cfg_watermark = setting.watermark;
  cfg_deadline = DeadlineReset;
  u_source.pace = setting.pace;
  cut_watch_start();

  // Play the stream, with DEADLINE pulses in the deadline form
  cut_pulsing = !watermark || setting.pulses;
  fork
    begin
      start_case(tcase);
      cut_pulsing = 0;
    end
    if (!watermark) cut_pulses(pick, pulses);
    else if (setting.pulses) cut_wmark_pulses(pick, setting.watermark, pulses);
  join
  end_case();
  cut_watch = 0;
  cfg_watermark = WatermarkReset;
  cfg_deadline = DeadlineReset;
  u_source.pace = RoundCycles;
  if (!watermark) tb_note($sformatf("%0d DEADLINE pulses", pulses));
  else if (setting.pulses) tb_note($sformatf("%0d FIFO_WMARK pulses", pulses));

  // Check the counters exactly and report the ends of correlated mode
  corr_tally(ends, reasons);
  corr_report(ends, reasons);
  if (!model.corr_mode) tb_error("the model did not take correlated mode from the image");
  if (sb.mismatches != 0) tb_error($sformatf("%0d model mismatches", sb.mismatches));
  if (model.adopted_decoded != 0) tb_error("a window was flagged STORE_ERR in a run without store errors");
  if (counters[CntCorrLegs] != model.corr_legs || counters[CntCorrWins] != model.corr_wins) begin
    tb_error($sformatf(
             "CNT_CORR_LEGS %0d and CNT_CORR_WINS %0d, the model gives %0d and %0d",
             counters[CntCorrLegs],
             counters[CntCorrWins],
             model.corr_legs,
             model.corr_wins
             ));
  end
  found = cut_then_copy(watermark);
  tb_note($sformatf("cut run: %0d windows with a phase-1 cut and a later copy of the partner", found));
endtask

function automatic cut_setting_t cut_setting(int unsigned rounds, int unsigned y_rate,
                                             int unsigned single_rate, bit bursts, bit pulses,
                                             int unsigned pace, int unsigned watermark,
                                             int unsigned image_seed);
  cut_setting_t setting;
  setting.rounds = rounds;
  setting.y_rate = y_rate;
  setting.single_rate = single_rate;
  setting.bursts = bursts;
  setting.pulses = pulses;
  setting.pace = pace;
  setting.watermark = watermark;
  setting.image_seed = image_seed;
  return setting;
endfunction

// Run the settings in turn until one reaches a window of the kind counted
task automatic test_corr_cut_no_phase2(bit watermark);
  cut_setting_t settings[$];
  int unsigned total = 0;
  string kind = "deadline";
  if (watermark) begin
    kind = "watermark";
    for (int unsigned step = 0; step < 4; step++) begin
      settings.push_back(cut_setting(40, 60, 60, 1, 0, 160 + 40 * (step % 3), step % 4, seed + step));
    end
    for (int unsigned step = 4; step < 8; step++) begin
      settings.push_back(cut_setting(40, 60, 60, 1, 1, 120 + 20 * (step % 3), 8, seed + step));
    end
  end else begin
    for (int unsigned step = 0; step < 8; step++) begin
      settings.push_back(cut_setting(40, 30, 20, step % 2 == 0, 0, (step % 4 < 2) ? 200 : 320,
                                     WatermarkReset, seed + step));
    end
  end
  foreach (settings[index]) begin
    int unsigned found;
    cut_run(settings[index], watermark, found);
    total += found;
    tb_note($sformatf("cut run %0d of %0d: %0d windows", index + 1, settings.size(), found));
    if (total != 0 || errors != 0) break;
  end
  tb_note($sformatf("%0d windows with a phase-1 %s cut and a later copy from the partner", total,
                    kind));
  if (total == 0) begin
    tb_error($sformatf("no run gave a window whose phase 1 a %s cut ended before its partner offered a copy",
                       kind));
  end
endtask

`else

// Fail at once where the RTL has no correlated mode or no issue probe
task automatic test_corr_cut_no_phase2(bit watermark);
  tb_error("this build has no correlated mode (kao_relay_corr) or no issued-beat probe");
endtask

`endif
`endif
