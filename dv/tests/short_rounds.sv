// Experiments of 1 to 13 rounds

// Check the last round of each basis, which ends one round early outside the memory basis
task automatic check_last_rounds(string name, int unsigned total);
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    int expected_last = int'(total) - 1 - int'(basis != code.memory_basis);
    if (sb.last_round[basis] != expected_last) begin
      tb_error($sformatf(
               "%s: basis %0d ended at round %0d in a %0d-round experiment",
               name,
               basis,
               sb.last_round[basis],
               total
               ));
    end
  end
endtask

task automatic test_short_rounds();
  for (int unsigned run = 0; run < 26; run++) begin
    int unsigned total = run % 13 + 1;
    kao_tb_case tcase = open_case($sformatf(run < 13 ? "short_%0d" : "short_z_%0d", total));
    if (tcase == null) continue;
    tb_note($sformatf("short rounds: experiment of %0d rounds, memory basis %s", total,
                      run < 13 ? "X" : "Z"));
    cfg_debug = total[0];
    run_case(tcase);
    check_last_rounds("short rounds", total);
  end
endtask
