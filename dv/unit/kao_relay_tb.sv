// Relay unit test

module kao_relay_tb;
  import kao_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  geom_t [Bases-1:0] geom;
  cfg_write_t cfg_write;
  beat_t beat;
  logic [Contexts-1:0] win_start;
  logic [Contexts-1:0] win_skip;
  logic [PriorWordW-1:0] inj_prior;
  logic [PriorWordW-1:0] inj_prior1;
  logic [StrengthWordW-1:0] inj_strength;
  hard_beat_t hard;
  logic solve_done;
  ctx_t solve_done_ctx;
  logic rd;
  ctx_t rd_ctx;
  logic [ColW-1:0] rd_col;
  logic [WinRounds-1:0][Lanes-1:0] rd_data;
  logic rd_err;
  ecc_report_t ecc;
  logic [Contexts-1:0] store_err;
  logic [Blocks-1:0][3:0] sram_access;
  logic [Contexts-1:0] xchg_req;
  logic [Contexts-1:0] xchg_token;
  logic [Contexts-1:0][WinRounds-1:0] xchg_shared;
  logic [Contexts-1:0] xchg_done;
  logic [Contexts-1:0] xchg_copy;
  logic [Slots-1:0][Lanes-1:0] inj_cond;
  logic solve_corr;

  kao_relay u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .geom_i           (geom),
    .cfg_write_i      (cfg_write),
    .beat_i           (beat),
    .win_start_i      (win_start),
    .win_skip_i       (win_skip),
    .inj_prior_o      (inj_prior),
    .inj_prior1_o     (inj_prior1),
    .inj_strength_o   (inj_strength),
    .hard_i           (hard),
    .solve_done_o     (solve_done),
    .solve_done_ctx_o (solve_done_ctx),
    .rd_i             (rd),
    .rd_ctx_i         (rd_ctx),
    .rd_col_i         (rd_col),
    .rd_data_o        (rd_data),
    .rd_err_o         (rd_err),
    .xchg_req_i       (xchg_req),
    .xchg_token_i     (xchg_token),
    .xchg_shared_i    (xchg_shared),
    .xchg_done_o      (xchg_done),
    .xchg_copy_o      (xchg_copy),
    .cond_held_i      ('0),
    .inj_cond_o       (inj_cond),
    .solve_corr_o     (solve_corr),
    .ecc_o            (ecc),
    .store_err_o      (store_err),
    .sram_access_o    (sram_access)
  );

  always #5 clk = ~clk;

  int unsigned errors;
  int unsigned checks;
  int unsigned seed;
  localparam int unsigned PriorRamW = PriorPairWordW +
      secded_check_width(PriorPairWordW, EccSegmentW);
  localparam int unsigned StrengthRamW = StrengthWordW +
      secded_check_width(StrengthWordW, EccSegmentW);
  localparam int unsigned HardRamW = HardWordW + secded_check_width(HardWordW, EccSegmentW);
  localparam int unsigned PriorSegments = (PriorPairWordW + EccSegmentW - 1) / EccSegmentW;
  localparam int unsigned MaskW = PriorRamW > HardRamW ? PriorRamW : HardRamW;

  int prior[Bases][Cols][Lanes];
  int prior1[Bases][Cols][Lanes];
  int strength[Bases][StrengthSets][Cols][Lanes];

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("FAIL %0t: %s", $time, message);
    end
  endtask

  // Hard decisions of one pass, slot order per column
  typedef logic [Slots-1:0][Lanes-1:0] pass_bits_t[Cols];

  function automatic int pass_weight(int ctx, pass_bits_t bits);
    int total = 0;
    for (int j = 0; j < Cols; j++)
      for (int s = 0; s < Slots; s++)
        for (int c = 0; c < Lanes; c++)
          if (bits[j][s][c]) total += prior[ctx % Bases][j][c];
    return total;
  endfunction

  function automatic logic [WinRounds-1:0][Lanes-1:0] round_word(int ctx, pass_bits_t bits, int col);
    logic [WinRounds-1:0][Lanes-1:0] word;
    for (int q = 0; q < WinRounds; q++)
      word[q] = bits[col][(q + int'(geom[ctx % Bases].col_bank[col])) % Slots];
    return word;
  endfunction

  function automatic pass_bits_t random_pass(int density);
    pass_bits_t bits;
    for (int j = 0; j < Cols; j++)
      for (int s = 0; s < Slots; s++)
        for (int c = 0; c < Lanes; c++)
          bits[j][s][c] = ($urandom % 100) < density;
    return bits;
  endfunction

  task automatic load_tables();
    for (int b = 0; b < Bases; b++) begin
      for (int j = 0; j < Cols; j++) begin
        for (int w = 0; w < PriorWordsPerCol; w++) begin
          @(negedge clk);
          cfg_write = '0;
          cfg_write.valid = 1'b1;
          cfg_write.table_id = TablePrior;
          cfg_write.basis = basis_e'(b);
          cfg_write.col = ColW'(j);
          cfg_write.word = 4'(w);
          cfg_write.last = w == PriorWordsPerCol - 1;
          for (int k = 0; k < 8; k++) begin
            int value = $urandom % 64;
            if (w < 8) prior[b][j][8*w+k] = value;
            else prior1[b][j][8*(w-8)+k] = value;
            // upper two bits of every byte are ignored
            cfg_write.data[8*k+:8] = 8'(value) | 8'(($urandom % 4) << 6);
          end
        end
        for (int set = 0; set < StrengthSets; set++) begin
          for (int w = 0; w < StrengthWordsPerCol; w++) begin
            @(negedge clk);
            cfg_write = '0;
            cfg_write.valid = 1'b1;
            cfg_write.table_id = TableStrength;
            cfg_write.basis = basis_e'(b);
            cfg_write.set = SetW'(set);
            cfg_write.col = ColW'(j);
            cfg_write.word = 4'(w);
            cfg_write.last = w == StrengthWordsPerCol - 1;
            for (int k = 0; k < 16; k++) begin
              strength[b][set][j][16*w+k] = $urandom % 16;
              cfg_write.data[4*k+:4] = 4'(strength[b][set][j][16*w+k]);
            end
          end
        end
      end
    end
    @(negedge clk);
    cfg_write = '0;
  endtask

  // Issue a pass: beat j at cycle t, hard decisions at t + 2; check stage-1 operands
  task automatic run_pass(int ctx, beat_kind_e kind, int set, pass_bits_t bits, bit corr = 1'b0);
    for (int j = 0; j < Cols + 2; j++) begin
      @(negedge clk);
      beat = '0;
      hard = '0;
      if (j < Cols) begin
        beat.valid = 1'b1;
        beat.ctx = ctx_t'(ctx);
        beat.kind = kind;
        beat.col = ColW'(j);
        beat.first = j == 0;
        beat.last = j == Cols - 1;
        beat.restart = kind == BeatInject && set >= 0;
        beat.set = SetW'(set < 0 ? 0 : set);
        beat.corr = corr;
      end
      if (j >= 2 && kind != BeatInject) begin
        hard.valid = 1'b1;
        hard.ctx = ctx_t'(ctx);
        hard.kind = kind;
        hard.col = ColW'(j - 2);
        hard.last = j - 2 == Cols - 1;
        hard.bits = bits[j-2];
      end
      if (j >= 1 && j <= Cols) begin
        for (int c = 0; c < Lanes; c++) begin
          check(int'(inj_prior[6*c+:6]) == prior[ctx % Bases][j-1][c],
                $sformatf("prior ctx %0d col %0d lane %0d", ctx, j - 1, c));
          check(int'(inj_prior1[6*c+:6]) == prior1[ctx % Bases][j-1][c],
                $sformatf("prior1 ctx %0d col %0d lane %0d", ctx, j - 1, c));
          if (kind == BeatInject && set >= 0) begin
            check(int'(inj_strength[4*c+:4]) == strength[ctx % Bases][set][j-1][c],
                  $sformatf("strength ctx %0d set %0d col %0d lane %0d", ctx, set, j - 1, c));
          end
        end
      end
    end
    @(negedge clk);
    beat = '0;
    hard = '0;
  endtask

  // Issue a restart injection pass that keeps its bank data as the fallback,
  // with the columns in the given order
  task automatic run_fallback(int ctx, int set, pass_bits_t bits, int order[Cols]);
    for (int j = 0; j < Cols + 2; j++) begin
      @(negedge clk);
      beat = '0;
      hard = '0;
      if (j < Cols) begin
        beat.valid = 1'b1;
        beat.ctx = ctx_t'(ctx);
        beat.kind = BeatInject;
        beat.col = ColW'(order[j]);
        beat.first = j == 0;
        beat.last = j == Cols - 1;
        beat.restart = 1'b1;
        beat.set = SetW'(set);
        beat.fallback = 1'b1;
      end
      if (j >= 2) begin
        hard.valid = 1'b1;
        hard.ctx = ctx_t'(ctx);
        hard.kind = BeatInject;
        hard.col = ColW'(order[j-2]);
        hard.last = j - 2 == Cols - 1;
        hard.bits = bits[order[j-2]];
      end
      if (j >= 1 && j <= Cols) begin
        for (int c = 0; c < Lanes; c++) begin
          check(int'(inj_strength[4*c+:4]) == strength[ctx % Bases][set][order[j-1]][c],
                $sformatf("fallback strength ctx %0d set %0d col %0d lane %0d", ctx, set,
                          order[j-1], c));
        end
      end
    end
    @(negedge clk);
    beat = '0;
    hard = '0;
  endtask

  function automatic void shuffle_columns(ref int order[Cols]);
    for (int j = 0; j < Cols; j++) order[j] = j;
    for (int j = Cols - 1; j > 0; j--) begin
      int k = $urandom_range(0, j);
      int held = order[j];
      order[j] = order[k];
      order[k] = held;
    end
  endfunction

  bit last_solve_corr;

  task automatic wait_done(int ctx);
    int waited = 0;
    while (!(solve_done && int'(solve_done_ctx) == ctx) && waited < 50) begin
      @(negedge clk);
      waited++;
    end
    last_solve_corr = solve_corr;
    check(waited < 50, "solve_done missing");
    $display("ctx %0d pass done after %0d cycles", ctx, waited);
  endtask

  // Read the committed words, expecting rd_err_o with the word of bad_col
  task automatic check_committed(int ctx, pass_bits_t bits, bit zero, int bad_col = -1,
                                 logic [HardWordW-1:0] bad_mask = '0);
    for (int j = 0; j < Cols; j++) begin
      logic [HardWordW-1:0] expected;
      @(negedge clk);
      rd = 1'b1;
      rd_ctx = ctx_t'(ctx);
      rd_col = ColW'(j);
      @(negedge clk);
      rd = 1'b0;
      expected = zero ? '0 : round_word(ctx, bits, j);
      if (j == bad_col) expected ^= bad_mask;
      check(rd_data == expected, $sformatf("committed word ctx %0d col %0d", ctx, j));
      check(rd_err == (j == bad_col), $sformatf("rd_err ctx %0d col %0d", ctx, j));
    end
  endtask

  // Watch the store checks
  int unsigned seen_corrected;
  int unsigned seen_uncorrectable;
  int unsigned seen_rd_err;
  int unsigned seen_store_err[Contexts];
  ecc_report_t seen_reports[$];

  always @(negedge clk) begin
    if (rst_n) begin
      seen_corrected += ecc.corrected;
      seen_uncorrectable += ecc.uncorrectable;
      if (ecc != '0) seen_reports.push_back(ecc);
      if (rd_err) seen_rd_err++;
      for (int c = 0; c < Contexts; c++) if (store_err[c]) seen_store_err[c]++;
    end
  end

  // Watch the pass order, the conditioning-store writes and the access counts
  int done_order[$];
  int unsigned cond_writes[Contexts];
  int unsigned block_access[Blocks];

  always @(negedge clk) begin
    if (rst_n) begin
      if (solve_done) done_order.push_back(int'(solve_done_ctx));
      for (int b = 0; b < Blocks; b++) block_access[b] += sram_access[b];
    end
  end

  for (genvar c = 0; c < Contexts; c++) begin : g_cond_watch
    always @(negedge clk) begin
      if (rst_n && u_dut.u_corr.g_cond[c].u_store.req_i && u_dut.u_corr.g_cond[c].u_store.we_i)
        cond_writes[c]++;
    end
  end

  task automatic clear_activity();
    foreach (cond_writes[c]) cond_writes[c] = 0;
    foreach (block_access[b]) block_access[b] = 0;
  endtask

  task automatic start_windows(logic [Contexts-1:0] starts);
    @(negedge clk);
    win_start = starts;
    @(negedge clk);
    win_start = '0;
  endtask

  task automatic start_skipped(int ctx);
    @(negedge clk);
    win_start = Contexts'(1) << ctx;
    win_skip = Contexts'(1) << ctx;
    @(negedge clk);
    win_start = '0;
    win_skip = '0;
  endtask

  function automatic logic [Contexts-1:0] ctx_bit(int ctx);
    return Contexts'(1) << ctx;
  endfunction

  task automatic clear_seen();
    seen_corrected = 0;
    seen_uncorrectable = 0;
    seen_rd_err = 0;
    foreach (seen_store_err[c]) seen_store_err[c] = 0;
    seen_reports.delete();
  endtask

  function automatic ecc_report_t report(int corrected, int uncorrectable, store_e store, int addr,
                                         int ctx);
    ecc_report_t value;
    value.corrected = EccCountW'(corrected);
    value.uncorrectable = EccCountW'(uncorrectable);
    value.store = store;
    value.ctx = CtxFieldW'(ctx);
    value.addr = EccAddrW'(addr);
    return value;
  endfunction

  // Compare the reports and flags seen since the last clear
  // Only context flag_ctx may have raised store_err_o, and exactly flags times.
  task automatic expect_seen(string what, ecc_report_t expected[$], int flag_ctx = 0,
                             int flags = 0, int rd_errs = 0);
    int corrected = 0;
    int uncorrectable = 0;
    repeat (4) @(negedge clk);
    foreach (expected[index]) begin
      corrected += expected[index].corrected;
      uncorrectable += expected[index].uncorrectable;
    end
    check(seen_corrected == corrected && seen_uncorrectable == uncorrectable,
          $sformatf("%s: %0d corrected and %0d uncorrectable, expected %0d and %0d", what,
                    seen_corrected, seen_uncorrectable, corrected, uncorrectable));
    check(seen_reports.size() == expected.size(),
          $sformatf("%s: %0d reports, expected %0d", what, seen_reports.size(), expected.size()));
    foreach (expected[index]) begin
      if (index < seen_reports.size()) begin
        check(seen_reports[index] == expected[index],
              $sformatf({"%s: report %0d is %0d/%0d store %s ctx %0d addr 0x%0h, ",
                         "expected %0d/%0d store %s ctx %0d addr 0x%0h"},
                        what, index, seen_reports[index].corrected,
                        seen_reports[index].uncorrectable, seen_reports[index].store.name(),
                        seen_reports[index].ctx, seen_reports[index].addr,
                        expected[index].corrected, expected[index].uncorrectable,
                        expected[index].store.name(), expected[index].ctx, expected[index].addr));
      end
    end
    for (int c = 0; c < Contexts; c++) begin
      int wanted = c == flag_ctx ? flags : 0;
      check(seen_store_err[c] == wanted,
            $sformatf("%s: %0d store_err pulses of ctx %0d, expected %0d", what,
                      seen_store_err[c], c, wanted));
    end
    check(seen_rd_err == rd_errs,
          $sformatf("%s: %0d rd_err, expected %0d", what, seen_rd_err, rd_errs));
    $display("%s: %0d reports as expected", what, seen_reports.size());
    clear_seen();
  endtask

  // Flip bits of one stored word through the RAM model backdoor
  task automatic flip_prior(int basis, int col, logic [PriorRamW-1:0] mask);
    u_dut.u_prior.flip(unsigned'(basis * 16 + col), mask);
  endtask

  task automatic flip_strength(int basis, int set, int col, logic [StrengthRamW-1:0] mask);
    u_dut.u_strength.flip(unsigned'(basis * 64 + set * 16 + col), mask);
  endtask

  // Flip a word of a per-context store
  // The store instances exist only up to the build's context count, so each
  // context has its own process that takes the request.
  typedef enum int {
    FlipCond,
    FlipStore0,
    FlipStore1
  } flip_e;

  event flip_request;
  flip_e flip_target;
  int flip_ctx;
  int flip_col;
  logic [HardRamW-1:0] flip_mask;
  int unsigned flips_done;

  for (genvar c = 0; c < Contexts; c++) begin : g_flip
    always @(flip_request) begin
      if (flip_ctx == c) begin
        unique case (flip_target)
          FlipCond: u_dut.u_corr.g_cond[c].u_store.flip(unsigned'(flip_col), flip_mask);
          // Store k of a context sits at words 16k to 16k + 11 of its RAM
          FlipStore0: u_dut.g_context[c].u_store.flip(unsigned'(flip_col), flip_mask);
          default: u_dut.g_context[c].u_store.flip(unsigned'(16 + flip_col), flip_mask);
        endcase
        flips_done++;
      end
    end
  end

  task automatic flip_word(flip_e target, int ctx, int col, logic [HardRamW-1:0] mask);
    int unsigned flips_before = flips_done;
    flip_target = target;
    flip_ctx = ctx;
    flip_col = col;
    flip_mask = mask;
    ->flip_request;
    wait (flips_done != flips_before);
  endtask

  task automatic flip_cond(int ctx, int col, logic [HardRamW-1:0] mask);
    flip_word(FlipCond, ctx, col, mask);
  endtask

  task automatic flip_store(int ctx, int store, int col, logic [HardRamW-1:0] mask);
    flip_word(store == 0 ? FlipStore0 : FlipStore1, ctx, col, mask);
  endtask

  // Apply a flip of data bits to the expected priors or strengths, so that
  // run_pass expects the word as read
  task automatic model_prior_flip(int basis, int col, logic [PriorPairWordW-1:0] mask);
    for (int c = 0; c < Lanes; c++) begin
      prior[basis][col][c] ^= int'(mask[PriorW*c+:PriorW]);
      prior1[basis][col][c] ^= int'(mask[PriorWordW+PriorW*c+:PriorW]);
    end
  endtask

  task automatic model_strength_flip(int basis, int set, int col, logic [StrengthWordW-1:0] mask);
    for (int c = 0; c < Lanes; c++)
      strength[basis][set][col][c] ^= int'(mask[StrengthW*c+:StrengthW]);
  endtask

  // Request one exchange from a context and return its outcome
  task automatic exchange(int ctx, bit token, logic [WinRounds-1:0] shared, output bit copy,
                          output int cycles);
    @(negedge clk);
    xchg_req[ctx] = 1'b1;
    xchg_token[ctx] = token;
    xchg_shared[ctx] = shared;
    cycles = 0;
    while (!xchg_done[ctx] && cycles < 40) begin
      @(negedge clk);
      cycles++;
    end
    check(xchg_done[ctx], $sformatf("exchange of ctx %0d never done", ctx));
    copy = xchg_copy[ctx];
    @(negedge clk);
    xchg_req[ctx] = 1'b0;
    $display("ctx %0d exchange: copy %b after %0d cycles", ctx, copy, cycles);
  endtask

  // Conditioning word of a receiver column, from the sender's D1 and the partner table
  function automatic logic [Slots-1:0][Lanes-1:0] expected_cond(int receiver, pass_bits_t sent,
                                                                int col,
                                                                logic [WinRounds-1:0] shared);
    logic [WinRounds-1:0][Lanes-1:0] word;
    logic [Slots-1:0][Lanes-1:0] slots;
    word = '0;
    if (geom[receiver % Bases].partner[col].paired) begin
      word = round_word(receiver ^ 1, sent, int'(geom[receiver % Bases].partner[col].col));
      for (int q = 0; q < WinRounds; q++) if (!shared[q]) word[q] = '0;
    end
    for (int q = 0; q < WinRounds; q++)
      slots[(q + int'(geom[receiver % Bases].col_bank[col])) % Slots] = word[q];
    return slots;
  endfunction

  // Weight of a pass under Lambda', with Lambda1 where the conditioning bit is set
  function automatic int weight_prime(int ctx, pass_bits_t bits, pass_bits_t sent,
                                      logic [WinRounds-1:0] shared);
    int total = 0;
    for (int j = 0; j < Cols; j++) begin
      logic [Slots-1:0][Lanes-1:0] cond;
      cond = expected_cond(ctx, sent, j, shared);
      for (int s = 0; s < Slots; s++)
        for (int c = 0; c < Lanes; c++)
          if (bits[j][s][c])
            total += cond[s][c] ? prior1[ctx % Bases][j][c] : prior[ctx % Bases][j][c];
    end
    return total;
  endfunction

  // Inject phase 2 of a context and compare the conditioning and D1 operands
  task automatic check_phase2(int ctx, pass_bits_t sent, pass_bits_t own,
                              logic [WinRounds-1:0] shared, int bad_col = -1,
                              logic [HardWordW-1:0] bad_mask = '0);
    for (int j = 0; j < Cols + 1; j++) begin
      @(negedge clk);
      beat = '0;
      if (j < Cols) begin
        beat.valid = 1'b1;
        beat.ctx = ctx_t'(ctx);
        beat.kind = BeatInject;
        beat.col = ColW'(j);
        beat.first = j == 0;
        beat.last = j == Cols - 1;
        beat.corr = 1'b1;
      end
      if (j >= 1) begin
        logic [Slots-1:0][Lanes-1:0] expected;
        expected = expected_cond(ctx, sent, j - 1, shared);
        // An uncorrectable word is used as read
        if (j - 1 == bad_col) begin
          for (int q = 0; q < WinRounds; q++)
            expected[(q + int'(geom[ctx % Bases].col_bank[j-1])) % Slots] ^= bad_mask[q*Lanes+:Lanes];
        end
        check(inj_cond == expected, $sformatf("conditioning word ctx %0d col %0d", ctx, j - 1));
        check(u_dut.inj_d1 == own[j-1], $sformatf("phase-2 D1 word ctx %0d col %0d", ctx, j - 1));
      end
    end
    @(negedge clk);
    beat = '0;
  endtask

  function automatic int random_bit(int low, int count);
    return low + int'($urandom % unsigned'(count));
  endfunction

  // Pick two distinct data bits of one segment
  function automatic logic [MaskW-1:0] double_mask(int segment, int data_width);
    int width = data_width - segment * EccSegmentW < EccSegmentW ?
        data_width - segment * EccSegmentW : EccSegmentW;
    int first = random_bit(0, width);
    int second = (first + 1 + random_bit(0, width - 1)) % width;
    logic [MaskW-1:0] mask = '0;
    mask[segment*EccSegmentW+first] = 1'b1;
    mask[segment*EccSegmentW+second] = 1'b1;
    return mask;
  endfunction

  // Cases of the 4-block build
  task automatic run_block_cases();
    pass_bits_t own3;
    pass_bits_t own6;
    pass_bits_t passes2[3];
    pass_bits_t passes7[3];
    pass_bits_t solution[Contexts];
    int best2;
    int best7;
    int ptr;
    bit copy;
    int cycles;
    ecc_report_t expected[$];
    logic [PriorRamW-1:0] prior_mask;
    logic [HardRamW-1:0] store_mask;

    // Drop the corrected reads that the earlier cases leave behind
    clear_seen();

    // Check a skipped window of context 3 before and after its first selection
    $display("blocks: a skipped window of context 3 checks its store only after a selection");
    store_mask = HardRamW'(double_mask(0, HardWordW));
    flip_store(3, 0, 9, store_mask);
    start_skipped(3);
    check_committed(3, own3, 1'b1);
    expected.delete();
    expect_seen("skipped window of context 3 without a selection", expected);
    flip_store(3, 0, 9, store_mask);
    start_windows(ctx_bit(3));
    own3 = random_pass(15);
    run_pass(3, BeatSolve, -1, own3);
    wait_done(3);
    ptr = int'(u_dut.best_ptr_q[3]);
    check(ptr == 1, "the first selection of context 3 left store 0 the best");
    flip_store(3, ptr, 9, store_mask);
    start_skipped(3);
    check_committed(3, own3, 1'b1);
    expected.delete();
    expected.push_back(report(0, 1, StoreBest, 3 * 32 + 16 * ptr + 9, 3));
    expect_seen("skipped window of context 3 after a selection", expected);
    flip_store(3, ptr, 9, store_mask);

    $display("blocks: a pass of context 6 is counted for block 3 only");
    start_windows(ctx_bit(2) | ctx_bit(6) | ctx_bit(7));
    own6 = random_pass(25);
    repeat (8) @(negedge clk);
    clear_activity();
    run_pass(6, BeatSolve, -1, own6);
    wait_done(6);
    repeat (4) @(negedge clk);
    // One prior read per pass beat and one candidate write per column
    for (int b = 0; b < Blocks; b++)
      check(block_access[b] == (b == 3 ? 2 * Cols : 0),
            $sformatf("block %0d counted %0d accesses of the context 6 pass", b, block_access[b]));
    check_committed(6, own6, 1'b0);
    expected.delete();
    expect_seen("pass of context 6", expected);

    $display("blocks: interleaved passes of contexts 2 and 7 keep their own best solutions");
    passes2[0] = random_pass(20);
    passes2[1] = random_pass(40);
    passes2[2] = random_pass(5);
    passes7[0] = random_pass(30);
    passes7[1] = random_pass(10);
    passes7[2] = random_pass(50);
    best2 = 0;
    best7 = 0;
    for (int i = 1; i < 3; i++) begin
      if (pass_weight(2, passes2[i]) < pass_weight(2, passes2[best2])) best2 = i;
      if (pass_weight(7, passes7[i]) < pass_weight(7, passes7[best7])) best7 = i;
    end
    $display("context 2 keeps pass %0d, context 7 keeps pass %0d", best2, best7);
    check(best2 == 2 && best7 == 1, "interleave test weights out of order");
    done_order.delete();
    for (int i = 0; i < 3; i++) begin
      run_pass(2, BeatSolve, -1, passes2[i]);
      run_pass(7, BeatSolve, -1, passes7[i]);
    end
    wait_done(7);
    @(negedge clk);
    check(done_order.size() == 6, $sformatf("%0d passes done, expected 6", done_order.size()));
    foreach (done_order[index])
      check(done_order[index] == (index % 2 == 0 ? 2 : 7),
            $sformatf("pass %0d done for ctx %0d", index, done_order[index]));
    check(u_dut.best_weight_q[2] == WeightW'(pass_weight(2, passes2[best2])), "weight of ctx 2");
    check(u_dut.best_weight_q[7] == WeightW'(pass_weight(7, passes7[best7])), "weight of ctx 7");
    check_committed(2, passes2[best2], 1'b0);
    check_committed(7, passes7[best7], 1'b0);
    check_committed(6, own6, 1'b0);

    $display("blocks: the copy of block 2 goes from context 4 to context 5 only");
    start_windows(ctx_bit(2) | ctx_bit(3) | ctx_bit(4) | ctx_bit(5));
    for (int c = 2; c < 6; c++) begin
      solution[c] = random_pass(20);
      run_pass(c, BeatSolve, -1, solution[c]);
      wait_done(c);
    end
    exchange(2, 1'b0, 8'hff, copy, cycles);
    check(copy, "context 2 sent a token");
    check_phase2(3, solution[2], solution[3], 8'hff);
    repeat (4) @(negedge clk);
    clear_activity();
    exchange(4, 1'b0, 8'hff, copy, cycles);
    check(copy, "context 4 sent a token");
    repeat (4) @(negedge clk);
    for (int c = 0; c < Contexts; c++)
      check(cond_writes[c] == (c == 5 ? Cols : 0),
            $sformatf("conditioning store of ctx %0d written %0d times by the copy of ctx 4", c,
                      cond_writes[c]));
    for (int b = 0; b < Blocks; b++)
      check(b == 2 ? block_access[b] >= Cols : block_access[b] == 0,
            $sformatf("block %0d counted %0d accesses of the copy of ctx 4", b, block_access[b]));
    check_phase2(5, solution[4], solution[5], 8'hff);
    check_phase2(3, solution[2], solution[3], 8'hff);
    expected.delete();
    expect_seen("copy of block 2", expected);

    $display("blocks: a prior error in a pass of context 6 flags context 6 only");
    prior_mask = PriorRamW'(double_mask(1, PriorPairWordW));
    flip_prior(0, 4, prior_mask);
    model_prior_flip(0, 4, prior_mask[PriorPairWordW-1:0]);
    run_pass(6, BeatInject, -1, random_pass(0));
    expected.delete();
    expected.push_back(report(0, 1, StorePrior, 4, 6));
    expect_seen("prior of context 6", expected, 6, 1);
    flip_prior(0, 4, prior_mask);
    model_prior_flip(0, 4, prior_mask[PriorPairWordW-1:0]);

    $display("blocks: a conditioning-store error of context 6 flags context 6 only");
    exchange(7, 1'b0, 8'hff, copy, cycles);
    check(copy, "context 7 sent a token");
    clear_seen();
    store_mask = HardRamW'(double_mask(3, HardWordW));
    flip_cond(6, 2, store_mask);
    check_phase2(6, passes7[best7], own6, 8'hff, 2, store_mask[HardWordW-1:0]);
    expected.delete();
    expected.push_back(report(0, 1, StoreCond, 6 * 16 + 2, 6));
    expect_seen("conditioning store of context 6", expected, 6, 1);
    flip_cond(6, 2, store_mask);

    $display("blocks: an error in the copy read of context 6 flags context 6 only");
    ptr = int'(u_dut.best_ptr_q[6]);
    store_mask = HardRamW'(double_mask(2, HardWordW));
    flip_store(6, ptr, 5, store_mask);
    exchange(6, 1'b0, 8'hff, copy, cycles);
    check(!copy, "context 6 sent a copy after an uncorrectable read");
    expected.delete();
    expected.push_back(report(0, 1, StoreBest, 6 * 32 + 16 * ptr + 5, 6));
    expect_seen("copy read of context 6", expected, 6, 1);

    $display("blocks: an error in the commit read of context 6 raises rd_err_o only");
    check_committed(6, own6, 1'b0, 5, store_mask[HardWordW-1:0]);
    expected.delete();
    expected.push_back(report(0, 1, StoreBest, 6 * 32 + 16 * ptr + 5, 6));
    expect_seen("commit read of context 6", expected, 6, 0, 1);
    flip_store(6, ptr, 5, store_mask);
    check_committed(6, own6, 1'b0);
    check_committed(7, passes7[best7], 1'b0);
  endtask

  initial begin
    pass_bits_t pass_a;
    pass_bits_t pass_b;
    pass_bits_t pass_c;
    pass_bits_t pass_d;
    pass_bits_t pass_e;
    int weight_a;
    int weight_b;
    int weight_c;
    pass_bits_t fallback_a;
    pass_bits_t fallback_b;
    int order[Cols];
    ecc_report_t expected[$];
    logic [PriorRamW-1:0] prior_mask[4];
    logic [StrengthRamW-1:0] strength_mask[4];
    logic [HardRamW-1:0] store_mask;

    errors = 0;
    checks = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    geom = '0;
    for (int b = 0; b < Bases; b++)
      for (int j = 0; j < Cols; j++) geom[b].col_bank[j] = SlotW'((5 * j + b) % 8);
    cfg_write = '0;
    beat = '0;
    hard = '0;
    win_start = '0;
    win_skip = '0;
    rd = 1'b0;
    rd_ctx = 1'b0;
    rd_col = '0;
    xchg_req = '0;
    xchg_token = '0;
    xchg_shared = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    clear_seen();

    $display("loading tables");
    load_tables();

    $display("injection operands");
    run_pass(0, BeatInject, -1, random_pass(0));
    run_pass(1, BeatInject, 2, random_pass(0));
    run_pass(0, BeatInject, 3, random_pass(0));

    $display("selection: first, heavier, lighter");
    @(negedge clk);
    win_start = 2'b11;
    @(negedge clk);
    win_start = '0;
    pass_a = random_pass(20);
    pass_b = random_pass(40);
    pass_c = random_pass(5);
    pass_e = random_pass(30);
    weight_a = pass_weight(0, pass_a);
    weight_b = pass_weight(0, pass_b);
    weight_c = pass_weight(0, pass_c);
    $display("weights %0d %0d %0d", weight_a, weight_b, weight_c);
    check(weight_b > weight_a && weight_c < weight_a, "test weights out of order");
    run_pass(0, BeatSolve, -1, pass_a);
    // A pass of the other context right behind, sharing the weight pipeline
    run_pass(1, BeatCapture, -1, pass_e);
    wait_done(1);
    check_committed(0, pass_a, 1'b0);
    run_pass(0, BeatSolve, -1, pass_b);
    wait_done(0);
    check_committed(0, pass_a, 1'b0);
    run_pass(0, BeatSolve, -1, pass_c);
    wait_done(0);
    check_committed(0, pass_c, 1'b0);
    check_committed(1, pass_e, 1'b0);

    $display("tie keeps the earlier solution");
    // Same weight, different words: rotate the slots of every column
    for (int j = 0; j < Cols; j++)
      for (int s = 0; s < Slots; s++) pass_d[j][s] = pass_c[j][(s + 1) % Slots];
    check(pass_weight(0, pass_d) == weight_c && pass_d[0] != pass_c[0], "tie pass");
    run_pass(0, BeatSolve, -1, pass_d);
    wait_done(0);
    check_committed(0, pass_c, 1'b0);

    $display("capture after a new window");
    @(negedge clk);
    win_start = 2'b01;
    @(negedge clk);
    win_start = '0;
    pass_d = random_pass(60);
    run_pass(0, BeatCapture, -1, pass_d);
    wait_done(0);
    check_committed(0, pass_d, 1'b0);

    $display("new window forgets the best");
    @(negedge clk);
    win_start = 2'b01;
    @(negedge clk);
    win_start = '0;
    run_pass(0, BeatSolve, -1, pass_b);
    wait_done(0);
    check_committed(0, pass_b, 1'b0);

    $display("skipped window reads zeros");
    @(negedge clk);
    win_start = 2'b10;
    win_skip = 2'b10;
    @(negedge clk);
    win_start = '0;
    win_skip = '0;
    check_committed(1, pass_e, 1'b1);
    check_committed(0, pass_b, 1'b0);

    $display("fallback kept during injection, in injection column order");
    @(negedge clk);
    win_start = 2'b11;
    @(negedge clk);
    win_start = '0;
    fallback_a = random_pass(50);
    fallback_b = random_pass(15);
    shuffle_columns(order);
    run_fallback(0, 0, fallback_a, order);
    wait_done(0);
    check_committed(0, fallback_a, 1'b0);

    $display("a later fallback replaces the held one");
    shuffle_columns(order);
    run_fallback(0, 1, fallback_b, order);
    wait_done(0);
    check_committed(0, fallback_b, 1'b0);

    $display("a first solution replaces a lighter fallback");
    pass_a = random_pass(90);
    check(pass_weight(0, pass_a) > pass_weight(0, fallback_b), "fallback test weights");
    run_pass(0, BeatSolve, -1, pass_a);
    wait_done(0);
    check_committed(0, pass_a, 1'b0);
    run_pass(0, BeatSolve, -1, pass_b);
    wait_done(0);
    check_committed(0, pass_b, 1'b0);

    $display("a capture replaces a fallback, and the other context keeps its own");
    shuffle_columns(order);
    run_fallback(1, 3, fallback_a, order);
    wait_done(1);
    check_committed(1, fallback_a, 1'b0);
    run_pass(1, BeatCapture, -1, pass_c);
    wait_done(1);
    check_committed(1, pass_c, 1'b0);
    check_committed(0, pass_b, 1'b0);

    $display("a new window starts without the fallback of the last one");
    @(negedge clk);
    win_start = 2'b01;
    @(negedge clk);
    win_start = '0;
    shuffle_columns(order);
    run_fallback(0, 2, fallback_b, order);
    wait_done(0);
    check_committed(0, fallback_b, 1'b0);
    pass_d = random_pass(95);
    run_pass(0, BeatSolve, -1, pass_d);
    wait_done(0);
    check_committed(0, pass_d, 1'b0);

    $display("no store check fires in the clean run");
    expected.delete();
    expect_seen("clean run", expected);

    // Start from reset, so that the best pointers are known: the first
    // selection of a context makes store 1 its best. The RAMs keep their words.
    $display("reset before the store checks");
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // Flip a double error into store 0 of context 0, the best store after reset
    // that no pass has written since, as the power-up content of the RAM
    $display("a skipped window before the first selection checks no word");
    store_mask = HardRamW'(double_mask(1, HardWordW));
    flip_store(0, 0, 6, store_mask);
    start_skipped(0);
    check_committed(0, pass_a, 1'b1);
    expected.delete();
    expect_seen("skipped window without a selection", expected);
    flip_store(0, 0, 6, store_mask);

    @(negedge clk);
    win_start = 2'b11;
    @(negedge clk);
    win_start = '0;

    $display("single prior flips are corrected at every read");
    prior_mask[0] = PriorRamW'(1) << random_bit(0, PriorWordW);
    prior_mask[1] = PriorRamW'(1) << random_bit(PriorPairWordW, PriorRamW - PriorPairWordW);
    flip_prior(0, 3, prior_mask[0]);
    flip_prior(1, 11, prior_mask[1]);
    run_pass(0, BeatInject, -1, random_pass(0));
    run_pass(0, BeatInject, -1, random_pass(0));
    expected.delete();
    expected.push_back(report(1, 0, StorePrior, 3, 0));
    expected.push_back(report(1, 0, StorePrior, 3, 0));
    expect_seen("prior data bit", expected);
    pass_a = random_pass(20);
    pass_b = random_pass(40);
    run_pass(1, BeatSolve, -1, pass_a);
    wait_done(1);
    check(u_dut.best_weight_q[1] == WeightW'(pass_weight(1, pass_a)), "weight with a prior flip");
    run_pass(1, BeatSolve, -1, pass_b);
    wait_done(1);
    check_committed(1, pass_a, 1'b0);
    expected.delete();
    expected.push_back(report(1, 0, StorePrior, 16 + 11, 1));
    expected.push_back(report(1, 0, StorePrior, 16 + 11, 1));
    expect_seen("prior check bit", expected);
    flip_prior(0, 3, prior_mask[0]);
    flip_prior(1, 11, prior_mask[1]);

    $display("single strength flips are corrected");
    strength_mask[0] = StrengthRamW'(1) << random_bit(0, StrengthWordW);
    strength_mask[1] = StrengthRamW'(1) << random_bit(StrengthWordW, StrengthRamW - StrengthWordW);
    flip_strength(1, 2, 5, strength_mask[0]);
    flip_strength(0, 3, 0, strength_mask[1]);
    run_pass(1, BeatInject, 2, random_pass(0));
    run_pass(0, BeatInject, 3, random_pass(0));
    expected.delete();
    expected.push_back(report(1, 0, StoreStrength, 64 + 2 * 16 + 5, 1));
    expected.push_back(report(1, 0, StoreStrength, 3 * 16, 0));
    expect_seen("strength data and check bits", expected);
    flip_strength(1, 2, 5, strength_mask[0]);
    flip_strength(0, 3, 0, strength_mask[1]);

    $display("a word with one flip in each of two segments is corrected and counted once");
    prior_mask[0] = '0;
    prior_mask[0][5] = 1'b1;
    prior_mask[0][EccSegmentW+5] = 1'b1;
    flip_prior(1, 0, prior_mask[0]);
    run_pass(1, BeatInject, -1, random_pass(0));
    expected.delete();
    expected.push_back(report(1, 0, StorePrior, 16, 1));
    expect_seen("two segments", expected);
    flip_prior(1, 0, prior_mask[0]);

    $display("double flips in one beat's prior and strength words");
    // Column 1 has a double prior error and a single strength error, column 2
    // the reverse. The uncorrectable word is named in both cycles.
    prior_mask[0] = PriorRamW'(double_mask(2, PriorPairWordW));
    strength_mask[0] = StrengthRamW'(1) << random_bit(0, StrengthWordW);
    prior_mask[1] = PriorRamW'(1) << random_bit(0, PriorWordW);
    strength_mask[1] = '0;
    strength_mask[1][EccSegmentW+random_bit(0, EccSegmentW)] = 1'b1;
    strength_mask[1][StrengthWordW+8+random_bit(0, 8)] = 1'b1;
    flip_prior(0, 1, prior_mask[0]);
    flip_strength(0, 0, 1, strength_mask[0]);
    flip_prior(0, 2, prior_mask[1]);
    flip_strength(0, 0, 2, strength_mask[1]);
    model_prior_flip(0, 1, prior_mask[0][PriorPairWordW-1:0]);
    model_strength_flip(0, 0, 2, strength_mask[1][StrengthWordW-1:0]);
    run_pass(0, BeatInject, 0, random_pass(0));
    expected.delete();
    expected.push_back(report(1, 1, StorePrior, 1, 0));
    expected.push_back(report(1, 1, StoreStrength, 2, 0));
    expect_seen("same-cycle words", expected, 0, 2);
    flip_prior(0, 1, prior_mask[0]);
    flip_strength(0, 0, 1, strength_mask[0]);
    flip_prior(0, 2, prior_mask[1]);
    flip_strength(0, 0, 2, strength_mask[1]);
    model_prior_flip(0, 1, prior_mask[0][PriorPairWordW-1:0]);
    model_strength_flip(0, 0, 2, strength_mask[1][StrengthWordW-1:0]);

    $display("a double prior flip in a solution pass weighs the word as read");
    @(negedge clk);
    win_start = 2'b10;
    @(negedge clk);
    win_start = '0;
    prior_mask[2] = PriorRamW'(double_mask(5, PriorPairWordW));
    flip_prior(1, 8, prior_mask[2]);
    model_prior_flip(1, 8, prior_mask[2][PriorPairWordW-1:0]);
    pass_d = random_pass(50);
    run_pass(1, BeatSolve, -1, pass_d);
    wait_done(1);
    check(u_dut.best_weight_q[1] == WeightW'(pass_weight(1, pass_d)), "weight as read");
    check_committed(1, pass_d, 1'b0);
    expected.delete();
    expected.push_back(report(0, 1, StorePrior, 16 + 8, 1));
    expect_seen("prior double", expected, 1, 1);
    flip_prior(1, 8, prior_mask[2]);
    model_prior_flip(1, 8, prior_mask[2][PriorPairWordW-1:0]);

    $display("a double strength flip in a restart injection");
    strength_mask[2] = StrengthRamW'(double_mask(1, StrengthWordW));
    flip_strength(1, 1, 9, strength_mask[2]);
    model_strength_flip(1, 1, 9, strength_mask[2][StrengthWordW-1:0]);
    run_pass(1, BeatInject, 1, random_pass(0));
    expected.delete();
    expected.push_back(report(0, 1, StoreStrength, 64 + 16 + 9, 1));
    expect_seen("strength double", expected, 1, 1);
    flip_strength(1, 1, 9, strength_mask[2]);
    model_strength_flip(1, 1, 9, strength_mask[2][StrengthWordW-1:0]);

    $display("a single Lambda1 flip is corrected");
    prior_mask[3] = PriorRamW'(1) << random_bit(PriorWordW, PriorWordW);
    flip_prior(0, 6, prior_mask[3]);
    run_pass(0, BeatInject, -1, random_pass(0));
    expected.delete();
    expected.push_back(report(1, 0, StorePrior, 6, 0));
    expect_seen("Lambda1 single", expected);
    flip_prior(0, 6, prior_mask[3]);

    $display("a double Lambda1 flip is detected and used as read");
    prior_mask[3] = PriorRamW'(double_mask(PriorSegments / 2 + 3, PriorPairWordW));
    flip_prior(1, 10, prior_mask[3]);
    model_prior_flip(1, 10, prior_mask[3][PriorPairWordW-1:0]);
    run_pass(1, BeatInject, -1, random_pass(0));
    expected.delete();
    expected.push_back(report(0, 1, StorePrior, 16 + 10, 1));
    expect_seen("Lambda1 double", expected, 1, 1);
    flip_prior(1, 10, prior_mask[3]);
    model_prior_flip(1, 10, prior_mask[3][PriorPairWordW-1:0]);

    $display("single flips in the best store are corrected at the commit read");
    pass_a = random_pass(20);
    pass_c = random_pass(5);
    check(pass_weight(0, pass_c) < pass_weight(0, pass_a), "store test weights");
    run_pass(0, BeatSolve, -1, pass_a);
    wait_done(0);
    flip_store(0, 1, 7, HardRamW'(1) << random_bit(0, HardWordW));
    flip_store(0, 1, 2, HardRamW'(1) << random_bit(HardWordW, HardRamW - HardWordW));
    check_committed(0, pass_a, 1'b0);
    expected.delete();
    expected.push_back(report(1, 0, StoreBest, 'h12, 0));
    expected.push_back(report(1, 0, StoreBest, 'h17, 0));
    expect_seen("best store", expected);

    $display("a flip in the candidate store is overwritten by the next pass");
    flip_store(0, 0, 4, HardRamW'(double_mask(3, HardWordW)));
    run_pass(0, BeatSolve, -1, pass_c);
    wait_done(0);
    check_committed(0, pass_c, 1'b0);
    expected.delete();
    expect_seen("candidate store", expected);

    $display("a double flip in the best store raises rd_err_o");
    store_mask = HardRamW'(double_mask(5, HardWordW));
    flip_store(0, 0, 10, store_mask);
    check_committed(0, pass_c, 1'b0, 10, store_mask[HardWordW-1:0]);
    expected.delete();
    expected.push_back(report(0, 1, StoreBest, 'h0a, 0));
    expect_seen("best store double", expected, 0, 0, 1);
    flip_store(0, 0, 10, store_mask);

    $display("a skipped window counts its store read and raises no rd_err_o");
    store_mask = HardRamW'(double_mask(0, HardWordW));
    flip_store(0, 0, 3, store_mask);
    @(negedge clk);
    win_start = 2'b01;
    win_skip = 2'b01;
    @(negedge clk);
    win_start = '0;
    win_skip = '0;
    check_committed(0, pass_c, 1'b1);
    expected.delete();
    expected.push_back(report(0, 1, StoreBest, 'h03, 0));
    expect_seen("skipped window", expected);
    flip_store(0, 0, 3, store_mask);

    // Pair columns 0 to 7 of X with columns 3 to 10 of Z
    $display("correlated copy, token and phase-2 operands");
    for (int j = 0; j < 8; j++) begin
      geom[0].partner[j].paired = 1'b1;
      geom[0].partner[j].col = ColW'(j + 3);
      geom[1].partner[j+3].paired = 1'b1;
      geom[1].partner[j+3].col = ColW'(j);
    end
    @(negedge clk);
    win_start = 2'b11;
    @(negedge clk);
    win_start = '0;
    pass_a = random_pass(20);
    pass_b = random_pass(20);
    run_pass(0, BeatSolve, -1, pass_a);
    wait_done(0);
    run_pass(1, BeatSolve, -1, pass_b);
    wait_done(1);
    clear_seen();
    begin
      bit copy;
      int cycles;
      exchange(0, 1'b0, 8'b0111_1110, copy, cycles);
      check(copy, "X with paired bits sent a token");
      check(cycles >= Cols, "copy done before its twelve columns");
      check_phase2(1, pass_a, pass_b, 8'b0111_1110);
      exchange(1, 1'b0, 8'hff, copy, cycles);
      check(copy, "Z with paired bits sent a token");
      check_phase2(0, pass_b, pass_a, 8'hff);
      expected.delete();
      expect_seen("clean copies", expected);

      $display("a forced token and a D1 without paired bits send no copy");
      exchange(0, 1'b1, 8'hff, copy, cycles);
      check(!copy && cycles <= 2, "forced token");
      pass_c = random_pass(20);
      for (int j = 0; j < 8; j++) pass_c[j] = '0;
      run_pass(0, BeatSolve, -1, pass_c);
      wait_done(0);
      exchange(0, 1'b0, 8'hff, copy, cycles);
      check(copy == !(pass_weight(0, pass_c) < pass_weight(0, pass_a)),
            "copy decided from a store that is not the best");
      // Rounds that are not shared hide the paired bits
      pass_d = random_pass(20);
      for (int j = 0; j < 8; j++) pass_d[j] = '0;
      for (int j = 0; j < 8; j++) pass_d[j][int'(geom[0].col_bank[j])] = '1;
      @(negedge clk);
      win_start = 2'b01;
      @(negedge clk);
      win_start = '0;
      run_pass(0, BeatSolve, -1, pass_d);
      wait_done(0);
      exchange(0, 1'b0, 8'b1111_1110, copy, cycles);
      check(!copy, "a copy of round 0 bits outside the shared rounds");
      exchange(0, 1'b0, 8'b0000_0001, copy, cycles);
      check(copy, "round 0 bits of a shared round sent a token");

      $display("an uncorrectable word in a copy read turns the copy into a token");
      clear_seen();
      store_mask = double_mask(2, HardWordW);
      flip_store(0, int'(u_dut.best_ptr_q[0]), 4, store_mask);
      exchange(0, 1'b0, 8'hff, copy, cycles);
      check(!copy, "copy sent after an uncorrectable read");
      expected.delete();
      expected.push_back(report(0, 1, StoreBest, 16 * int'(u_dut.best_ptr_q[0]) + 4, 0));
      expect_seen("copy read double", expected, 0, 1, 0);
      flip_store(0, int'(u_dut.best_ptr_q[0]), 4, store_mask);

      $display("conditioning-store checks flag the reading context");
      exchange(0, 1'b0, 8'hff, copy, cycles);
      check(copy, "clean copy after the read error");
      clear_seen();
      store_mask = '0;
      store_mask[HardWordW+9] = 1'b1;
      flip_cond(1, 5, store_mask);
      store_mask = double_mask(3, HardWordW);
      flip_cond(1, 8, store_mask);
      check_phase2(1, pass_d, pass_b, 8'hff, 8, store_mask[HardWordW-1:0]);
      expected.delete();
      expected.push_back(report(1, 0, StoreCond, 16 + 5, 1));
      expected.push_back(report(0, 1, StoreCond, 16 + 8, 1));
      expect_seen("conditioning store", expected, 1, 1, 0);
      flip_cond(1, 8, store_mask);

      $display("phase-2 selection: W2 against W1' under Lambda', and over a capture");
      exchange(1, 1'b0, 8'hff, copy, cycles);
      check(copy, "Z sent a token");
      check_phase2(0, pass_b, pass_d, 8'hff);
      begin
        int w1;
        int w2;
        bit lower_seen;
        bit kept_seen;
        pass_bits_t best;
        w1 = weight_prime(0, pass_d, pass_b, 8'hff);
        // Let the last injection beat reach the sum in stage 5
        repeat (6) @(negedge clk);
        check(u_dut.w1_weight[0] == WeightW'(w1), $sformatf("W1' %0d, expected %0d",
                                                           u_dut.w1_weight[0], w1));
        best = pass_d;
        lower_seen = 1'b0;
        kept_seen = 1'b0;
        for (int density = 60; density >= 0; density -= 20) begin
          pass_e = random_pass(density);
          w2 = weight_prime(0, pass_e, pass_b, 8'hff);
          run_pass(0, BeatSolve, -1, pass_e, 1'b1);
          wait_done(0);
          $display("phase 2 at density %0d: W2 %0d, W1' %0d, selected %b", density, w2, w1,
                   last_solve_corr);
          check(last_solve_corr == (w2 < w1), "phase-2 choice against W2 < W1'");
          if (w2 < w1) begin
            best = pass_e;
            lower_seen = 1'b1;
          end else begin
            kept_seen = 1'b1;
          end
          check_committed(0, best, 1'b0);
        end
        check(lower_seen && kept_seen, "the passes gave no lower and no kept phase 2");
      end
      pass_e = random_pass(10);
      @(negedge clk);
      win_start = 2'b10;
      @(negedge clk);
      win_start = '0;
      run_pass(1, BeatCapture, -1, pass_a);
      wait_done(1);
      run_pass(1, BeatSolve, -1, pass_e, 1'b1);
      wait_done(1);
      check(last_solve_corr, "phase 2 not selected over a phase 1 without a solution");
      check_committed(1, pass_e, 1'b0);
    end

    if (Blocks == 4) run_block_cases();

    repeat (5) @(negedge clk);
    $display("checks %0d", checks);
    if (errors == 0) $display("PASS kao_relay_tb");
    else $display("FAIL kao_relay_tb: %0d errors", errors);
    $finish;
  end
  // Watchdog, about twenty times the normal run
  initial begin
    longint unsigned limit_ns = 400;
    void'($value$plusargs("watchdog_ns=%d", limit_ns));
    repeat (limit_ns) #1ns;
    $display("FAIL kao_relay_tb: watchdog after %0d ns", limit_ns);
    $fatal(1, "watchdog");
  end

endmodule
