// Several hundred rounds at low noise, FIFO level every round

task automatic test_long_run();
  kao_tb_case  tcase = open_case("long_run", 1);
  int unsigned per_round;
  if (tcase == null) return;
  cfg_level_check = 1;
  run_case(tcase);
  if (level_samples + 4 < tcase.lines.size() / 2) begin
    tb_error($sformatf("FIFO level sampled only %0d times", level_samples));
  end

  // Check the SRAM access budget
  if (counters[CntRounds] != 0) begin
    per_round = counters[CntSramAccess] / counters[CntRounds];
    tb_note($sformatf("long run: %0d SRAM accesses per round, budget 2000", per_round));
    if (per_round >= 2000)
      tb_error($sformatf("%0d SRAM accesses per round exceed the budget", per_round));
  end
endtask

// The same kind of stream in debug mode, with the correction beats of every round
task automatic test_long_run_debug();
  kao_tb_case  tcase = open_case("long_run_debug", 1);
  int unsigned round_beats;
  int unsigned correction_beats;
  if (tcase == null) return;
  cfg_debug = 1;
  run_case(tcase);

  // Count the beats of each kind that left the block
  round_beats = 0;
  correction_beats = 0;
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    foreach (sb.windows[basis][index]) begin
      foreach (sb.windows[basis][index].users[position]) begin
        case (sb.windows[basis][index].users[position][2:1])
          FrameRound: round_beats++;
          FrameCorrection: correction_beats++;
          default: ;
        endcase
      end
    end
  end
  tb_note($sformatf(
          "long run in debug mode: %0d round beats, %0d correction beats, %0d lanes built",
          round_beats,
          correction_beats,
          Lanes
          ));
  if (round_beats == 0) tb_error("no round beat committed");
  if (correction_beats != CorrectionBeats * round_beats) begin
    tb_error($sformatf(
             "%0d correction beats for %0d round beats, expected %0d per round",
             correction_beats,
             round_beats,
             CorrectionBeats
             ));
  end
endtask
