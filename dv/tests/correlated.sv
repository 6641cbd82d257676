// Correlated mode

// Open a case and set correlated mode in its image. The css cases pair the two data blocks of
// X and Z, and their Lambda1 is 0, so a conditioned column costs nothing in phase 2.
function automatic kao_tb_case correlated_case(string name, int unsigned corr_cap);
  kao_tb_case tcase = open_case(name);
  if (tcase == null) return null;
  tcase.image[1][24] = 1'b1;
  tcase.image[1][37:32] = 6'(corr_cap);
  image_seal(tcase.image);
  tb_note($sformatf("%s with correlated mode set and a phase-2 cap of %0d", name, corr_cap));
  return tcase;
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
endfunction

// Run a css case in correlated mode and require phase-2 legs and correlated commits
task automatic test_correlated(string name, bit debug);
  kao_tb_case tcase = correlated_case(name, 8);
  int unsigned ends[Phase2Cut+1];
  int unsigned reasons[NoPhase2BothCuts+1];
  if (tcase == null) return;
  cfg_debug = debug;
  run_case(tcase);

  // Report what the model read from the beats
  corr_tally(ends, reasons);
  corr_report(ends, reasons);
  tb_note($sformatf(
          "CNT_CORR_LEGS %0d, CNT_CORR_WINS %0d, %0d windows",
          counters[CntCorrLegs],
          counters[CntCorrWins],
          sb.count_windows
          ));

  // Check that the mode took effect
  if (!model.corr_mode) tb_error("the model did not take correlated mode from the image");
  if (reasons[NoPhase2ModeClear] != 0) tb_error("windows decoded with the mode clear");
  if (counters[CntCorrLegs] == 0) tb_error("no phase-2 leg started");
  if (sb.count_correlated == 0) tb_error("no window committed a phase-2 decision");
  if (ends[Phase2Lower] == 0) tb_error("no phase 2 committed a lower weight");
endtask

// A DEADLINE too short for the two phases, so that windows end while they wait for their
// partner or inside phase 2
task automatic test_correlated_deadline();
  kao_tb_case tcase = correlated_case("bb72_x", 8);
  int unsigned ends[Phase2Cut+1];
  int unsigned reasons[NoPhase2BothCuts+1];
  if (tcase == null) return;
  cfg_debug = 1;
  cfg_deadline = 600;
  run_case(tcase);
  corr_tally(ends, reasons);
  corr_report(ends, reasons);
  if (sb.count_dl_cuts == 0) tb_error("no deadline cut at DEADLINE 600");
  if (ends[Phase2Cut] + reasons[NoPhase2Deadline] + reasons[NoPhase2BothCuts] +
      reasons[NoPhase2PartnerCut] == 0) begin
    tb_error("no deadline cut kept or ended a phase 2");
  end
endtask
