// Testbench shared types and checks

package kao_tb_pkg;
  import kao_pkg::*;
  import kao_model_pkg::*;

  // Run state
  longint unsigned cycle;
  int unsigned errors;
  string first_error = "";
  string test_name = "none";

  function automatic void tb_error(string message);
    errors++;
    if (first_error == "") first_error = message;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, message);
    else if (errors == 21) $display("ERROR @%0d: further errors not printed", cycle);
  endfunction

  function automatic void tb_note(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  // Seeded random streams, one per component
  class kao_tb_rng;
    int unsigned state;

    function new(int unsigned seed, int unsigned stream);
      state = (seed * 32'h9E37_79B9) ^ (stream * 32'h85EB_CA6B) ^ 32'h2545_F491;
      if (state == 0) state = 32'h1;
      repeat (4) void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return next() % limit;
    endfunction

    function int unsigned between(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // Sequence errors the stream can carry
  typedef enum int unsigned {
    InjectNone,
    InjectWrongRound,
    InjectWrongBasis,
    InjectMissingLast,
    InjectLastOnX,
    InjectReadoutWrongBasis,
    InjectReadoutNoLast,
    InjectLastOnReadout,
    InjectLastMismatch,
    InjectAfterLast,
    InjectAfterReadout
  } tb_inject_e;

  // Rounds on which the control system sets the last-round flag
  typedef enum int unsigned {
    LastAtReadout,
    LastClear,
    LastAtEnd
  } tb_last_mode_e;

  // Stream beat of a case file
  typedef struct {
    logic [RoundW-1:0] round;
    bit basis;
    bit final_flag;
    bit last_flag;
    logic [SynDataW-1:0] data;
  } tb_line_t;

  // Test case read from a case folder
  class kao_tb_case;
    string dir;
    logic [ImageWordW-1:0] image[$];
    tb_line_t lines[$];
    bit ends_with_stop;
    string info[string];

    function new(string dir);
      this.dir = dir;
    endfunction

    function bit load();
      int fd;
      string text;
      logic [63:0] word;
      int unsigned round_value;
      int unsigned basis_value;
      int unsigned final_value;
      logic [127:0] data;
      string key;
      string value;

      // Read the image
      fd = $fopen({dir, "/image.hex"}, "r");
      if (fd == 0) begin
        tb_error({"cannot open ", dir, "/image.hex"});
        return 0;
      end
      while ($fgets(
          text, fd
      ) > 0) begin
        if (text.len() < 2 || text.substr(0, 1) == "//") continue;
        if ($sscanf(text, "%h", word) == 1) image.push_back(word);
      end
      $fclose(fd);

      // Read the optional stream
      fd = $fopen({dir, "/rounds.txt"}, "r");
      if (fd != 0) begin
        while ($fgets(
            text, fd
        ) > 0) begin
          if (text.len() < 2 || text.substr(0, 1) == "//") continue;
          if (text.substr(0, 3) == "stop") begin
            ends_with_stop = 1;
            continue;
          end
          if ($sscanf(text, "%d %d %d %h", round_value, basis_value, final_value, data) == 4) begin
            tb_line_t line;
            line.round = RoundW'(round_value);
            line.basis = basis_value[0];
            line.final_flag = final_value[0];
            line.last_flag = 1'b0;
            line.data = data;
            lines.push_back(line);
          end
        end
        $fclose(fd);
      end

      // Read the case notes
      fd = $fopen({dir, "/case.txt"}, "r");
      if (fd != 0) begin
        while ($fgets(
            text, fd
        ) > 0) begin
          if (text.len() < 2 || text.substr(0, 1) == "//") continue;
          if ($sscanf(text, "%s %s", key, value) == 2) info[key] = value;
        end
        $fclose(fd);
      end
      if (ends_with_stop) begin
        tb_note($sformatf(
                "case %s: %0d image words, %0d stream beats, ends with STOP",
                dir,
                image.size(),
                lines.size()
                ));
      end else begin
        tb_note($sformatf(
                "case %s: %0d image words, %0d stream beats", dir, image.size(), lines.size()));
      end
      return 1;
    endfunction

    function int info_int(string key, int fallback);
      int value;
      if (!info.exists(key)) return fallback;
      if ($sscanf(info[key], "%d", value) != 1) return fallback;
      return value;
    endfunction

    // Append a syndrome round with the same beat in both bases
    function void add_round(int unsigned round, logic [SynDataW-1:0] data);
      tb_line_t line;
      line.round = RoundW'(round);
      line.final_flag = 0;
      line.last_flag = 0;
      line.data = data;
      line.basis = 0;
      lines.push_back(line);
      line.basis = 1;
      lines.push_back(line);
    endfunction

    // Append the readout round, which only the memory basis sends
    function void add_readout(int unsigned round, bit basis, logic [SynDataW-1:0] data);
      tb_line_t line;
      line.round = RoundW'(round);
      line.basis = basis;
      line.final_flag = 1;
      line.last_flag = 0;
      line.data = data;
      lines.push_back(line);
    endfunction
  endclass

  // CRC-32 of the image bytes below the CRC word, as zlib computes it
  function automatic logic [31:0] image_crc(logic [ImageWordW-1:0] words[$]);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int unsigned index = 0; index < ImageWords - 1; index++) begin
      for (int unsigned byte_index = 0; byte_index < 8; byte_index++) begin
        crc ^= 32'(words[index][8*byte_index+:8]);
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
        end
      end
    end
    return ~crc;
  endfunction

  function automatic void image_seal(ref logic [ImageWordW-1:0] words[$]);
    words[ImageWords-1][31:0] = image_crc(words);
  endfunction

  // Code of one basis, parsed from the image without the checker's rules
  typedef struct {
    bit offset;
    int unsigned col;
    int unsigned shift_x;
    int unsigned shift_y;
  } tb_entry_t;

  class kao_tb_code;
    int unsigned memory_basis;
    int unsigned lanes[Bases];
    int unsigned size_l[Bases];
    int unsigned size_m[Bases];
    int unsigned row_beats[Bases][Rows];
    bit [Rows-1:0] first_row_mask[Bases];
    bit [Cols-1:0] final_col_mask[Bases];
    tb_entry_t entries[Bases][Rows][$];
    logic [ObsW-1:0] obs[Bases][Cols][Lanes];

    function void parse(logic [ImageWordW-1:0] words[$]);
      memory_basis = words[1][0];
      for (int unsigned basis = 0; basis < Bases; basis++) begin
        int unsigned base = SectionBase[basis];
        logic [63:0] geometry = words[base];
        lanes[basis] = geometry[6:0];
        size_l[basis] = geometry[14:8];
        size_m[basis] = geometry[22:16];
        row_beats[basis][0] = geometry[26:24];
        row_beats[basis][1] = geometry[30:28];
        first_row_mask[basis] = geometry[33:32];
        final_col_mask[basis] = geometry[47:36];
        for (int unsigned row = 0; row < Rows; row++) begin
          entries[basis][row].delete();
          for (int unsigned beat = 0; beat < row_beats[basis][row] && beat < MaxBeats; beat++) begin
            for (int unsigned position = 0; position < Slots; position++) begin
              logic [31:0] field = words[base+2+(row*4+beat)*4+position/2][32*(position%2)+:32];
              if (field[0]) begin
                tb_entry_t entry;
                entry.offset = field[1];
                entry.col = field[7:4];
                entry.shift_x = field[13:8];
                entry.shift_y = field[21:16];
                entries[basis][row].push_back(entry);
              end
            end
          end
        end
        for (int unsigned col = 0; col < Cols; col++) begin
          for (int unsigned lane = 0; lane < Lanes; lane++) begin
            obs[basis][col][lane] = words[base+SectionObs+16*col+lane/4][16*(lane%4)+:16];
          end
        end
      end
    endfunction

    function int unsigned permute(int unsigned basis, int unsigned lane, tb_entry_t entry);
      int unsigned m = size_m[basis];
      int unsigned l = size_l[basis];
      int unsigned c1 = lane / m;
      int unsigned c2 = lane % m;
      return ((c1 + entry.shift_x) % l) * m + (c2 + entry.shift_y) % m;
    endfunction

    // Rows that have decoded layers in a round
    function bit row_checked(int unsigned basis, int unsigned row, int unsigned round_index);
      if (row_beats[basis][row] == 0) return 0;
      if (round_index != 0) return 1;
      return basis == memory_basis && first_row_mask[basis][row];
    endfunction

    // Detector word of a round from two measurement words
    function logic [DetW-1:0] detectors(int unsigned basis, int unsigned round_index,
                                        logic [DetW-1:0] now, logic [DetW-1:0] previous);
      logic [DetW-1:0] result = (round_index == 0) ? now : now ^ previous;
      for (int unsigned row = 0; row < Rows; row++) begin
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          if (lane >= lanes[basis] || !row_checked(basis, row, round_index)) begin
            result[row*Lanes+lane] = 1'b0;
          end
        end
      end
      return result;
    endfunction

    // Syndrome of the faults of rounds n and n - 1
    function logic [DetW-1:0] syndrome(int unsigned basis, int unsigned round_index, int last_round,
                                       logic [Cols*Lanes-1:0] now, logic [Cols*Lanes-1:0] previous);
      logic [DetW-1:0] result = '0;
      for (int unsigned row = 0; row < Rows; row++) begin
        if (!row_checked(basis, row, round_index)) continue;
        foreach (entries[basis][row][position]) begin
          tb_entry_t entry = entries[basis][row][position];
          int fault_round = int'(round_index) - int'(entry.offset);
          if (fault_round < 0) continue;
          if (fault_round == last_round && !final_col_mask[basis][entry.col]) continue;
          for (int unsigned lane = 0; lane < lanes[basis]; lane++) begin
            int unsigned fault_lane = permute(basis, lane, entry);
            logic fault_bit = entry.offset ? previous[entry.col*Lanes+fault_lane]
                                           : now[entry.col*Lanes+fault_lane];
            result[row*Lanes+lane] ^= fault_bit;
          end
        end
      end
      return result;
    endfunction

    function logic [ObsW-1:0] frame_update(int unsigned basis, logic [Cols*Lanes-1:0] faults);
      logic [ObsW-1:0] result = '0;
      for (int unsigned col = 0; col < Cols; col++) begin
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          if (faults[col*Lanes+lane]) result ^= obs[basis][col][lane];
        end
      end
      return result;
    endfunction
  endclass

  // Status beat fields
  function automatic int unsigned status_iterations(logic [31:0] status);
    return status[20:12];
  endfunction

  function automatic int unsigned status_legs(logic [31:0] status);
    return status[24:21];
  endfunction

  // Engine beat seen at the issue point of the engine pipeline
  typedef struct {
    longint unsigned cycle;
    ctx_t ctx;
    beat_kind_e kind;
    logic [BeatW-1:0] beat;
    bit first;
    bit last;
    bit iter_first;
    bit restart;
  } tb_issue_t;

  // One window as it left the frame stream
  class kao_tb_window;
    int unsigned basis;
    int unsigned index;
    logic [FrmDataW-1:0] beats[$];
    logic [FrmUserW-1:0] users[$];
    longint unsigned start_ready;
    longint unsigned start_cycle;
    longint unsigned end_cycle;
  endclass

  // Escalation write seen by the host memory
  class kao_tb_record;
    logic [AxiAddrW-1:0] addr;
    logic [AxiIdW-1:0] id;
    logic [1:0] resp;
    logic [ImageWordW-1:0] words[$];
    longint unsigned cycle;
    longint unsigned issued;
    longint unsigned answered = '1;

    // Fate of the write under the ring rules, set by ring_mark
    bit ignored;
    bit published;
    bit failed;

    function int unsigned key();
      return {words[0][58:57], words[0][47], words[0][13:0]};
    endfunction
  endclass

  // Escalation writes of every block in ring order
  kao_tb_record ring_records[$];

  // Records that a test broke in the escalation queue, by key, which are written but not published
  bit esc_unpublished[int unsigned];

  // Mark every ring write as ignored, failed or published. An error response that is not
  // itself ignored makes every write issued up to that response ignored. A record that the
  // test broke in the queue is answered OKAY and still not published.
  function automatic void ring_mark(output int unsigned ignored_count);
    longint unsigned error_answer = 0;
    bit any_error = 0;
    ignored_count = 0;
    foreach (ring_records[position]) begin
      kao_tb_record record = ring_records[position];
      record.ignored = any_error && record.issued <= error_answer;
      record.failed = !record.ignored && record.resp != 2'b00;
      record.published = !record.ignored && record.resp == 2'b00 &&
          !esc_unpublished.exists(record.key());
      ignored_count += record.ignored;
      if (record.failed) begin
        any_error = 1;
        error_answer = record.answered;
      end
    end
  endfunction

  // FIFO_LEVEL read while the stream runs, with the cycles around its setup phase
  typedef struct {
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    longint unsigned ready_cycles;
    int unsigned round_index;
    logic [ApbDataW-1:0] level;
  } tb_level_t;

  // Accepted syndrome beat
  typedef struct {
    logic [SynDataW-1:0] data;
    logic [RoundW-1:0] round;
    bit basis;
    bit final_flag;
    bit last_flag;
    longint unsigned cycle;
  } tb_beat_t;

  // Testbench processes at one edge may disagree on the cycle count by one
  localparam int unsigned DeadlineSlack = 2;

  // Scoreboard
  class kao_tb_sb;
    kao_model model;
    kao_tb_code code;
    int unsigned block;
    bit debug;

    // CTRL.DEBUG per window where a test changes it during a run, -1 where the run's value holds
    int debug_plan[Bases][$];
    bit esc_enable;
    bit halted;
    bit defer;
    bit stopped;
    bit readout_seen;
    tb_beat_t deferred[$];
    int unsigned accepted_beats;
    int unsigned pushed_beats;
    int unsigned accepted_rounds;
    logic [DetW-1:0] meas[Bases][$];
    int last_round[Bases];
    kao_tb_window windows[Bases][$];
    kao_tb_window order[$];
    kao_tb_record records[$];
    int unsigned next_round[Bases];
    int unsigned mismatches;

    // Arrival cycle of every round taken, per basis, and the cycle its last round became known.
    // Stamp events with the package counter and never with a copy made in another clocked
    // block. The counter changes only by a nonblocking assignment, so every clocked process
    // reads the same cycle in whatever order the simulator runs them.
    longint unsigned arrival[Bases][$];
    longint unsigned known_cycle[Bases];
    longint unsigned stop_cycle;

    // Tallies of the status beats
    int unsigned count_windows;
    int unsigned count_converged;
    int unsigned count_unconverged;
    int unsigned count_skipped;
    int unsigned count_iterations;
    int unsigned count_legs;
    int unsigned count_wm_cuts;
    int unsigned count_dl_cuts;
    int unsigned count_escalated;
    int unsigned count_correlated;

    // Windows whose partner in the other basis is not resolved yet, in arrival order
    kao_tb_window waiting[$];

    // Windows that read a failing word and may or must carry STORE_ERR, and the flips of the
    // detector rounds that those windows decode as read
    bit store_err_allowed[Bases][int];
    bit store_err_required[Bases][int];
    logic [DetW-1:0] round_flip[Bases][int];
    int unsigned count_store_err;

    function new(kao_model model, kao_tb_code code, int unsigned block = 0);
      this.model = model;
      this.code  = code;
      this.block = block;
      model.block = block;
    endfunction

    function void start_run(bit debug, bit esc_enable);
      this.debug = debug;
      this.esc_enable = esc_enable;
      halted = 0;
      stopped = 0;
      stop_cycle = 0;
      readout_seen = 0;
      deferred.delete();
      accepted_beats = 0;
      pushed_beats = 0;
      accepted_rounds = 0;
      order.delete();
      records.delete();
      mismatches = 0;
      count_windows = 0;
      count_converged = 0;
      count_unconverged = 0;
      count_skipped = 0;
      count_iterations = 0;
      count_legs = 0;
      count_wm_cuts = 0;
      count_dl_cuts = 0;
      count_escalated = 0;
      count_correlated = 0;
      waiting.delete();
      count_store_err = 0;
      for (int unsigned basis = 0; basis < Bases; basis++) begin
        store_err_allowed[basis].delete();
        store_err_required[basis].delete();
        round_flip[basis].delete();
        meas[basis].delete();
        arrival[basis].delete();
        windows[basis].delete();
        debug_plan[basis].delete();
        last_round[basis]  = -1;
        known_cycle[basis] = 0;
        next_round[basis]  = 0;
      end
      model.set_esc_enable(esc_enable);
      model.start_run();
      model.clear_store_errors();
    endfunction

    // Window k of a basis read a failing word, so it may carry STORE_ERR, or must
    function void allow_store_err(int unsigned basis, int unsigned k, bit required = 0);
      store_err_allowed[basis][k] = 1;
      if (required) store_err_required[basis][k] = 1;
    endfunction

    // Detector round that the windows holding it read with an uncorrected flip
    function void flip_round(int unsigned basis, int unsigned round, logic [DetW-1:0] flip);
      logic [Lanes-1:0] rows[Rows];
      round_flip[basis][round] = flip;
      for (int unsigned row = 0; row < Rows; row++) rows[row] = flip[row*Lanes+:Lanes];
      model.flip_round(basis[0], round, rows);
    endfunction

    function void plan_debug(int unsigned basis, int unsigned index, bit value);
      while (debug_plan[basis].size() <= index) debug_plan[basis].push_back(-1);
      debug_plan[basis][index] = int'(value);
    endfunction

    function bit window_debug(int unsigned basis, int unsigned index);
      if (index < debug_plan[basis].size() && debug_plan[basis][index] >= 0) begin
        return debug_plan[basis][index] != 0;
      end
      return debug;
    endfunction

    function bit any_debug();
      if (debug) return 1;
      for (int unsigned basis = 0; basis < Bases; basis++) begin
        for (int unsigned index = 0; index < debug_plan[basis].size(); index++) begin
          if (debug_plan[basis][index] > 0) return 1;
        end
      end
      return 0;
    endfunction

    // Beat taken by the block; beats after an injected error are dropped by the block
    function void syn_accept(logic [SynDataW-1:0] data, logic [SynUserW-1:0] user, bit last,
                             bit injected);
      tb_beat_t beat;
      accepted_beats++;
      if (halted) return;
      if (injected) begin
        halted = 1;
        tb_note($sformatf(
                "injected sequence error on beat %0d (round %0d basis %0d)",
                accepted_beats - 1,
                user[15:0],
                user[16]
                ));
        return;
      end
      beat.data = data;
      beat.round = user[RoundW-1:0];
      beat.basis = user[RoundW];
      beat.final_flag = user[RoundW+1];
      beat.last_flag = user[RoundW+2];
      beat.cycle = cycle;
      if (defer) deferred.push_back(beat);
      else take(beat);
    endfunction

    // Detector word of the build from a syndrome beat, whose rows keep 64 lanes each
    function logic [DetW-1:0] beat_detectors(logic [SynDataW-1:0] data);
      logic [DetW-1:0] result;
      for (int unsigned row = 0; row < Rows; row++) begin
        result[row*Lanes+:Lanes] = data[row*(SynDataW/Rows)+:Lanes];
      end
      return result;
    endfunction

    function void take(tb_beat_t beat);
      pushed_beats++;
      if (beat.basis || beat.final_flag) accepted_rounds++;
      model.push_beat(beat.data, beat.round, beat.basis, beat.final_flag, beat.last_flag);
      meas[beat.basis].push_back(beat_detectors(beat.data));
      arrival[beat.basis].push_back(beat.cycle);

      // Only the other basis takes its last round from the flag
      if (beat.last_flag && !beat.final_flag && beat.basis != code.memory_basis[0] &&
          last_round[beat.basis] < 0) begin
        last_round[beat.basis]  = meas[beat.basis].size() - 1;
        known_cycle[beat.basis] = beat.cycle;
        tb_note($sformatf(
                "basis %0d: last round %0d set by the flag", beat.basis, last_round[beat.basis]));
      end
      if (beat.final_flag) begin
        readout_seen = 1;
        last_round[beat.basis] = meas[beat.basis].size() - 1;
        known_cycle[beat.basis] = beat.cycle;
        if (last_round[!beat.basis] < 0) begin
          last_round[!beat.basis]  = meas[beat.basis].size() - 2;
          known_cycle[!beat.basis] = beat.cycle;
        end
      end
    endfunction

    // Hand over the first beats held back in no-stall runs
    function void release_deferred(int unsigned count);
      for (int unsigned index = 0; index < count && index < deferred.size(); index++) begin
        take(deferred[index]);
      end
      deferred.delete();
      defer = 0;
    endfunction

    function void stop_command();
      if (stopped) return;
      stopped = 1;
      model.stop();
      for (int unsigned basis = 0; basis < Bases; basis++) begin
        if (last_round[basis] < 0) begin
          last_round[basis]  = meas[basis].size() - 1;
          known_cycle[basis] = (stop_cycle != 0) ? stop_cycle : cycle;
        end
      end
    endfunction

    // Cycles from the arrival of window k's last round to the window's last frame beat
    function longint window_latency(int unsigned basis, int unsigned k);
      int last;
      last = CommitRounds * k + WinRounds - 1;
      if (last_round[basis] >= 0 && last > last_round[basis]) last = last_round[basis];
      if (k >= windows[basis].size() || last >= arrival[basis].size()) return -1;
      return longint'(windows[basis][k].end_cycle) - longint'(arrival[basis][last]);
    endfunction

    // Deadline reference of window k: the arrival of its last round, or for a window ending at
    // the last round, the later of that arrival and the cycle in which it became known
    function longint deadline_reference(int unsigned basis, int unsigned k);
      int last;
      longint reference;
      last = CommitRounds * k + WinRounds - 1;
      if (last_round[basis] >= 0 && last > last_round[basis]) last = last_round[basis];
      if (last >= arrival[basis].size()) return -1;
      reference = longint'(arrival[basis][last]);
      if (last == last_round[basis] && longint'(known_cycle[basis]) > reference) begin
        reference = longint'(known_cycle[basis]);
      end
      return reference;
    endfunction

    // Earliest reference the block can use for window k. A window of 8 rounds can start before
    // the last round is known, so it is timed from the arrival alone.
    function longint earliest_reference(int unsigned basis, int unsigned k);
      int last;
      last = CommitRounds * k + WinRounds - 1;
      if (last_round[basis] < 0) return -1;
      if (last > last_round[basis]) return deadline_reference(basis, k);
      if (last >= arrival[basis].size()) return -1;
      return longint'(arrival[basis][last]);
    endfunction

    // Earliest cycle at which window k may see its deadline pass, with the final count of later
    // windows, which gives the smallest allowance. The record allowance follows the mode in
    // which the window ahead ended.
    function longint deadline_floor(int unsigned basis, int unsigned k, int unsigned deadline,
                                    int unsigned share = 0);
      int later;
      int allowance;
      int record;
      longint reference;
      reference = earliest_reference(basis, k);
      if (reference < 0) return -1;
      later = int'(expected_windows(basis)) - 1 - int'(k);
      if (later > 2) later = 2;
      if (later < 0) later = 0;
      record = (k > 0 && window_debug(basis, k - 1)) ? int'(RecordAllowance) : 0;
      allowance = int'(deadline) - int'(share) -
          later * (int'(deadline) / 4 + int'(ForwardAllowance) + record);
      if (allowance < 0) allowance = 0;
      return reference + longint'(allowance);
    endfunction

    // Largest latency any window can have from its reference to its last frame beat, which
    // CNT_MAX_LATENCY must not exceed because every commit comes before that beat
    function longint latency_bound();
      longint bound = 0;
      for (int unsigned basis = 0; basis < Bases; basis++) begin
        foreach (windows[basis][k]) begin
          longint reference = earliest_reference(basis, k);
          if (reference >= 0 && longint'(windows[basis][k].end_cycle) - reference > bound) begin
            bound = longint'(windows[basis][k].end_cycle) - reference;
          end
        end
      end
      return bound + DeadlineSlack;
    endfunction

    // Every deadline cut must come after the deadline of its window. The share is the
    // allowance taken for the other running blocks, at most the one of the busiest moment.
    function void check_deadline_cuts(int unsigned deadline, int unsigned share = 0);
      int unsigned cuts = 0;
      for (int unsigned basis = 0; basis < Bases; basis++) begin
        foreach (windows[basis][k]) begin
          longint floor_cycle;
          if (!windows[basis][k].beats[0][28]) continue;
          cuts++;
          floor_cycle = deadline_floor(basis, k, deadline, share);
          if (floor_cycle < 0) begin
            tb_error($sformatf(
                     "basis %0d window %0d: deadline cut with no deadline reference", basis, k));
          end else if (longint'(windows[basis][k].end_cycle) + DeadlineSlack < floor_cycle) begin
            tb_error($sformatf(
                     "basis %0d window %0d: deadline cut, but the window ended at %0d, before its deadline at %0d",
                     basis,
                     k,
                     windows[basis][k].end_cycle,
                     floor_cycle
                     ));
          end
        end
      end
      tb_note($sformatf("%0d deadline cuts checked against DEADLINE %0d", cuts, deadline));
    endfunction

    function int unsigned expected_windows(int unsigned basis);
      if (last_round[basis] < 0) return 0;
      return last_round[basis] / CommitRounds + 1;
    endfunction

    // A window whose beats fit a round beat and its corrections per round
    function bit debug_shaped(kao_tb_window window);
      return window.beats.size() > 1 && (window.beats.size() - 1) % (CorrectionBeats + 1) == 0;
    endfunction

    function int unsigned rounds_of(kao_tb_window window);
      int unsigned count = 0;
      foreach (window.users[position]) begin
        if (window.users[position][2:1] == FrameRound) count++;
      end
      return count;
    endfunction

    // Window from the frame stream
    function void frame_window(kao_tb_window window);
      logic [31:0] status;
      int unsigned basis = window.users[0][0];
      int unsigned per_round;
      bit window_on;

      window.basis = basis;
      window.index = windows[basis].size();
      window_on = window_debug(basis, window.index);
      per_round = window_on ? CorrectionBeats + 1 : 1;
      windows[basis].push_back(window);
      order.push_back(window);
      status = window.beats[0];

      // Check the beat kinds and the basis
      if (window.users[0][2:1] != FrameStatus) begin
        tb_error($sformatf(
                 "basis %0d window %0d: first beat is not a status beat", basis, window.index));
      end
      if ((window.beats.size() - 1) % per_round != 0 || window.beats.size() < 2) begin
        tb_error($sformatf(
                 "basis %0d window %0d: %0d beats do not fit %0d beats per round",
                 basis,
                 window.index,
                 window.beats.size(),
                 per_round
                 ));
      end
      for (int unsigned position = 1; position < window.beats.size(); position++) begin
        frame_kind_e kind = ((position - 1) % per_round == 0) ? FrameRound : FrameCorrection;
        if (window.users[position][2:1] != kind || window.users[position][0] != basis[0]) begin
          tb_error($sformatf(
                   "basis %0d window %0d beat %0d: tuser 0x%0h, expected kind %0d",
                   basis,
                   window.index,
                   position,
                   window.users[position],
                   kind
                   ));
          break;
        end
      end
      if (status[9:0] != window.index[9:0]) begin
        tb_error($sformatf(
                 "basis %0d window %0d: status carries window index %0d",
                 basis,
                 window.index,
                 status[9:0]
                 ));
      end

      // Tally the flags
      count_windows++;
      count_converged += status[25];
      count_unconverged += status[26];
      count_wm_cuts += status[27];
      count_dl_cuts += status[28];
      count_skipped += status[29];
      count_escalated += status[31];
      count_correlated += status[10];
      count_iterations += status_iterations(status);
      count_legs += status_legs(status);

      // Compare with the model once the partner window that it needs is known
      waiting.push_back(window);
      compare_waiting(0);
    endfunction

    // Compare every waiting window whose turn has come. With final set, a window that still
    // cannot be predicted fails.
    function void compare_waiting(bit final_pass);
      bit progress;
      do begin
        progress = 0;
        foreach (waiting[position]) begin
          kao_tb_window window = waiting[position];
          if (model.windows_predicted(window.basis[0]) != int'(window.index)) continue;
          if (!compare_window(window, final_pass)) continue;
          waiting.delete(position);
          progress = 1;
          break;
        end
      end while (progress);
      if (final_pass) begin
        string first;
        foreach (waiting[position]) begin
          mismatches++;
          tb_error($sformatf(
                   "basis %0d window %0d: never compared with the model",
                   waiting[position].basis,
                   waiting[position].index
                   ));
        end
        waiting.delete();
        if (model.open_partner_checks(first) != 0) begin
          mismatches++;
          tb_error($sformatf("partner check left open: %s", first));
        end
      end
    endfunction

    // Compare one window with the model, which follows a flagged window from its beats. Returns
    // 0 only when the model needs a partner window that is not resolved yet.
    function bit compare_window(kao_tb_window window, bit final_pass);
      logic [31:0] status = window.beats[0];
      logic [31:0] expected[$];
      string why;
      int unsigned basis = window.basis;
      bit window_on = window_debug(basis, window.index);
      bit ok;
      if (status[11]) begin
        count_store_err++;
        if (!store_err_allowed[basis].exists(window.index)) begin
          tb_error($sformatf(
                   "basis %0d window %0d: STORE_ERR set, but the window read no failing word",
                   basis,
                   window.index
                   ));
        end
        ok = model.adopt_window(basis[0], window.index, window.beats, window_on, expected, why);
      end else begin
        if (store_err_required[basis].exists(window.index)) begin
          tb_error($sformatf(
                   "basis %0d window %0d: STORE_ERR clear, but the window read a failing word",
                   basis,
                   window.index
                   ));
        end
        ok = model.predict_window(basis[0], window.index, status, window_on, expected, why);
        if (!ok && model.not_ready && !final_pass) return 0;
      end
      if (!ok) begin
        mismatches++;
        tb_error($sformatf(
                 "basis %0d window %0d: model rejects status 0x%08h: %s",
                 basis,
                 window.index,
                 status,
                 why
                 ));
        return 1;
      end
      if (expected.size() != window.beats.size()) begin
        mismatches++;
        tb_error($sformatf(
                 "basis %0d window %0d: %0d beats, model expects %0d",
                 basis,
                 window.index,
                 window.beats.size(),
                 expected.size()
                 ));
      end
      foreach (expected[position]) begin
        if (position >= window.beats.size()) break;
        if (expected[position] !== window.beats[position]) begin
          mismatches++;
          tb_error($sformatf(
                   "basis %0d window %0d beat %0d: 0x%08h, model expects 0x%08h",
                   basis,
                   window.index,
                   position,
                   window.beats[position],
                   expected[position]
                   ));
          break;
        end
      end
      return 1;
    endfunction

    function void esc_write(kao_tb_record record);
      record.cycle = cycle;
      records.push_back(record);
    endfunction

    // Committed rounds: each round leaves once, in order, per basis
    function void check_rounds();
      compare_waiting(1);
      for (int unsigned basis = 0; basis < Bases; basis++) begin
        int unsigned expected_round = 0;
        int unsigned want = expected_windows(basis);
        if (windows[basis].size() != want) begin
          tb_error($sformatf(
                   "basis %0d: %0d windows left the block, last round %0d needs %0d",
                   basis,
                   windows[basis].size(),
                   last_round[basis],
                   want
                   ));
        end
        if (model.window_count(basis[0]) != want) begin
          tb_error($sformatf(
                   "basis %0d: model counts %0d windows, the stream gives %0d",
                   basis,
                   model.window_count(
                       basis[0]
                   ),
                   want
                   ));
        end
        foreach (windows[basis][index]) begin
          kao_tb_window window = windows[basis][index];
          bit is_final = (index == want - 1);
          if (window.beats[0][30] != is_final) begin
            tb_error($sformatf(
                     "basis %0d window %0d: final flag %0d", basis, index, window.beats[0][30]));
          end
          foreach (window.users[position]) begin
            if (window.users[position][2:1] != FrameRound) continue;
            if (window.beats[position][31:16] != expected_round[15:0]) begin
              tb_error($sformatf(
                       "basis %0d window %0d: round tag %0d, expected %0d",
                       basis,
                       index,
                       window.beats[position][31:16],
                       expected_round
                       ));
              return;
            end
            expected_round++;
          end
        end
        if (int'(expected_round) != last_round[basis] + 1) begin
          tb_error($sformatf(
                   "basis %0d: %0d rounds committed, expected %0d",
                   basis,
                   expected_round,
                   last_round[basis] + 1
                   ));
        end
      end
    endfunction

    // Correction beats of the round beat at position, as stream bits j * 64 + c
    function logic [32*CorrectionBeats-1:0] stream_faults(kao_tb_window window,
                                                          int unsigned position);
      logic [32*CorrectionBeats-1:0] result;
      for (int unsigned word = 0; word < CorrectionBeats; word++) begin
        result[32*word+:32] = window.beats[position+1+word];
      end
      return result;
    endfunction

    // Drop the stream lanes that the build does not have
    function logic [Cols*Lanes-1:0] column_faults(logic [32*CorrectionBeats-1:0] stream);
      logic [Cols*Lanes-1:0] result;
      for (int unsigned col = 0; col < Cols; col++) begin
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          result[col*Lanes+lane] = stream[col*FrameLanes+lane];
        end
      end
      return result;
    endfunction

    // Debug corrections reproduce the patched and forwarded detectors of every converged window
    function void check_corrections();
      int unsigned checked = 0;
      if (!any_debug()) return;
      for (int unsigned basis = 0; basis < Bases; basis++) begin
        logic [Cols*Lanes-1:0] committed[$];
        bit known[$];
        foreach (windows[basis][index]) begin
          kao_tb_window window = windows[basis][index];
          int unsigned  first = committed.size();
          int unsigned  position = 1;

          // Keep the round count of a window without corrections
          if (!window_debug(basis, index) || !debug_shaped(window)) begin
            repeat (rounds_of(window)) begin
              committed.push_back('0);
              known.push_back(0);
            end
            continue;
          end
          while (position + CorrectionBeats < window.beats.size()) begin
            logic [32*CorrectionBeats-1:0] stream = stream_faults(window, position);
            logic [Cols*Lanes-1:0] faults = column_faults(stream);
            logic [Lanes-1:0] hard[Cols];

            // A flagged window may form its frame from masks with a detected error
            for (int unsigned col = 0; col < Cols; col++) hard[col] = faults[col*Lanes+:Lanes];
            if (window.beats[position][15:0] != code.frame_update(basis, faults) &&
                !(window.beats[0][11] &&
                  window.beats[position][15:0] == model.frame_of(basis[0], hard, 1))) begin
              tb_error($sformatf(
                       "basis %0d round %0d: frame update 0x%04h, corrections give 0x%04h",
                       basis,
                       committed.size(),
                       window.beats[position][15:0],
                       code.frame_update(
                           basis, faults
                       )
                       ));
            end

            // Lanes past the code and past the build must read as 0
            for (int unsigned col = 0; col < Cols; col++) begin
              for (int unsigned lane = 0; lane < FrameLanes; lane++) begin
                bit exists = lane < Lanes && lane < code.lanes[basis] &&
                    (int'(committed.size()) != last_round[basis] || code.final_col_mask[basis][col]);
                if (!exists && stream[col*FrameLanes+lane]) begin
                  tb_error($sformatf(
                           "basis %0d round %0d: correction on column %0d lane %0d, which does not exist",
                           basis,
                           committed.size(),
                           col,
                           lane
                           ));
                end
              end
            end
            committed.push_back(faults);
            known.push_back(1);
            position += CorrectionBeats + 1;
          end
          if (!window.beats[0][25]) continue;
          for (
              int unsigned round_index = first; round_index < committed.size(); round_index++
          ) begin
            logic [DetW-1:0] wanted;
            logic [DetW-1:0] found;
            if (round_index >= meas[basis].size()) break;
            if (round_index > 0 && !known[round_index-1]) continue;
            wanted = code.detectors(
                basis,
                round_index,
                meas[basis][round_index],
                round_index == 0 ? '0 : meas[basis][round_index-1]
            );

            // Add the residual forwarded into the first round by the window before
            if (round_index == first && index > 0) begin
              wanted ^= {
                model.forwarded_residual(basis[0], index, 1),
                model.forwarded_residual(basis[0], index, 0)
              };
            end
            found = code.syndrome(
                basis,
                round_index,
                last_round[basis],
                committed[round_index],
                round_index == 0 ? '0 : committed[round_index-1]
            );
            checked++;
            if (wanted != found) begin
              tb_error($sformatf(
                       "basis %0d window %0d round %0d: correction leaves syndrome 0x%032h",
                       basis,
                       index,
                       round_index,
                       wanted ^ found
                       ));
            end
          end
        end
      end
      tb_note($sformatf(
              "corrections of %0d rounds of converged windows match their detectors", checked));
    endfunction

    // Residuals forwarded by unconverged windows, recomputed from the debug corrections and the
    // code alone. Round 0 of a window takes its patched detectors from the model.
    function void check_forwards();
      int unsigned checked = 0;
      int unsigned differ = 0;
      if (!any_debug()) return;
      for (int unsigned basis = 0; basis < Bases; basis++) begin
        logic [Cols*Lanes-1:0] committed[$];

        // Collect the committed faults of every round
        foreach (windows[basis][index]) begin
          kao_tb_window window = windows[basis][index];
          if (!window_debug(basis, index) || !debug_shaped(window)) begin
            repeat (rounds_of(window)) committed.push_back('0);
            continue;
          end
          for (
              int unsigned position = 1;
              position + CorrectionBeats < window.beats.size();
              position += CorrectionBeats + 1
          ) begin
            committed.push_back(column_faults(stream_faults(window, position)));
          end
        end

        // Compare the residual of every unconverged window that is not the last
        foreach (windows[basis][k]) begin
          logic [DetW-1:0] residual = '0;
          logic [DetW-1:0] expected;
          logic [31:0] status = windows[basis][k].beats[0];
          int unsigned first = CommitRounds * k;
          if (!status[26] || status[30] || k + 1 >= windows[basis].size()) continue;
          if (!window_debug(basis, k) || !debug_shaped(windows[basis][k])) continue;
          if (first + CommitRounds > committed.size() || first + CommitRounds > meas[basis].size())
            continue;
          for (int unsigned q = 0; q < CommitRounds; q++) begin
            int unsigned round_index = first + q;
            logic [DetW-1:0] detectors;
            if (q == 0) begin
              detectors = {
                model.patched_syndrome(basis[0], k, 0, 1), model.patched_syndrome(basis[0], k, 0, 0)
              };
            end else begin
              detectors = code.detectors(basis, round_index, meas[basis][round_index],
                                         meas[basis][round_index-1]);
              if (status[11] && round_flip[basis].exists(round_index)) begin
                detectors ^= round_flip[basis][round_index];
              end
            end

            // Leave out the offset-1 edges of round 0, whose faults lie before the window
            residual ^= detectors ^ code.syndrome(
                basis,
                round_index,
                last_round[basis],
                committed[round_index],
                q == 0 ? '0 : committed[round_index-1]
            );
          end
          expected = {
            model.forwarded_residual(basis[0], k + 1, 1),
            model.forwarded_residual(basis[0], k + 1, 0)
          };
          checked++;
          if (residual != expected) begin
            differ++;
            tb_error($sformatf(
                     "basis %0d window %0d: corrections leave residual 0x%032h, the model forwards 0x%032h",
                     basis,
                     k,
                     residual,
                     expected
                     ));
          end
        end
      end
      tb_note($sformatf(
              "%0d forwarded residuals compared with the corrections, %0d differ", checked, differ
              ));
    endfunction

    // Escalation records of the block against the model. The ring slots are checked over
    // every block by check_ring.
    function void check_records(output int unsigned written, output int unsigned failed);
      int unsigned cursor = 0;
      int unsigned ignored;
      ring_mark(ignored);
      written = 0;
      failed  = 0;
      foreach (records[position]) begin
        kao_tb_record record = records[position];
        logic [63:0] expected[17];
        int unsigned basis = record.words[0][47];
        int unsigned index = record.words[0][13:0];
        bit found = 0;
        written += record.published;
        failed += record.failed;

        // Check only published records, because an ignored write is written again and a broken
        // record may hold the flipped word
        if (!record.published) continue;

        // Records follow the escalated windows in commit order
        while (cursor < order.size()) begin
          kao_tb_window window = order[cursor];
          cursor++;
          if (window.beats[0][31] && window.basis == basis && window.index[13:0] == index) begin
            found = 1;
            break;
          end
        end
        if (!found) begin
          tb_error($sformatf(
                   "record %0d (basis %0d window %0d) matches no escalated window in order",
                   position,
                   basis,
                   index
                   ));
          continue;
        end
        model.escalation_record(basis[0], index, expected);
        foreach (expected[word]) begin
          if (expected[word] !== record.words[word]) begin
            tb_error($sformatf(
                     "record %0d (basis %0d window %0d) word %0d: 0x%016h, model expects 0x%016h",
                     position,
                     basis,
                     index,
                     word,
                     record.words[word],
                     expected[word]
                     ));
            break;
          end
        end
      end
      tb_note($sformatf(
              "block %0d: %0d escalation writes, %0d published, %0d with an error response",
              block,
              records.size(),
              written,
              failed
              ));
    endfunction
  endclass

  // Scoreboard of every block, sb being the one of block 0
  kao_tb_sb sb;
  kao_tb_sb block_sb[Blocks];

  function automatic void esc_route(kao_tb_record record);
    int unsigned block = record.words[0][58:57];
    record.cycle = cycle;
    ring_records.push_back(record);
    if (block >= Blocks) begin
      tb_error($sformatf("escalation record at 0x%08h names block %0d", record.addr, block));
    end else if (block_sb[block] != null) begin
      block_sb[block].esc_write(record);
    end
  endfunction

  // Ring slots in write order over every block. A write goes to the slot after every published
  // record and every earlier write still unanswered at its address handshake, except writes
  // of records broken in the queue. After an error response the ignored writes must be answered
  // before the next write starts, and their records are written again first, in order.
  function automatic void check_ring(logic [AxiAddrW-1:0] ring_base, int unsigned ring_size,
                                     output int unsigned written, output int unsigned failed,
                                     output int unsigned ignored);
    kao_tb_record rewrite[$];
    kao_tb_record staged[$];
    longint unsigned error_answer = 0;
    longint unsigned ignored_answer = 0;
    int failed_key = -1;
    ring_mark(ignored);
    written = 0;
    failed  = 0;
    foreach (ring_records[position]) begin
      kao_tb_record record = ring_records[position];
      int unsigned ahead = 0;
      int unsigned slot;

      // Count the records ahead of this one in the ring
      for (int unsigned earlier = 0; earlier < position; earlier++) begin
        kao_tb_record prior = ring_records[earlier];
        if (esc_unpublished.exists(prior.key())) continue;
        if (prior.published || prior.answered >= record.issued) ahead++;
      end
      slot = ring_size == 0 ? 0 : ahead % ring_size;
      if (record.addr != ring_base + AxiAddrW'(EscSlotBytes * slot)) begin
        tb_error($sformatf(
                 "record %0d written at 0x%08h, slot %0d is at 0x%08h",
                 position,
                 record.addr,
                 slot,
                 ring_base + AxiAddrW'(EscSlotBytes * slot)
                 ));
      end

      // Queue the ignored records for replay once the error response is in. They go ahead of
      // records still waiting for replay, because they were taken from the queue first.
      if (staged.size() != 0 && record.issued > error_answer) begin
        rewrite = {staged, rewrite};
        staged.delete();
      end

      // Replay the ignored records first, in order, and never the failed one
      if (rewrite.size() != 0) begin
        kao_tb_record replay = rewrite.pop_front();
        bit broken = esc_unpublished.exists(replay.key());
        if (broken ? record.key() != replay.key() : record.words != replay.words) begin
          tb_error($sformatf(
                   "record %0d (key 0x%0h) is not the ignored record 0x%0h written again",
                   position,
                   record.key(),
                   replay.key()
                   ));
        end
      end else if (failed_key >= 0 && record.key() == failed_key) begin
        tb_error($sformatf("record %0d repeats the record of the failed write", position));
      end
      if (!record.ignored) failed_key = -1;

      // Hold back new writes until the ignored ones are answered
      if (record.ignored) begin
        staged.push_back(record);
        if (record.answered > ignored_answer) ignored_answer = record.answered;
      end else if (record.issued <= ignored_answer) begin
        tb_error($sformatf(
                 "record %0d started in cycle %0d, before the ignored writes were answered in %0d",
                 position,
                 record.issued,
                 ignored_answer
                 ));
      end
      if (record.failed) begin
        error_answer = record.answered;
        failed_key = record.key();
      end
      written += record.published;
      failed += record.failed;
    end
    if (rewrite.size() + staged.size() != 0) begin
      tb_error($sformatf("%0d ignored records were never written again",
                         rewrite.size() + staged.size()));
    end
  endfunction

endpackage
