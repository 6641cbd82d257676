// Reference model self-test

module kao_model_selftest;

  import kao_pkg::*;
  import kao_model_pkg::*;

  int passed = 0;
  int failed = 0;

  // Image assembly
  class image_builder;
    logic [63:0] words[$];

    function new();
      words = {};
      for (int n = 0; n < ImageWords; n++) words.push_back('0);
      words[0] = {24'd0, ImageVersion, ImageMagic};
      for (int b = 0; b < Bases; b++) geometry(b, 1, 1, 1, 0, 0, 2'b00, 12'hFFF);
    endfunction

    function void params(int memory_basis, int leg_limit, int sol_count, int mode, int param,
                         int caps[8]);
      words[1] = '0;
      words[1][0] = memory_basis[0];
      words[1][7:4] = leg_limit[3:0];
      words[1][11:8] = sol_count[3:0];
      words[1][12] = mode[0];
      words[1][20:16] = param[4:0];
      words[2] = '0;
      for (int leg = 0; leg < 8; leg++) words[2][6*leg+:6] = caps[leg][5:0];
    endfunction

    function void geometry(int basis, int z, int l, int m, int beats0, int beats1,
                           logic [1:0] row_mask, logic [11:0] final_mask);
      int base;
      base = int'(SectionBase[basis]);
      words[base] = '0;
      words[base][6:0] = z[6:0];
      words[base][14:8] = l[6:0];
      words[base][22:16] = m[6:0];
      words[base][26:24] = beats0[2:0];
      words[base][30:28] = beats1[2:0];
      words[base][33:32] = row_mask;
      words[base][47:36] = final_mask;
    endfunction

    function void bank(int basis, int j, int value);
      words[SectionBase[basis]+1][3*j+:3] = value[2:0];
    endfunction

    function int entry_index(int basis, int row, int beat, int position);
      return int'(SectionBase[basis]) + 2 + (row * 4 + beat) * 4 + position / 2;
    endfunction

    function void entry(int basis, int row, int beat, int position, int o, int j, int a, int b);
      logic [31:0] field;
      field = '0;
      field[0] = 1'b1;
      field[1] = o[0];
      field[7:4] = j[3:0];
      field[13:8] = a[5:0];
      field[21:16] = b[5:0];
      words[entry_index(basis, row, beat, position)][32*(position%2)+:32] = field;
    endfunction

    function void prior(int basis, int j, int lane, int value);
      words[SectionBase[basis]+SectionPriors+PriorWordsPerCol*j+lane/8][8*(lane%8)+:8] = value[7:0];
    endfunction

    function void obs(int basis, int j, int lane, int value);
      words[SectionBase[basis]+SectionObs+16*j+lane/4][16*(lane%4)+:16] = value[15:0];
    endfunction

    function void strength(int basis, int set, int j, int lane, int value);
      words[SectionBase[basis]+SectionStrengths+4*(12*set+j)+lane/16][4*(lane%16)+:4] = value[3:0];
    endfunction

    function void cond_prior(int basis, int j, int lane, int value);
      words[SectionBase[basis]+SectionPriors+PriorWordsPerCol*j+CondPriorWords+lane/8][8*(lane%8)+:8] =
          value[7:0];
    endfunction

    function void correlated(int cap);
      words[1][24] = 1'b1;
      words[1][37:32] = cap[5:0];
    endfunction

    function void partner(int basis, int j, int other);
      words[SectionBase[basis]+SectionPartner][PartnerFieldW*j+:PartnerFieldW] = {1'b1, 4'(other)};
    endfunction

    function void seal();
      words[CrcWord][31:0] = image_crc(words, CrcWord);
    endfunction
  endclass

  function automatic void check(string name, bit ok, string detail = "");
    if (ok) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s %s", name, detail);
    end
  endfunction

  function automatic void check_word(string name, logic [31:0] got, logic [31:0] expected);
    check(name, got == expected, $sformatf("got %08h", got));
  endfunction

  function automatic logic [31:0] status_word(int k, int iterations, int legs, bit converged,
                                              bit unconverged, bit final_window, bit escalated);
    logic [31:0] status;
    status = '0;
    status[9:0] = k[9:0];
    status[20:12] = iterations[8:0];
    status[24:21] = legs[3:0];
    status[25] = converged;
    status[26] = unconverged;
    status[30] = final_window;
    status[31] = escalated;
    return status;
  endfunction

  // Status of window 0 cut before it converged
  function automatic logic [31:0] cut_word(int iterations, int legs, bit watermark, bit deadline);
    logic [31:0] status;
    status = status_word(0, iterations, legs, 0, 1, 1, 0);
    status[27] = watermark;
    status[28] = deadline;
    return status;
  endfunction

  // Push round n of both bases, with detectors in X only
  function automatic void push_round(kao_model model, int n, logic [127:0] x_data,
                                     bit last_flag = 0);
    model.push_beat(x_data, 16'(n), 1'b0, 1'b0, last_flag);
    model.push_beat('0, 16'(n), 1'b1, 1'b0, last_flag);
  endfunction

  // Run a one-round experiment (readout in round 0) and predict window 0 of X
  function automatic bit run_single(kao_model model, image_builder image, logic [127:0] data,
                                    bit debug, logic [31:0] dut_status,
                                    output logic [31:0] beats[$], output string why);
    int unsigned index;
    int unsigned code;
    image.seal();
    code = model.load_image(image.words, index);
    if (code != 0) begin
      why = $sformatf("image rejected with code %0d at word %0d", code, index);
      return 0;
    end
    model.start_run();
    model.push_beat(data, 16'd0, 1'b0, 1'b1);
    return model.predict_window(1'b0, 0, dut_status, debug, beats, why);
  endfunction

  function automatic string beats_text(logic [31:0] beats[$]);
    string text;
    text = "";
    foreach (beats[n]) text = {text, $sformatf(" %08h", beats[n])};
    return text;
  endfunction

  // Row 0 of X on columns 0 to 2, z lanes wide, one leg of up to five iterations
  function automatic image_builder three_column_image(int z);
    image_builder image;
    int caps[8] = '{5, 0, 0, 0, 0, 0, 0, 0};
    image = new();
    image.params(0, 1, 1, 0, 0, caps);
    image.geometry(0, z, z, 1, 1, 0, 2'b01, 12'hFFF);
    image.bank(0, 0, 0);
    image.bank(0, 1, 1);
    image.bank(0, 2, 2);
    image.entry(0, 0, 0, 4, 0, 1, 0, 0);
    image.entry(0, 0, 0, 1, 0, 0, 0, 0);
    image.entry(0, 0, 0, 7, 0, 2, 0, 0);
    return image;
  endfunction

  // One-lane layer of three columns, worked by hand
  task automatic test_one_lane();
    kao_model model;
    image_builder image;
    logic [31:0] beats[$];
    string why;
    bit ok;
    model = new();
    image = three_column_image(1);
    image.prior(0, 0, 0, 10);
    image.prior(0, 1, 0, 20);
    image.prior(0, 2, 0, 30);
    image.obs(0, 0, 0, 16'h1234);
    image.obs(0, 1, 0, 16'h0F00);
    ok = run_single(model, image, 128'h1, 1'b1, '0, beats, why);
    check("one_lane_predicts", ok, why);
    if (!ok) return;

    // Two iterations: the second holds and changes nothing
    check_word("one_lane_status", beats[0], status_word(0, 2, 1, 1, 0, 1, 0));
    check_word("one_lane_frame", beats[1], 32'h0000_1234);
    check("one_lane_posterior",
          model.post[0][0][0] == -10 && model.post[0][1][0] == 10 && model.post[0][2][0] == 20,
          $sformatf("got %0d %0d %0d", model.post[0][0][0], model.post[0][1][0], model.post[0][2][0]
          ));
    check("one_lane_corrections",
          beats.size() == 26 && beats[2] == 32'h1 && beats[3] == '0 && beats[25] == '0, beats_text(
          beats));
    check("one_lane_counts", model.window_count(1'b0) == 1 && model.window_count(1'b1
          ) == 0 && model.natural_iterations(1'b0, 0) == 2);
  endtask

  // Two lanes, with the cheapest fault on column 2 lane 1 (stream bit 129, beat 4)
  task automatic test_correction_layout();
    kao_model model;
    image_builder image;
    logic [31:0] beats[$];
    string why;
    bit ok;
    bit others_zero;
    model = new();
    image = three_column_image(2);
    for (int lane = 0; lane < 2; lane++) begin
      image.prior(0, 0, lane, 30);
      image.prior(0, 1, lane, 20);
      image.prior(0, 2, lane, 10);
    end
    image.obs(0, 2, 1, 16'h0042);
    ok = run_single(model, image, 128'h2, 1'b1, '0, beats, why);
    check("layout_predicts", ok, why);
    if (!ok) return;

    // Only word 4 of the corrections carries the fault
    check("layout_converged", beats[0][25] == 1'b1, $sformatf("got %08h", beats[0]));
    check_word("layout_frame", beats[1], 32'h0000_0042);
    others_zero = beats.size() == 2 + CorrectionBeats;
    for (int n = 0; n < CorrectionBeats && others_zero; n++) begin
      if (n != 4 && beats[2+n] != '0) others_zero = 0;
    end
    check("layout_corrections", CorrectionBeats == 24 && others_zero && beats[6] == 32'h2,
          beats_text(beats));
  endtask

  // Column 0 twice in one layer (beats 0 and 1), stopped unconverged after two iterations
  task automatic test_repeated_column();
    kao_model model;
    image_builder image;
    logic [31:0] beats[$];
    logic [63:0] record[17];
    string why;
    bit ok;
    int caps[8] = '{2, 0, 0, 0, 0, 0, 0, 0};
    model = new();
    image = new();
    image.params(0, 1, 1, 0, 0, caps);
    image.geometry(0, 2, 2, 1, 2, 0, 2'b01, 12'hFFF);
    image.bank(0, 0, 0);
    image.bank(0, 1, 1);
    image.entry(0, 0, 0, 0, 0, 0, 0, 0);
    image.entry(0, 0, 0, 3, 0, 1, 0, 0);
    image.entry(0, 0, 1, 6, 0, 0, 1, 0);
    image.prior(0, 0, 0, 5);
    image.prior(0, 0, 1, 40);
    image.prior(0, 1, 0, 30);
    image.prior(0, 1, 1, 30);
    image.obs(0, 0, 1, 16'h0010);
    image.obs(0, 1, 0, 16'h0100);
    model.set_esc_enable(1'b1);
    ok = run_single(model, image, 128'h1, 1'b0, '0, beats, why);
    check("repeat_predicts", ok, why);
    if (!ok) return;

    // Lane 1 of column 0 takes -25 and -30 from two detectors in one write
    check("repeat_posterior",
          model.post[0][0][0] == 5 && model.post[0][0][1] == -15 &&
          model.post[0][1][0] == -1 && model.post[0][1][1] == 5,
          $sformatf(
          "got %0d %0d %0d %0d",
          model.post[0][0][0],
          model.post[0][0][1],
          model.post[0][1][0],
          model.post[0][1][1]
          ));
    check_word("repeat_status", beats[0], status_word(0, 2, 1, 0, 1, 1, 1));
    check("repeat_frame", beats.size() == 2 && beats[1] == 32'h0000_0110, beats_text(beats));
    model.escalation_record(1'b0, 0, record);
    check("repeat_record",
          record[0] == {9'd0, 7'b1100010, 1'b0, 9'd2, 4'd1, 4'd1, 16'd0, 14'd0} &&
          record[1] == 64'h1 && record[2] == '0 && record[3] == '0,
          $sformatf("got %016h %016h", record[0], record[1]));
  endtask

  // Leg 0 stops unconverged after one iteration, leg 1 restarts with strength 3 and -3
  task automatic test_restart();
    kao_model model;
    image_builder image;
    logic [31:0] beats[$];
    string why;
    bit ok;
    logic [31:0] cut_status;
    int caps[8] = '{1, 2, 0, 0, 0, 0, 0, 0};
    model = new();
    image = new();
    image.params(0, 2, 1, 0, 0, caps);
    image.geometry(0, 1, 1, 1, 1, 0, 2'b01, 12'hFFF);
    image.bank(0, 0, 0);
    image.bank(0, 1, 1);
    image.entry(0, 0, 0, 0, 0, 0, 0, 0);
    image.entry(0, 0, 0, 1, 0, 1, 0, 0);
    image.prior(0, 0, 0, 10);
    image.prior(0, 1, 0, 20);
    image.strength(0, 0, 0, 0, 3);
    image.strength(0, 0, 1, 0, -3);
    image.obs(0, 0, 0, 16'h8001);
    ok = run_single(model, image, 128'h1, 1'b0, '0, beats, why);
    check("restart_predicts", ok, why);
    if (!ok) return;

    // Injection gives 2 (floor of -7.5) and 23, then two iterations converge
    check_word("restart_status", beats[0], status_word(0, 3, 2, 1, 0, 1, 0));
    check("restart_posterior", model.post[0][0][0] == -21 && model.post[0][1][0] == 21, $sformatf(
          "got %0d %0d", model.post[0][0][0], model.post[0][1][0]));
    check_word("restart_frame", beats[1], 32'h0000_8001);

    // Watermark cut after leg 0: allowed, leg 0 result is committed unconverged
    cut_status = cut_word(1, 1, 1, 0);
    ok = run_single(model, image, 128'h1, 1'b0, cut_status, beats, why);
    check("restart_watermark_cut", ok && beats[0] == cut_status && beats[1] == 32'h0000_8001, {
          why, beats_text(beats)});

    // Both cuts after leg 0: allowed, with both flags kept
    cut_status = cut_word(1, 1, 1, 1);
    ok = run_single(model, image, 128'h1, 1'b0, cut_status, beats, why);
    check("restart_both_cuts", ok && beats[0] == cut_status && beats[1] == 32'h0000_8001, {
          why, beats_text(beats)});

    // A cut past the natural end is refused
    cut_status = status_word(0, 3, 2, 1, 0, 1, 0);
    cut_status[28] = 1'b1;
    ok = run_single(model, image, 128'h1, 1'b0, cut_status, beats, why);
    check("restart_late_cut_refused", !ok, "a cut at the natural end was accepted");

    // A watermark cut inside leg 0 is refused
    caps[0] = 3;
    image.params(0, 2, 1, 0, 0, caps);
    cut_status = cut_word(1, 1, 1, 0);
    ok = run_single(model, image, 128'h1, 1'b0, cut_status, beats, why);
    check("leg0_watermark_refused", !ok, "a watermark cut inside leg 0 was accepted");
    cut_status = cut_word(1, 1, 0, 1);
    ok = run_single(model, image, 128'h1, 1'b0, cut_status, beats, why);
    check("leg0_deadline_cut", ok && beats[0] == cut_status, why);
    cut_status = cut_word(1, 1, 1, 1);
    ok = run_single(model, image, 128'h1, 1'b0, cut_status, beats, why);
    check("leg0_both_cuts_refused", !ok, "both cuts inside leg 0 were accepted");
  endtask

  // Equal minima, zero posteriors, and both scaling modes
  task automatic test_tie(int mode, int param, int expect_low, string name);
    kao_model model;
    image_builder image;
    logic [31:0] beats[$];
    string why;
    bit ok;
    int caps[8] = '{1, 0, 0, 0, 0, 0, 0, 0};
    model = new();
    image = new();
    image.params(0, 1, 1, mode, param, caps);
    image.geometry(0, 1, 1, 1, 1, 0, 2'b01, 12'hFFF);
    for (int j = 0; j < 3; j++) begin
      image.bank(0, j, 5 + j);
      image.entry(0, 0, 0, 2 * j, 0, j, 0, 0);
      image.prior(0, j, 0, (j == 2) ? 30 : 10);
      image.obs(0, j, 0, 1 << j);
    end
    ok = run_single(model, image, 128'h1, 1'b0, '0, beats, why);
    check({name, "_predicts"}, ok, why);
    if (!ok) return;
    check({name, "_posterior"},
          model.post[0][0][0] == expect_low &&
          model.post[0][1][0] == expect_low && model.post[0][2][0] == expect_low + 20,
          $sformatf("got %0d %0d %0d", model.post[0][0][0], model.post[0][1][0], model.post[0][2][0]
          ));
    check({name, "_status"}, beats[0] == status_word(0, 1, 1, 0, 1, 1, 0) && beats[1] == 32'h0,
          beats_text(beats));
  endtask

  // Weight-3 column (shifts 0, 1, 2 of three lanes) and posterior saturation in leg 1
  task automatic test_weight3_saturation();
    kao_model model;
    image_builder image;
    logic [31:0] beats[$];
    string why;
    bit ok;
    int caps[8] = '{4, 4, 0, 0, 0, 0, 0, 0};
    model = new();
    image = new();
    image.params(0, 2, 2, 0, 0, caps);
    image.geometry(0, 3, 3, 1, 3, 0, 2'b01, 12'hFFF);
    image.bank(0, 0, 0);
    image.bank(0, 1, 1);
    image.entry(0, 0, 0, 0, 0, 0, 0, 0);
    image.entry(0, 0, 0, 1, 0, 1, 0, 0);
    image.entry(0, 0, 1, 0, 0, 0, 1, 0);
    image.entry(0, 0, 2, 5, 0, 0, 2, 0);
    for (int lane = 0; lane < 3; lane++) begin
      image.prior(0, 0, lane, 63);
      image.prior(0, 1, lane, (lane == 0) ? 5 : 63);
      image.strength(0, 0, 0, lane, 7);
      image.obs(0, 1, lane, 16'h0100 << lane);
    end
    ok = run_single(model, image, 128'h1, 1'b0, '0, beats, why);
    check("weight3_predicts", ok, why);
    if (!ok) return;

    // 112 - 5 + 31 + 31 = 169 saturates once to 127
    check("weight3_saturation",
          model.post[0][0][0] == 127 && model.post[0][0][1] == 127 &&
          model.post[0][0][2] == 127 && model.post[0][1][0] == -26 && model.post[0][1][1] == 94,
          $sformatf(
          "got %0d %0d %0d %0d %0d",
          model.post[0][0][0],
          model.post[0][0][1],
          model.post[0][0][2],
          model.post[0][1][0],
          model.post[0][1][1]
          ));
    check_word("weight3_status", beats[0], status_word(0, 4, 2, 1, 0, 1, 0));
    check_word("weight3_frame", beats[1], 32'h0000_0100);
  endtask

  // Restart formula at its limits
  task automatic test_injection_limits();
    kao_model model;
    image_builder image;
    logic [31:0] beats[$];
    string why;
    bit ok;
    int caps[8] = '{1, 0, 0, 0, 0, 0, 0, 0};
    model = new();
    image = new();
    image.params(0, 1, 1, 0, 0, caps);
    image.geometry(0, 1, 1, 1, 1, 0, 2'b01, 12'hFFF);
    image.entry(0, 0, 0, 0, 0, 0, 0, 0);
    ok = run_single(model, image, 128'h1, 1'b0, '0, beats, why);
    check("inject_setup", ok, why);
    if (!ok) return;
    model.cfg[0].prior[0][0] = 63;
    model.cfg[0].strength[0][0][0] = -8;
    model.post[0][0][0] = -127;
    model.inject(0, 1);
    check("inject_saturates_high", model.post[0][0][0] == 127, $sformatf(
          "got %0d", model.post[0][0][0]));
    model.cfg[0].prior[0][0] = 0;
    model.cfg[0].strength[0][0][0] = 7;
    model.post[0][0][0] = -127;
    model.inject(0, 1);
    check("inject_floor_negative", model.post[0][0][0] == -112, $sformatf(
          "got %0d", model.post[0][0][0]));
    model.cfg[0].prior[0][0] = 20;
    model.cfg[0].strength[0][0][0] = -1;
    model.post[0][0][0] = 21;
    model.inject(0, 1);
    check("inject_floor_small", model.post[0][0][0] == 19, $sformatf("got %0d", model.post[0][0][0]
          ));
  endtask

  // A measurement fault in round 3 is committed by window 0 and patched out of window 1
  task automatic test_patch();
    kao_model model;
    image_builder image;
    logic [31:0] beats[$];
    string why;
    bit ok;
    bit ready_early;
    bit ready_full;
    int unsigned index;
    int caps[8] = '{8, 0, 0, 0, 0, 0, 0, 0};
    model = new();
    image = new();
    image.params(0, 1, 1, 0, 0, caps);
    image.geometry(0, 1, 1, 1, 1, 0, 2'b01, 12'hFFB);
    image.bank(0, 0, 0);
    image.bank(0, 2, 2);
    image.entry(0, 0, 0, 0, 0, 0, 0, 0);
    image.entry(0, 0, 0, 1, 0, 2, 0, 0);
    image.entry(0, 0, 0, 2, 1, 2, 0, 0);
    image.prior(0, 0, 0, 20);
    image.prior(0, 2, 0, 8);
    image.obs(0, 0, 0, 1);
    image.obs(0, 2, 0, 16'h0040);
    image.seal();
    check("patch_image", model.load_image(image.words, index) == 0);
    model.start_run();
    for (int n = 0; n < 8; n++) begin
      if (n == 7) ready_early = model.window_ready(1'b0, 0);
      push_round(model, n, (n == 3) ? 128'h1 : 128'h0);
    end
    ready_full = model.window_ready(1'b0, 0);
    model.push_beat('0, 16'd8, 1'b0, 1'b1);
    check("patch_ready_at_eighth_round", !ready_early && ready_full && model.window_ready(1'b0, 0));
    check("patch_window_counts", model.window_count(1'b0) == 3 && model.window_count(1'b1) == 2);

    // Window 0 explains both detectors by the measurement fault
    ok = model.predict_window(1'b0, 0, '0, 1'b0, beats, why);
    check("patch_window0",
          ok && beats.size() == 5 && beats[0][25] && beats[0][24:21] == 4'd1 &&
          beats[4] == {16'd3, 16'h0040} && beats[1] == {16'd0, 16'd0},
          {why, beats_text(beats)});

    // Window 1 sees detector 4 cancelled by the patch and is skipped
    ok = model.predict_window(1'b0, 1, '0, 1'b0, beats, why);
    check("patch_window1_skipped",
          ok && beats[0] == 32'h2000_0001 && beats.size() == 5 && model.patched_syndrome(
          1'b0, 1, 0, 0) == '0, {why, beats_text(beats)});
    ok = model.predict_window(1'b0, 2, '0, 1'b0, beats, why);
    check("patch_window2_final",
          ok && beats.size() == 2 && beats[0] == 32'h6000_0002 && beats[1] == 32'h0008_0000, {
          why, beats_text(beats)});
    ok = model.predict_window(1'b1, 0, '0, 1'b0, beats, why);
    check("patch_other_basis_skipped", ok && beats[0] == 32'h2000_0000, {why, beats_text(beats)});
    ok = model.predict_window(1'b0, 3, '0, 1'b0, beats, why);
    check("patch_no_window3", !ok, "window 3 was predicted");
  endtask

  // Two rows on column 0 that disagree (row 0 has s = 1 and also column 1, row 1 has s = 0)
  function automatic image_builder split_image(int caps[8], int leg_limit);
    image_builder image;
    image = new();
    image.params(0, leg_limit, 1, 0, 0, caps);
    image.geometry(0, 1, 1, 1, 1, 1, 2'b11, 12'hFFF);
    image.bank(0, 0, 0);
    image.bank(0, 1, 1);
    image.entry(0, 0, 0, 0, 0, 0, 0, 0);
    image.entry(0, 0, 0, 1, 0, 1, 0, 0);
    image.entry(0, 1, 0, 0, 0, 0, 0, 0);
    image.prior(0, 0, 0, 10);
    image.prior(0, 1, 0, 20);
    image.obs(0, 1, 0, 16'h0F00);
    return image;
  endfunction

  // Scores of completed legs and the best hard decision of a window without a solution.
  // From P = (10, 20), iteration 1: row 0 fails, R = (-20, -10) gives P = (-10, 10), row 1
  // fails, R = +31 gives P0 = 21, so U = 2 and the decision is 00. Iteration 2: row 0 fails,
  // Q = (41, 20) gives R = (-20, -31) and P1 = -11, row 1 holds, so U = 1 and the decision is
  // 01, which iteration 3 would find converged. Zero strengths restart every leg from the priors.
  task automatic test_best_decision();
    kao_model model;
    image_builder image;
    logic [31:0] beats[$];
    logic [31:0] cut_status;
    string why;
    bit ok;
    int caps[8] = '{2, 1, 0, 0, 0, 0, 0, 0};

    // Leg 0 (U = 1) beats leg 1 (U = 2), so the decision of leg 0 is committed
    model = new();
    image = split_image(caps, 2);
    ok = run_single(model, image, 128'h1, 1'b0, '0, beats, why);
    check("best_predicts", ok, why);
    if (!ok) return;
    check("best_scores", model.leg_score(1'b0, 0, 0) == 1 && model.leg_score(1'b0, 0, 1) == 2,
          $sformatf("got %0d %0d", model.leg_score(1'b0, 0, 0), model.leg_score(1'b0, 0, 1)));
    check_word("best_status", beats[0], status_word(0, 3, 2, 0, 1, 1, 0));
    check("best_leg0_committed", model.committed_leg(1'b0, 0) == 0 && beats[1] == 32'h0000_0F00,
          $sformatf("leg %0d, frame %08h", model.committed_leg(1'b0, 0), beats[1]));

    // Equal scores of two legs of cap 1: the earlier leg wins
    caps = '{1, 1, 0, 0, 0, 0, 0, 0};
    image = split_image(caps, 2);
    ok = run_single(model, image, 128'h1, 1'b0, '0, beats, why);
    check("best_tie_earlier", ok && model.leg_score(1'b0, 0, 0) == 2 && model.leg_score(1'b0, 0, 1
          ) == 2 && model.committed_leg(1'b0, 0) == 0 && beats[1] == 32'h0, {why, beats_text(beats)
          });

    // Caps 2 and 2: leg 1 cut after one iteration is never committed, leg 0 gives 01
    caps = '{2, 2, 0, 0, 0, 0, 0, 0};
    image = split_image(caps, 2);
    cut_status = cut_word(3, 2, 0, 1);
    ok = run_single(model, image, 128'h1, 1'b0, cut_status, beats, why);
    check("best_cut_restart_skipped", ok && beats[0] == cut_status && model.leg_score(1'b0, 0, 1
          ) == -1 && model.committed_leg(1'b0, 0) == 0 && beats[1] == 32'h0000_0F00, {
          why, beats_text(beats)});

    // Leg 1 cut right after its injection: still leg 0
    cut_status = cut_word(2, 2, 0, 1);
    ok = run_single(model, image, 128'h1, 1'b0, cut_status, beats, why);
    check("best_cut_after_injection", ok && model.committed_leg(1'b0, 0
          ) == 0 && beats[1] == 32'h0000_0F00, {why, beats_text(beats)});

    // A cut at the cap of leg 0 leaves leg 0 completed
    cut_status = cut_word(2, 1, 0, 1);
    ok = run_single(model, image, 128'h1, 1'b0, cut_status, beats, why);
    check("best_cut_at_cap", ok && model.leg_score(1'b0, 0, 0) == 1 && model.committed_leg(1'b0, 0
          ) == 0 && beats[1] == 32'h0000_0F00, {why, beats_text(beats)});

    // Leg 0 cut after one iteration: no leg completed, the final posterior (21, 10) gives 00
    cut_status = cut_word(1, 1, 0, 1);
    ok = run_single(model, image, 128'h1, 1'b0, cut_status, beats, why);
    check("best_leg0_cut_final_posterior", ok && model.committed_leg(1'b0, 0
          ) == -1 && beats[1] == 32'h0, {why, beats_text(beats)});
  endtask

  // Residual forward from window 0 to window 1 of X, rounds 0 to 4 and STOP. Only round 1 has
  // a detector (row 0). Window 0 runs one iteration, so round 1 ends as in the case above with
  // U = 2 and decision 00, and the other rounds hold. F(0) = s(1, 0) ^ hard(1, 0) ^ hard(1, 1)
  // = 1 and F(1) = s(1, 1) ^ hard(1, 0) = 0. Window 1 holds only round 4, whose detectors are
  // zero, so without the forward it would be skipped. With it, row 0 reads 1 and the window
  // fails the same way. It is the last window and forwards nothing.
  task automatic test_forward();
    kao_model model;
    image_builder image;
    logic [31:0] beats[$];
    logic [63:0] record[17];
    string why;
    bit ok;
    int unsigned index;
    int caps[8] = '{1, 0, 0, 0, 0, 0, 0, 0};
    model = new();
    image = split_image(caps, 1);
    image.seal();
    check("forward_image", model.load_image(image.words, index) == 0);
    model.set_esc_enable(1'b1);
    model.start_run();
    for (int n = 0; n < 5; n++) push_round(model, n, (n >= 1) ? 128'h1 : 128'h0);
    model.stop();
    check("forward_window_counts", model.window_count(1'b0) == 2 && model.window_count(1'b1) == 2);

    ok = model.predict_window(1'b0, 0, '0, 1'b0, beats, why);
    check("forward_window0", ok && beats.size() == 5 && beats[0] == status_word(0, 1, 1, 0, 1, 0, 1
          ) && model.leg_score(1'b0, 0, 0) == 2, {why, beats_text(beats)});
    ok = model.predict_window(1'b0, 1, '0, 1'b0, beats, why);
    check("forward_window1", ok && beats.size() == 2 && beats[0] == status_word(1, 1, 1, 0, 1, 1, 1
          ) && beats[1] == {16'd4, 16'h0}, {why, beats_text(beats)});
    check("forward_residual", model.forwarded_residual(1'b0, 1, 0
          ) == 64'h1 && model.forwarded_residual(1'b0, 1, 1) == '0 && model.patched_syndrome(
          1'b0, 1, 0, 0) == 64'h1, $sformatf(
          "got %016h %016h",
          model.forwarded_residual(
              1'b0, 1, 0
          ),
          model.forwarded_residual(
              1'b0, 1, 1
          )
          ));
    model.escalation_record(1'b0, 1, record);
    check("forward_record", record[1] == 64'h1 && record[2] == '0 && record[3] == '0, $sformatf(
          "got %016h %016h", record[1], record[2]));

    // Z has no beats in either row, so its windows are skipped and forward nothing
    ok = model.predict_window(1'b1, 0, '0, 1'b0, beats, why);
    ok &= model.predict_window(1'b1, 1, '0, 1'b0, beats, why);
    check("forward_count", ok && model.forward_count() == 1, $sformatf(
          "got %0d", model.forward_count()));
  endtask

  // Last-round flag: only the other basis takes it, and the readout or STOP sets the memory basis
  task automatic test_last_flag();
    kao_model model;
    image_builder image;
    int unsigned index;
    int caps[8] = '{1, 0, 0, 0, 0, 0, 0, 0};
    model = new();
    image = split_image(caps, 1);
    image.seal();
    void'(model.load_image(image.words, index));
    model.start_run();
    for (int n = 0; n < 6; n++) push_round(model, n, '0, n == 5);
    check("last_flag_other_basis", !model.last_known(1'b0) && model.last_known(1'b1
          ) && model.last_round[1] == 5 && model.window_count(1'b1) == 2);
    model.push_beat('0, 16'd6, 1'b0, 1'b1);
    check("last_flag_readout", model.last_round[0] == 6 && model.last_round[1] == 5);
    model.start_run();
    for (int n = 0; n < 6; n++) push_round(model, n, '0, n == 5);
    model.stop();
    check("last_flag_stop", model.last_round[0] == 5 && model.last_round[1] == 5);
  endtask

  // CRC of a fixed pattern, value from zlib.crc32
  task automatic test_crc();
    logic [63:0] words[$];
    for (int n = 0; n < CrcWord; n++) words.push_back(64'(n) * 64'h0123_4567_89AB_CDEF + 64'h1111);
    check_word("crc_pattern", image_crc(words, CrcWord), 32'hC314_D9A0);
    words = {};
    for (int n = 0; n < CrcWord; n++) words.push_back('0);
    check_word("crc_zero", image_crc(words, CrcWord), 32'h755F_421F);
  endtask

  // Image error codes and their word indices
  function automatic image_builder good_image();
    image_builder image;
    int caps[8] = '{4, 4, 0, 0, 0, 0, 0, 0};
    image = new();
    image.params(1, 2, 1, 1, 12, caps);
    image.geometry(0, 3, 3, 1, 3, 1, 2'b01, 12'hFFB);
    image.bank(0, 0, 0);
    image.bank(0, 1, 1);
    image.bank(0, 5, 0);
    image.entry(0, 0, 0, 0, 0, 0, 0, 0);
    image.entry(0, 0, 0, 1, 0, 1, 0, 0);
    image.entry(0, 0, 1, 0, 0, 0, 1, 0);
    image.entry(0, 0, 2, 5, 0, 0, 2, 0);
    image.entry(0, 1, 0, 3, 1, 1, 2, 0);
    image.geometry(1, 4, 2, 2, 1, 0, 2'b01, 12'hFFF);
    image.entry(1, 0, 0, 2, 0, 3, 1, 1);
    image.seal();
    return image;
  endfunction

  task automatic expect_code(string name, image_builder image, int code, int index, bit reseal = 1);
    kao_model model;
    int unsigned got_index;
    int unsigned got_code;
    model = new();
    if (reseal) image.seal();
    got_code = model.load_image(image.words, got_index);
    check(name, got_code == code && got_index == index, $sformatf(
          "expected code %0d at %0d, got code %0d at %0d", code, index, got_code, got_index));
  endtask

  task automatic test_image_codes();
    image_builder image;
    int caps[8] = '{4, 4, 0, 0, 0, 0, 0, 0};
    int entry_word;
    expect_code("image_good", good_image(), 0, 0);

    image = good_image();
    void'(image.words.pop_back());
    expect_code("image_length", image, 1, 0, 0);

    image = good_image();
    image.words[0][39:32] = 8'd1;
    expect_code("image_magic", image, 2, 0);

    image = good_image();
    image.params(1, 0, 1, 1, 12, caps);
    expect_code("image_param_legs", image, 3, 1);
    image = good_image();
    image.params(1, 2, 1, 0, 8, caps);
    expect_code("image_param_beta", image, 3, 1);
    image = good_image();
    image.params(1, 2, 1, 1, 17, caps);
    expect_code("image_param_k", image, 3, 1);
    image   = good_image();
    caps[1] = 0;
    image.params(1, 2, 1, 1, 12, caps);
    expect_code("image_param_cap", image, 3, 2);
    caps[1] = 4;

    image   = good_image();
    image.geometry(1, 5, 2, 2, 1, 0, 2'b01, 12'hFFF);
    expect_code("image_size_product", image, 4, SectionBase[1]);
    image = good_image();
    image.geometry(0, 3, 3, 1, 5, 1, 2'b01, 12'hFFF);
    expect_code("image_size_beats", image, 4, 3);
    image = good_image();
    image.geometry(1, Lanes + 1, Lanes + 1, 1, 1, 0, 2'b01, 12'hFFF);
    expect_code("image_size_lanes", image, 4, SectionBase[1]);

    image = good_image();
    image.entry(0, 0, 1, 3, 0, 12, 0, 0);
    expect_code("image_column", image, 5, image.entry_index(0, 0, 1, 3));

    image = good_image();
    image.entry(0, 0, 1, 3, 0, 4, 3, 0);
    expect_code("image_shift", image, 6, image.entry_index(0, 0, 1, 3));

    image = good_image();
    image.entry(0, 1, 1, 0, 0, 4, 0, 0);
    expect_code("image_degree", image, 7, image.entry_index(0, 1, 1, 0));

    image = good_image();
    image.entry(0, 0, 1, 7, 0, 5, 0, 0);
    expect_code("image_conflict", image, 8, image.entry_index(0, 0, 1, 7));

    image = good_image();
    image.entry(0, 0, 2, 5, 0, 0, 1, 0);
    expect_code("image_duplicate", image, 9, image.entry_index(0, 0, 2, 5));

    // Column 5 shares bank 0 and sits between the two beats of column 0
    image = good_image();
    image.entry(0, 0, 1, 0, 0, 5, 1, 0);
    expect_code("image_placement", image, 10, image.entry_index(0, 0, 2, 5));

    // 64 entries, the 49th is in row 1, beat 2, position 0
    // Keep Z within the build, because a larger Z is a size error
    image = good_image();
    if (Lanes >= 64) image.geometry(0, 64, 8, 8, 4, 4, 2'b01, 12'hFFF);
    else image.geometry(0, Lanes, Lanes / 2, 2, 4, 4, 2'b01, 12'hFFF);
    for (int j = 0; j < 8; j++) image.bank(0, j, j);
    for (int row = 0; row < 2; row++) begin
      for (int beat = 0; beat < 4; beat++) begin
        for (int slot = 0; slot < 8; slot++) image.entry(0, row, beat, slot, 0, slot, beat, row);
      end
    end
    expect_code("image_entries", image, 11, image.entry_index(0, 1, 2, 0));

    image = good_image();
    image.words[600][5] ^= 1'b1;
    expect_code("image_crc", image, 12, CrcWord, 0);

    // Reserved bits are ignored
    image = good_image();
    image.words[0][63:40] = '1;
    image.words[3][63:48] = '1;
    image.words[CrcWord][63:32] = '1;
    expect_code("image_reserved", image, 0, 0);

    // Order: the earlier word wins, then the lower position, then the table order
    image = good_image();
    image.entry(0, 0, 1, 3, 0, 12, 0, 0);
    image.entry(0, 0, 0, 6, 0, 4, 3, 0);
    expect_code("image_order_word", image, 6, image.entry_index(0, 0, 0, 6));
    image = good_image();
    image.entry(0, 0, 1, 3, 0, 12, 0, 0);
    image.entry(0, 0, 1, 2, 0, 4, 3, 0);
    expect_code("image_order_position", image, 6, image.entry_index(0, 0, 1, 2));
    image = good_image();
    image.entry(0, 0, 1, 3, 0, 13, 3, 0);
    expect_code("image_order_entry", image, 5, image.entry_index(0, 0, 1, 3));
    image = good_image();
    image.words[0][0] = 1'b0;
    image.words[600][5] ^= 1'b1;
    expect_code("image_order_magic_first", image, 2, 0, 0);
    entry_word = image.entry_index(1, 0, 0, 2);
    image = good_image();
    image.entry(1, 0, 0, 3, 0, 12, 0, 0);
    expect_code("image_order_z_section", image, 5, entry_word);
  endtask

  // Both bases: row 0 of one lane on columns 0 and 1, priors 10 and 20, X column 0 paired with
  // Z column 1 and X column 1 with Z column 0. Rounds 0 and 1 are held and round 1 is shared.
  // Phase 1 of either basis converges at iteration 2 on column 0 (weight 10). Z gets the copy
  // cond(1, col 1) = 1 and, with Lambda1 = 4 there, phase 2 starts from P = (10, 4), gives
  // R = (-4, -10) and P = (6, -6), and converges at its iteration 2 on column 1 with W2 = 4
  // below W1' = 10. X gets cond(1, col 1) = 1, whose Lambda1 is given per test.
  function automatic image_builder corr_image(int x_cond_prior, bit mode);
    image_builder image;
    int caps[8] = '{5, 0, 0, 0, 0, 0, 0, 0};
    image = new();
    image.params(0, 1, 1, 0, 0, caps);
    if (mode) image.correlated(6);
    for (int basis = 0; basis < Bases; basis++) begin
      image.geometry(basis, 1, 1, 1, 1, 0, 2'b00, 12'hFFF);
      image.bank(basis, 0, 0);
      image.bank(basis, 1, 1);
      image.entry(basis, 0, 0, 0, 0, 0, 0, 0);
      image.entry(basis, 0, 0, 1, 0, 1, 0, 0);
      image.prior(basis, 0, 0, 10);
      image.prior(basis, 1, 0, 20);
      image.cond_prior(basis, 0, 0, 10);
      image.obs(basis, 0, 0, 16'h0001);
      image.obs(basis, 1, 0, 16'h0002);
    end
    image.cond_prior(0, 1, 0, x_cond_prior);
    image.cond_prior(1, 1, 0, 4);
    image.partner(0, 0, 1);
    image.partner(0, 1, 0);
    image.partner(1, 1, 0);
    image.partner(1, 0, 1);
    image.seal();
    return image;
  endfunction

  // Load the image and push rounds 0 and 1 of both bases, with detector 1 in round 1 where set
  function automatic kao_model corr_run(image_builder image, bit x_detector, bit z_detector);
    kao_model model;
    int unsigned index;
    model = new();
    void'(model.load_image(image.words, index));
    model.start_run();
    model.push_beat('0, 16'd0, 1'b0, 1'b0);
    model.push_beat('0, 16'd0, 1'b1, 1'b0);
    model.push_beat(128'(x_detector), 16'd1, 1'b0, 1'b0);
    model.push_beat(128'(z_detector), 16'd1, 1'b1, 1'b0);
    model.stop();
    return model;
  endfunction

  function automatic logic [31:0] corr_status(int iterations, int legs, bit converged,
                                              bit correlated);
    logic [31:0] status;
    status = status_word(0, iterations, legs, converged, !converged, 1, 0);
    status[10] = correlated;
    return status;
  endfunction

  task automatic test_correlated();
    kao_model model;
    image_builder image;
    int unsigned index;
    logic [31:0] beats[$];
    logic [31:0] dut;
    string why;
    string open_check;
    bit ok;

    // Natural run: X keeps D1 (equal weights), Z commits phase 2
    model = corr_run(corr_image(20, 1), 1, 1);
    check("corr_image", model.cfg_valid && model.corr_mode && model.corr_cap == 6);
    ok = model.predict_window(1'b0, 0, '0, 1'b0, beats, why);
    check("corr_x_not_lower", ok && beats.size() == 3 && beats[0] == corr_status(4, 2, 1, 0
          ) && beats[2] == 32'h0001_0001 && model.phase2_outcome(1'b0, 0) == Phase2NotLower, {
          why, beats_text(beats)});
    ok = model.predict_window(1'b1, 0, '0, 1'b0, beats, why);
    check("corr_z_lower", ok && beats.size() == 3 && beats[0] == corr_status(4, 2, 1, 1
          ) && beats[2] == 32'h0001_0002 && model.phase2_outcome(1'b1, 0) == Phase2Lower, {
          why, beats_text(beats)});
    check("corr_counts", model.corr_legs == 2 && model.corr_wins == 1, $sformatf(
          "legs %0d wins %0d", model.corr_legs, model.corr_wins));

    // Z first, then X with a lower Lambda1 on its conditioned column
    model = corr_run(corr_image(3, 1), 1, 1);
    ok = model.predict_window(1'b1, 0, '0, 1'b0, beats, why);
    ok &= model.predict_window(1'b0, 0, '0, 1'b0, beats, why);
    check("corr_x_lower_after_z", ok && beats[0] == corr_status(4, 2, 1, 1
          ) && beats[2] == 32'h0001_0002, {why, beats_text(beats)});

    // Mode clear: one leg, nothing correlated
    model = corr_run(corr_image(3, 0), 1, 1);
    ok = model.predict_window(1'b0, 0, '0, 1'b0, beats, why);
    check("corr_mode_clear", ok && beats[0] == corr_status(2, 1, 1, 0) && model.no_phase2_reason(
          1'b0, 0) == NoPhase2ModeClear, {why, beats_text(beats)});

    // An all-zero Z sends a token, so X runs no phase 2
    model = corr_run(corr_image(3, 1), 1, 0);
    ok = model.predict_window(1'b0, 0, '0, 1'b0, beats, why);
    check("corr_token_all_zero", ok && beats[0] == corr_status(2, 1, 1, 0
          ) && model.no_phase2_reason(1'b0, 0) == NoPhase2TokenAllZero, {why, beats_text(beats)});
    ok = model.predict_window(1'b1, 0, '0, 1'b0, beats, why);
    check("corr_skipped", ok && beats[0][29] && model.no_phase2_reason(1'b1, 0) == NoPhase2AllZero,
          {why, beats_text(beats)});

    // The block reports phase 2 after a token
    model = corr_run(corr_image(3, 1), 1, 0);
    ok = model.predict_window(1'b0, 0, corr_status(4, 2, 1, 1), 1'b0, beats, why);
    check("corr_phase2_after_token", !ok, "accepted");

    // A deadline cut while waiting keeps D1
    model = corr_run(corr_image(3, 1), 1, 1);
    dut = corr_status(2, 1, 1, 0);
    dut[28] = 1'b1;
    ok = model.predict_window(1'b0, 0, dut, 1'b0, beats, why);
    check("corr_wait_cut",
          ok && beats[0] == dut && beats[2] == 32'h0001_0001 && model.no_phase2_reason(1'b0, 0
          ) == NoPhase2Deadline, {why, beats_text(beats)});

    // A cut right after the phase-2 injection counts the leg and keeps D1
    model = corr_run(corr_image(3, 1), 1, 1);
    dut = corr_status(2, 2, 1, 0);
    dut[27] = 1'b1;
    ok = model.predict_window(1'b1, 0, dut, 1'b0, beats, why);
    check("corr_phase2_cut",
          ok && beats[0] == dut && beats[2] == 32'h0001_0001 && model.phase2_outcome(1'b1, 0
          ) == Phase2Cut && model.corr_legs == 1, {why, beats_text(beats)});

    // A cut past the natural end of phase 2 is refused
    model = corr_run(corr_image(3, 1), 1, 1);
    dut = corr_status(4, 2, 1, 0);
    dut[28] = 1'b1;
    ok = model.predict_window(1'b1, 0, dut, 1'b0, beats, why);
    check("corr_phase2_late_cut", !ok, "accepted");

    // A deadline cut of phase 1 keeps D1 with the flags of phase 1 and starts no phase 2
    model = corr_run(corr_image(3, 1), 1, 1);
    dut = cut_word(1, 1, 0, 1);
    ok = model.predict_window(1'b0, 0, dut, 1'b0, beats, why);
    check("corr_phase1_cut",
          ok && beats[0] == dut && model.windows[0][0].first_cut && !model.windows[0][0].phase2 &&
          model.corr_legs == 0 && model.corr_wins == 0, {why, beats_text(beats)});

    // Phase 2 after that cut (3 iterations, 2 legs, CORRELATED) reads as phase 2 cut after a
    // whole phase 1, so the prediction keeps CORRELATED clear
    model = corr_run(corr_image(3, 1), 1, 1);
    dut = corr_status(3, 2, 1, 1);
    dut[28] = 1'b1;
    ok = model.predict_window(1'b0, 0, dut, 1'b0, beats, why);
    check("corr_phase2_after_phase1_cut", !ok || beats[0] != dut, "accepted");

    // No phase 2 and no cut of its own: the partner must carry a cut
    model = corr_run(corr_image(3, 1), 1, 1);
    ok = model.predict_window(1'b0, 0, corr_status(2, 1, 1, 0), 1'b0, beats, why);
    check("corr_partner_cut_open", ok && model.open_partner_checks(open_check
          ) == 1 && model.no_phase2_reason(1'b0, 0) == NoPhase2PartnerCut, why);
    dut = corr_status(2, 1, 1, 0);
    dut[28] = 1'b1;
    ok = model.predict_window(1'b1, 0, dut, 1'b0, beats, why);
    check("corr_partner_cut_closed", ok && model.open_partner_checks(open_check) == 0, why);
    model = corr_run(corr_image(3, 1), 1, 1);
    ok = model.predict_window(1'b0, 0, corr_status(2, 1, 1, 0), 1'b0, beats, why);
    ok = model.predict_window(1'b1, 0, corr_status(4, 2, 1, 1), 1'b0, beats, why);
    check("corr_partner_without_cut", !ok, "accepted");

    // A window without a partner window does not wait, so it cannot be cut after phase 1
    model = new();
    void'(model.load_image(corr_image(3, 1).words, index));
    model.start_run();
    model.push_beat('0, 16'd0, 1'b0, 1'b0);
    model.push_beat(128'h1, 16'd1, 1'b0, 1'b0);
    model.stop();
    dut = corr_status(2, 1, 1, 0);
    dut[28] = 1'b1;
    ok = model.predict_window(1'b0, 0, dut, 1'b0, beats, why);
    check("corr_no_partner_wait_cut", !ok, "accepted");
    ok = model.predict_window(1'b0, 0, '0, 1'b0, beats, why);
    check("corr_no_partner", ok && beats[0] == corr_status(2, 1, 1, 0) && model.no_phase2_reason(
          1'b0, 0) == NoPhase2NoPartner, {why, beats_text(beats)});

    // Round 0 is never shared: X sets its column 0 only in round 0 (row mask on, measurement 1
    // in rounds 0 and 1), so Z gets a token, while X gets the copy of Z's round 1
    image = corr_image(3, 1);
    image.geometry(0, 1, 1, 1, 1, 0, 2'b01, 12'hFFF);
    image.seal();
    model = new();
    void'(model.load_image(image.words, index));
    model.start_run();
    model.push_beat(128'h1, 16'd0, 1'b0, 1'b0);
    model.push_beat('0, 16'd0, 1'b1, 1'b0);
    model.push_beat(128'h1, 16'd1, 1'b0, 1'b0);
    model.push_beat(128'h1, 16'd1, 1'b1, 1'b0);
    model.stop();
    ok = model.predict_window(1'b0, 0, '0, 1'b0, beats, why);
    ok &= model.predict_window(1'b1, 0, '0, 1'b0, beats, why);
    check("corr_round0_not_shared",
          ok && model.windows[0][0].first_hard[0][0] == 1'b1 && model.no_phase2_reason(1'b1, 0
          ) == NoPhase2TokenNoPaired && model.windows[0][0].phase2, why);
  endtask

  // Checks of image version 2 in correlated mode
  // The good image with Z in the geometry of X, as correlated mode needs
  function automatic image_builder corr_good_image();
    image_builder image;
    image = good_image();
    image.geometry(1, 3, 3, 1, 1, 0, 2'b01, 12'hFFF);
    image.entry(1, 0, 0, 2, 0, 3, 1, 0);
    image.seal();
    return image;
  endfunction

  task automatic test_corr_codes();
    image_builder image;
    int caps[8] = '{63, 63, 63, 63, 63, 63, 63, 63};
    image = corr_good_image();
    image.correlated(0);
    expect_code("image_corr_cap", image, 3, 1);
    image = corr_good_image();
    image.params(1, 8, 1, 1, 12, caps);
    image.correlated(7);
    expect_code("image_corr_cap_sum_511", image, 0, 0);
    image.correlated(8);
    expect_code("image_corr_cap_sum", image, 3, 2);
    image = corr_good_image();
    image.correlated(4);
    image.words[SectionBase[0]+SectionPartner][PartnerFieldW*3+:PartnerFieldW] = {1'b1, 4'd12};
    expect_code("image_partner", image, 14, SectionBase[0] + SectionPartner);
    image = good_image();
    image.words[SectionBase[0]+SectionPartner][PartnerFieldW*3+:PartnerFieldW] = {1'b1, 4'd12};
    expect_code("image_partner_mode_clear", image, 0, 0);
    image = corr_good_image();
    image.correlated(4);
    image.partner(0, 2, 5);
    expect_code("image_pairing", image, 15, SectionBase[1] + SectionPartner);
    image.partner(1, 5, 2);
    expect_code("image_pairing_mutual", image, 0, 0);
    image = good_image();
    image.correlated(4);
    expect_code("image_geometry", image, 16, SectionBase[1]);
  endtask

  initial begin
    test_one_lane();
    test_correction_layout();
    test_repeated_column();
    test_restart();
    test_tie(0, 4, 4, "tie_offset");
    test_tie(1, 12, 3, "tie_normalized");
    test_tie(0, 0, 0, "tie_zero_posterior");
    test_weight3_saturation();
    test_injection_limits();
    test_patch();
    test_best_decision();
    test_forward();
    test_last_flag();
    test_crc();
    test_image_codes();
    test_correlated();
    test_corr_codes();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("PASS kao_model_selftest");
    else $display("FAIL kao_model_selftest");
    $finish;
  end

endmodule
