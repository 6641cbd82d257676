// Correlated mode

// Split a line of the case notes into its words
function automatic void split_words(string text, ref string words[$]);
  string word = "";
  words.delete();
  for (int position = 0; position < text.len(); position++) begin
    byte character = text[position];
    if (character == " " || character == "\t" || character == "\n" || character == "\r") begin
      if (word != "") words.push_back(word);
      word = "";
    end else begin
      word = {word, string'(character)};
    end
  end
  if (word != "") words.push_back(word);
endfunction

// Read the end of correlated mode of every window of a basis from the case notes, which the
// NumPy decoder wrote (phase2_x and phase2_z, one k:kind per window)
function automatic bit corr_notes(kao_tb_case tcase, int unsigned basis, ref string kinds[$]);
  string key = (basis == 0) ? "phase2_x" : "phase2_z";
  string text;
  string words[$];
  int fd = $fopen({tcase.dir, "/case.txt"}, "r");
  kinds.delete();
  if (fd == 0) return 0;
  while ($fgets(
      text, fd
  ) > 0) begin
    split_words(text, words);
    if (words.size() == 0 || words[0] != key) continue;
    for (int position = 1; position < words.size(); position++) begin
      string expected = $sformatf("%0d:", position - 1);
      string entry = words[position];
      if (entry.len() <= expected.len() || entry.substr(0, expected.len() - 1) != expected) begin
        $fclose(fd);
        return 0;
      end
      kinds.push_back(entry.substr(expected.len(), entry.len() - 1));
    end
  end
  $fclose(fd);
  return kinds.size() != 0;
endfunction

// The model's end of correlated mode for window k, in the words of the case notes. A token
// from a D1 whose paired bits all lie outside the shared rounds has a word of its own there.
function automatic bit corr_kind_matches(int unsigned basis, int unsigned k, string noted,
                                         output string seen);
  case (model.phase2_outcome(
      basis[0], k
  ))
    Phase2Lower: seen = "lower";
    Phase2NotLower: seen = "kept";
    Phase2Rescue: seen = "after_failure_commit";
    Phase2Cap: seen = "cap";
    Phase2Cut: seen = "cut";
    default: begin
      case (model.no_phase2_reason(
          basis[0], k
      ))
        NoPhase2AllZero: seen = "skipped";
        NoPhase2NoPartner: seen = "no_partner_window";
        NoPhase2TokenAllZero: seen = "partner_skipped";
        NoPhase2TokenNoPaired: seen = "no_paired_bit";
        default: seen = model.no_phase2_reason(basis[0], k).name();
      endcase
    end
  endcase
  if (seen == "no_paired_bit" && noted == "unshared_only") return 1;
  return seen == noted;
endfunction

// Count the ends of phase 2 and the reasons for no phase 2 over the windows of the run
function automatic void corr_tally(output int unsigned ends[Phase2Cut+1],
                                   output int unsigned reasons[NoPhase2BothCuts+1]);
  ends = '{default: 0};
  reasons = '{default: 0};
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    for (int unsigned k = 0; k < model.windows_predicted(basis[0]); k++) begin
      ends[model.phase2_outcome(basis[0], k)]++;
      reasons[model.no_phase2_reason(basis[0], k)]++;
    end
  end
endfunction

function automatic void corr_report(int unsigned ends[Phase2Cut+1],
                                    int unsigned reasons[NoPhase2BothCuts+1]);
  string text = "";
  for (int outcome = Phase2Lower; outcome <= Phase2Cut; outcome++) begin
    phase2_e value = phase2_e'(outcome);
    text = {text, $sformatf(" %s %0d", value.name(), ends[outcome])};
  end
  tb_note({"phase 2 ends:", text});
  text = "";
  for (int reason = NoPhase2ModeClear; reason <= NoPhase2BothCuts; reason++) begin
    no_phase2_e value = no_phase2_e'(reason);
    text = {text, $sformatf(" %s %0d", value.name(), reasons[reason])};
  end
  tb_note({"no phase 2:", text});
  tb_note($sformatf(
          "CNT_CORR_LEGS %0d, CNT_CORR_WINS %0d, CNT_WM_CUTS %0d, CNT_DL_CUTS %0d, %0d windows",
          counters[CntCorrLegs],
          counters[CntCorrWins],
          counters[CntWatermarkCuts],
          counters[CntDeadlineCuts],
          sb.count_windows
          ));
endfunction

// Run a correlated case and compare the end of correlated mode that the model read from the
// beats with the one of the NumPy decoder. A window is left out when it or its partner was cut.
task automatic test_correlated(string name, bit debug);
  kao_tb_case tcase = open_case(name);
  int unsigned ends[Phase2Cut+1];
  int unsigned reasons[NoPhase2BothCuts+1];
  int unsigned compared = 0;
  int unsigned left_out = 0;
  string kinds[Bases][$];
  if (tcase == null) return;
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    if (!corr_notes(tcase, basis, kinds[basis])) begin
      tb_error($sformatf("%s: no phase2_%s line in the case notes", name, basis ? "z" : "x"));
      return;
    end
  end
  cfg_debug = debug;
  run_case(tcase);
  corr_tally(ends, reasons);
  corr_report(ends, reasons);
  if (!model.corr_mode) tb_error("the model did not take correlated mode from the image");

  // Compare every window that no cut touched
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    if (kinds[basis].size() != model.windows_predicted(basis[0])) begin
      tb_error($sformatf(
               "basis %0d: the notes give %0d windows, the model predicted %0d",
               basis,
               kinds[basis].size(),
               model.windows_predicted(
                   basis[0]
               )
               ));
      continue;
    end
    foreach (kinds[basis][k]) begin
      string seen;
      bit cut = sb.windows[basis][k].beats[0][28:27] != 2'b00;
      if (k < sb.windows[!basis].size()) cut |= sb.windows[!basis][k].beats[0][28:27] != 2'b00;
      if (cut) begin
        left_out++;
        continue;
      end
      compared++;
      if (!corr_kind_matches(basis, k, kinds[basis][k], seen)) begin
        tb_error($sformatf(
                 "basis %0d window %0d: %s from the beats, the NumPy decoder gives %s",
                 basis,
                 k,
                 seen,
                 kinds[basis][k]
                 ));
      end
    end
  end
  tb_note($sformatf(
          "%0d windows compared with the case notes, %0d left out for a cut", compared, left_out));
  if (compared == 0) tb_error("no window compared with the case notes");
endtask

// Run corr_bb72 with a short DEADLINE or a watermark of 0, so that cuts end windows while they
// wait for their partner or inside phase 2
task automatic test_correlated_cuts(bit watermark);
  kao_tb_case tcase = open_case("corr_bb72");
  int unsigned ends[Phase2Cut+1];
  int unsigned reasons[NoPhase2BothCuts+1];
  int unsigned hits;
  if (tcase == null) return;
  cfg_debug = 1;
  if (watermark) cfg_watermark = 0;
  else cfg_deadline = 600;
  run_case(tcase);
  corr_tally(ends, reasons);
  corr_report(ends, reasons);
  hits = ends[Phase2Cut] + reasons[NoPhase2BothCuts] + reasons[NoPhase2PartnerCut];
  hits += watermark ? reasons[NoPhase2Watermark] : reasons[NoPhase2Deadline];
  if (hits == 0) tb_error("no cut ended a phase 2 or kept one from starting");
endtask
