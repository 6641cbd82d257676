// Several hundred rounds at low noise, FIFO level every round

// Slack of the FIFO level bounds in cycles. The frame lag counts only cycles in which the consumer
// was ready, each of which takes a beat out of the 16-beat output FIFO. No time limit for loading
// a round into a free buffer is specified, so the load allowance is the testbench's own.
localparam int unsigned LevelWriteLag = 16;
localparam int unsigned LevelFrameLag = 32;
localparam int unsigned LevelLoadAllowance = 128;

// Last cycle at which window k of a basis can still hold its buffer, or -1 if it never left
function automatic longint level_release(int unsigned basis, int unsigned k);
  longint release_cycle;
  if (k >= sb.windows[basis].size()) return -1;
  release_cycle = longint'(sb.windows[basis][k].end_cycle);

  // Wait for the escalation record as well, which the buffer serves before it returns
  if (sb.windows[basis][k].beats[0][31]) begin
    foreach (sb.records[index]) begin
      kao_tb_record record = sb.records[index];
      if (record.words.size() != 0 && record.words[0][47] == basis[0] &&
          record.words[0][13:0] == k[13:0] && longint'(record.cycle) > release_cycle) begin
        release_cycle = longint'(record.cycle);
      end
    end
  end
  return release_cycle;
endfunction

// Window k of a basis certainly still held its buffer when the consumer had been ready for the
// given number of cycles, because its status beat had not yet entered the output FIFO
function automatic bit level_held(int unsigned basis, int unsigned k, longint ready_cycles);
  if (k >= sb.windows[basis].size()) return 1;
  return longint'(sb.windows[basis][k].start_ready) > ready_cycles + LevelFrameLag;
endfunction

// Compare every FIFO_LEVEL sample with the rounds that must wait and the rounds that must be gone
function automatic void check_fifo_levels();
  int unsigned waiting_samples = 0;
  int unsigned largest[Bases];
  foreach (largest[basis]) largest[basis] = 0;
  foreach (level_log[position]) begin
    tb_level_t sample = level_log[position];
    longint first_cycle = longint'(sample.first_cycle);
    longint last_cycle = longint'(sample.last_cycle);
    bit waited = 0;
    if ((sample.level & ~32'h007F_007F) != 0) begin
      tb_error(
          $sformatf(
          "FIFO_LEVEL 0x%08h after round %0d sets reserved bits", sample.level, sample.round_index
          ));
    end
    for (int unsigned basis = 0; basis < Bases; basis++) begin
      int unsigned level = basis ? int'(sample.level[22:16]) : int'(sample.level[6:0]);
      int unsigned taken = 0;
      int unsigned waiting = 0;
      int unsigned gone = 0;
      int unsigned most;

      // Count the rounds taken so far, those held back by a busy buffer and those overdue
      foreach (sb.arrival[basis][round_index]) begin
        longint arrival = longint'(sb.arrival[basis][round_index]);
        longint free_cycle = arrival;
        int unsigned window = round_index / CommitRounds;
        if (arrival > last_cycle) break;
        taken++;

        // Rounds from 4k + 8 on also load into the buffer that window k keeps until its release
        if (window >= 2) begin
          longint release_cycle = level_release(basis, window - 2);
          bit held = level_held(basis, window - 2, longint'(sample.ready_cycles));
          if (release_cycle < 0) free_cycle = -1;
          else if (release_cycle > free_cycle) free_cycle = release_cycle;
          if (held && arrival + LevelWriteLag <= first_cycle) waiting++;
        end
        if (free_cycle >= 0 && free_cycle + LevelLoadAllowance <= first_cycle) gone++;
      end
      most = taken - gone;
      if (most > FifoRounds) most = FifoRounds;

      if (level < waiting || level > most) begin
        tb_error($sformatf(
                 "basis %0d: FIFO level %0d after round %0d, expected %0d to %0d with %0d rounds taken",
                 basis,
                 level,
                 sample.round_index,
                 waiting,
                 most,
                 taken
                 ));
      end else if (level != 0) begin
        tb_note($sformatf(
                "basis %0d: FIFO level %0d after round %0d, within %0d to %0d",
                basis,
                level,
                sample.round_index,
                waiting,
                most
                ));
      end
      if (level > largest[basis]) largest[basis] = level;
      if (waiting != 0) waited = 1;
    end
    waiting_samples += waited;
  end
  tb_note($sformatf(
          "FIFO level: %0d samples, %0d with a round held for a busy buffer, largest X %0d Z %0d",
          level_log.size(),
          waiting_samples,
          largest[0],
          largest[1]
          ));
endfunction

task automatic test_long_run();
  kao_tb_case  tcase = open_case("long_run", 1);
  int unsigned per_round;
  if (tcase == null) return;
  cfg_level_check = 1;
  run_case(tcase);
  if (level_log.size() + 4 < tcase.lines.size() / 2) begin
    tb_error($sformatf("FIFO level sampled only %0d times", level_log.size()));
  end
  check_fifo_levels();

  // Check that the FIFOs drained and that no beat overflowed or broke the sequence
  apb_expect(RegBlockBase + RegFifoLevel, '1, 32'h0, "FIFO_LEVEL after the drain");
  apb_expect(RegBlockBase + RegStatus, 32'h0000_0070, 32'h0, "STATUS after the drain");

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
