// Reference model run over one test case

module kao_model_run;

  import kao_pkg::*;
  import kao_model_pkg::*;

  // Predict the windows of both bases in turn, so that window k of one basis finds window
  // k - 1 of the other, which correlated mode needs for its copy
  function automatic void predict_ready(kao_model model, ref int next_window[Bases],
                                        input bit debug, input bit all_windows, ref int errors);
    bit progress;
    do begin
      progress = 0;
      for (int b = 0; b < Bases; b++) begin
        logic [31:0] beats[$];
        string why;
        if (!model.window_ready(b[0], next_window[b])) continue;
        if (all_windows && next_window[b] >= int'(model.window_count(b[0]))) continue;
        if (!model.predict_window(b[0], next_window[b], '0, debug, beats, why)) begin
          if (model.not_ready) continue;
          $display("FAIL window %0d of basis %0d: %s", next_window[b], b, why);
          errors++;
          return;
        end
        next_window[b]++;
        progress = 1;
      end
    end while (progress);
    if (!all_windows) return;
    for (int b = 0; b < Bases; b++) begin
      if (next_window[b] < int'(model.window_count(b[0]))) begin
        $display("FAIL basis %0d: %0d of %0d windows predicted", b, next_window[b],
                 model.window_count(b[0]));
        errors++;
      end
    end
  endfunction

  initial begin
    kao_model model;
    logic [63:0] words[$];
    string image_path;
    string rounds_path;
    string out_path;
    int debug;
    int esc;
    int fd;
    int out;
    int unsigned code;
    int unsigned index;
    int beats_pushed;
    int errors;
    int stream;
    int next_window[Bases];
    string line;

    if (!$value$plusargs(
            "image=%s", image_path
        ) || !$value$plusargs(
            "rounds=%s", rounds_path
        ) || !$value$plusargs(
            "out=%s", out_path
        )) begin
      $display("FAIL kao_model_run: needs +image=, +rounds= and +out=");
      $finish;
    end
    if (!$value$plusargs("debug=%d", debug)) debug = 0;
    if (!$value$plusargs("esc=%d", esc)) esc = 1;
    if (!$value$plusargs("stream=%d", stream)) stream = 0;
    next_window = '{0, 0};
    errors = 0;
    model = new();
    model.set_esc_enable(esc != 0);

    // Load the image
    if (!read_image_hex(image_path, words)) begin
      $display("FAIL kao_model_run: cannot read %s", image_path);
      $finish;
    end
    code = model.load_image(words, index);
    $display("image %s: code %0d index %0d", image_path, code, index);
    out = $fopen(out_path, "w");
    $fdisplay(out, "// kao_model_run +image=%s +rounds=%s +debug=%0d +esc=%0d", image_path,
              rounds_path, debug, esc);
    $fdisplay(out, "image %0d %0d", code, index);
    if (code != 0) begin
      $fclose(out);
      $display("PASS kao_model_run");
      $finish;
    end

    // Push the stream
    model.start_run();
    fd = $fopen(rounds_path, "r");
    if (fd == 0) begin
      $display("FAIL kao_model_run: cannot read %s", rounds_path);
      $finish;
    end
    beats_pushed = 0;
    line = "";
    while ($fgets(
        line, fd
    ) != 0) begin
      int round_number;
      int basis;
      int final_flag;
      logic [127:0] data;
      if (line.len() < 4 || line.substr(0, 1) == "//") continue;
      if (line.substr(0, 3) == "stop") begin
        model.stop();
        continue;
      end
      if ($sscanf(line, "%d %d %d %h", round_number, basis, final_flag, data) == 4) begin
        model.push_beat(data, round_number[15:0], basis[0], final_flag[0]);
        beats_pushed++;
      end

      // In stream mode, predict each window as soon as it is resolved
      if (stream != 0) predict_ready(model, next_window, debug != 0, 0, errors);
    end
    $fclose(fd);
    if (stream != 0) begin
      $display("predicted while streaming: X %0d, Z %0d windows", next_window[0], next_window[1]);
    end
    model.stop();
    $display("pushed %0d beats, last rounds X %0d Z %0d", beats_pushed, model.last_round[0],
             model.last_round[1]);

    // Predict every window of both bases, then print them basis by basis
    predict_ready(model, next_window, debug != 0, 1, errors);
    for (int b = 0; b < Bases; b++) begin
      int count;
      count = int'(model.window_count(b[0]));
      $fdisplay(out, "windows %0d %0d", b, count);
      for (int k = 0; k < count && k < next_window[b]; k++) begin
        logic [31:0] beats [ $];
        logic [63:0] record[17];
        beats = model.windows[b][k].beats;
        foreach (beats[n]) begin
          int kind;
          kind = (n == 0) ? 0 : ((debug != 0 && (n - 1) % 25 != 0) ? 2 : 1);
          $fdisplay(out, "beat %0d %0d %08h", b, kind, beats[n]);
        end
        $fdisplay(out, "natural %0d %0d %0d %0d %0d", b, k, model.natural_iterations(b[0], k),
                  model.natural_legs(b[0], k), model.solution_count(b[0], k));
        if (model.corr_mode) begin
          $display("correlated basis %0d window %0d: %s %s, weights %0d and %0d", b, k,
                   model.windows[b][k].no_phase2.name(), model.windows[b][k].phase2_outcome.name(),
                   model.windows[b][k].weight_first, model.windows[b][k].weight_second);
        end
        if (model.flips_after_convergence(b[0], k)) begin
          $display("flip_after_converge basis %0d window %0d: %s", b, k, model.extra_flip_text(
                   b[0], k));
        end
        if (beats[0][26]) begin
          model.escalation_record(b[0], k, record);
          line = $sformatf("record %0d %0d", b, k);
          foreach (record[n]) line = {line, $sformatf(" %016h", record[n])};
          $fdisplay(out, "%s", line);
        end
      end
    end
    $fclose(out);
    $display("events: %0d layers, %0d lanes, %0d ties (%0d below 31)", model.event_count("layers"),
             model.event_count("lanes"), model.event_count("ties"), model.event_count(
             "ties_below_max"));
    $display("events: %0d q saturated, %0d q at 127, %0d q clipped, %0d posteriors saturated",
             model.event_count("q_saturated"), model.event_count("q_at_max"), model.event_count(
             "q_clipped"), model.event_count("post_saturated"));
    if (errors == 0) $display("PASS kao_model_run");
    else $display("FAIL kao_model_run");
    $finish;
  end

endmodule
