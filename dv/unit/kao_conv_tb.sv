// Convergence unit test

`include "kao_assert.svh"

module kao_conv_tb;
  import kao_pkg::*;

  localparam int unsigned Cycles = 60000;
  localparam int unsigned Horizon = Cycles + 64;
  localparam int unsigned ParityStage = StageCnuBeat;
  localparam int unsigned PassBeats = Cols;

  logic clk;
  logic rst_n;

  parity_ev_t parity;
  write_ev_t write;
  logic verdict_valid;
  ctx_t verdict_ctx;
  logic verdict_converged;
  logic [ScoreW-1:0] verdict_score;
  logic [Contexts-1:0] drop;
  window_t [Contexts-1:0] win;
  logic [Contexts-1:0][WinRounds-1:0] round_nonzero;
  logic [Contexts-1:0] skip;

  kao_conv u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .parity_i           (parity),
      .write_i            (write),
      .verdict_valid_o    (verdict_valid),
      .verdict_ctx_o      (verdict_ctx),
      .verdict_converged_o(verdict_converged),
      .verdict_score_o    (verdict_score),
      .drop_o             (drop),
      .win_i              (win),
      .round_nonzero_i    (round_nonzero),
      .skip_o             (skip)
  );

  // Event timeline, each event tagged with its iteration
  parity_ev_t parity_line[Horizon];
  write_ev_t write_line[Horizon];
  int parity_iteration[Horizon];
  int write_iteration[Horizon];

  // Expected outputs in the cycle after each event cycle
  logic expect_valid[Horizon];
  ctx_t expect_ctx[Horizon];
  logic expect_converged[Horizon];
  int expect_score[Horizon];
  logic [Contexts-1:0] expect_drop[Horizon];

  // Iteration bookkeeping of the model
  logic iteration_fail[int];
  logic iteration_flip[int];
  logic iteration_clean[int];
  int iteration_score[int];

  int unsigned write_delay;
  int unsigned errors;
  int unsigned checks;
  int unsigned verdicts;
  int unsigned converged_verdicts;
  int unsigned suppressed;
  int unsigned abandoned;
  int unsigned max_score;
  int unsigned zero_scores;
  int unsigned context_verdicts[Contexts];
  int unsigned context_drops[Contexts];
  int unsigned seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("FAIL kao_conv_tb at %0t: %s", $time, what);
    end
  endtask

  // Issue program of both contexts under the scheduling rules
  task automatic build_timeline();
    int unsigned cycle;
    int next_iteration;
    int iteration[Contexts];
    int leg_iterations[Contexts];
    int layers_left[Contexts];
    int last_issue[Contexts];
    int iteration_end[Contexts][2];
    logic tag[Contexts];
    logic need_pass[Contexts];
    logic new_leg[Contexts];
    logic abandon_next[Contexts];
    int abandon_after[Contexts];
    int last_verdict[Contexts];

    next_iteration = 0;
    for (int ctx = 0; ctx < Contexts; ctx++) begin
      need_pass[ctx] = 1'b1;
      new_leg[ctx] = 1'b1;
      abandon_next[ctx] = 1'b0;
      abandon_after[ctx] = 0;
      last_verdict[ctx] = -100;
      last_issue[ctx] = -100;
      iteration_end[ctx][0] = -100;
      iteration_end[ctx][1] = -100;
      layers_left[ctx] = 0;
      leg_iterations[ctx] = 0;
      tag[ctx] = 1'b0;
      iteration[ctx] = -1;
    end
    for (int unsigned time_index = 0; time_index < Horizon; time_index++) begin
      parity_line[time_index] = '0;
      write_line[time_index]  = '0;
    end

    cycle = 4;
    while (cycle + PassBeats + MaxBeats + write_delay + 2 < Cycles) begin
      automatic int ctx = $urandom_range(0, Contexts - 1);
      automatic int start_time = int'(cycle);

      if ($urandom_range(0, 5) == 0) begin
        cycle += $urandom_range(1, 6);
        continue;
      end

      if (need_pass[ctx]) begin
        // Passes wait for the verdict of the last whole iteration, not for the abandoned one
        if (start_time <= last_verdict[ctx]) begin
          cycle++;
          continue;
        end
        for (int unsigned beat = 0; beat < PassBeats; beat++) begin
          write_ev_t event_write;
          event_write = '0;
          event_write.valid = 1'b1;
          event_write.ctx = CtxW'(ctx);
          event_write.kind = (beat == 0 || $urandom_range(0, 3) != 0) ? BeatInject : BeatSolve;
          event_write.flip = 1'($urandom_range(0, 1));
          write_line[cycle+write_delay] = event_write;
          last_issue[ctx] = int'(cycle);
          cycle++;
        end
        need_pass[ctx] = 1'b0;
        new_leg[ctx] = 1'b1;
        leg_iterations[ctx] = $urandom_range(1, 7);
        continue;
      end

      // Open an iteration two verdicts after its namesake
      if (layers_left[ctx] == 0) begin
        // Every leg starts with tag 0, as the sequencer counts iterations per leg
        automatic logic next_tag = new_leg[ctx] ? 1'b0 : ~tag[ctx];
        if (start_time <= iteration_end[ctx][next_tag] + int'(write_delay)) begin
          cycle++;
          continue;
        end
        tag[ctx] = next_tag;
        iteration[ctx] = next_iteration;
        iteration_clean[next_iteration] = $urandom_range(0, 2) != 0;
        next_iteration++;
        layers_left[ctx] = $urandom_range(1, 6);
        new_leg[ctx] = 1'b0;
        abandon_after[ctx] = 0;
        if (abandon_next[ctx]) begin
          layers_left[ctx]   = $urandom_range(2, 6);
          abandon_after[ctx] = $urandom_range(1, layers_left[ctx] - 1);
          abandon_next[ctx]  = 1'b0;
        end
      end

      // One layer of consecutive beats
      begin
        automatic int unsigned beats = $urandom_range(1, MaxBeats);
        automatic logic clean = iteration_clean[iteration[ctx]];
        automatic logic [Lanes-1:0] running = '0;
        for (int unsigned beat = 0; beat < beats; beat++) begin
          parity_ev_t event_parity;
          write_ev_t  event_write;
          event_parity = '0;
          event_parity.valid = 1'b1;
          event_parity.ctx = CtxW'(ctx);
          event_parity.first = beat == 0;
          event_parity.last = beat == beats - 1;
          event_parity.iter_tag = tag[ctx];
          if (clean && beat == beats - 1) begin
            // Cancel the earlier beats so the layer holds
            event_parity.parity = running;
          end else if (clean || $urandom_range(0, 1) == 0) begin
            event_parity.parity = {$urandom, $urandom};
          end else begin
            event_parity.parity = Lanes'(1) << $urandom_range(0, Lanes - 1);
          end
          if (!clean && beat == beats - 1 && $urandom_range(0, 2) == 0) begin
            event_parity.parity = running;
          end
          running ^= event_parity.parity;

          event_write = '0;
          event_write.valid = 1'b1;
          event_write.ctx = CtxW'(ctx);
          event_write.kind = BeatLayer;
          event_write.iter_tag = tag[ctx];
          event_write.flip = clean ? 1'b0 : 1'($urandom_range(0, 4) == 0);
          event_write.iter_last = layers_left[ctx] == 1 && beat == beats - 1;

          parity_line[cycle+ParityStage] = event_parity;
          parity_iteration[cycle+ParityStage] = iteration[ctx];
          write_line[cycle+write_delay] = event_write;
          write_iteration[cycle+write_delay] = iteration[ctx];
          last_issue[ctx] = int'(cycle);
          cycle++;
        end
        layers_left[ctx]--;
        if (abandon_after[ctx] > 0) begin
          // Abandon the iteration issued ahead of a converged verdict and start a pass
          abandon_after[ctx]--;
          if (abandon_after[ctx] == 0) begin
            abandoned++;
            layers_left[ctx] = 0;
            need_pass[ctx]   = 1'b1;
          end
        end else if (layers_left[ctx] == 0) begin
          iteration_end[ctx][tag[ctx]] = last_issue[ctx];
          last_verdict[ctx] = last_issue[ctx] + int'(write_delay);
          leg_iterations[ctx]--;
          if (leg_iterations[ctx] == 0) begin
            need_pass[ctx] = 1'b1;
          end else if (clean && $urandom_range(0, 2) == 0) begin
            abandon_next[ctx] = 1'b1;
          end
        end
      end
    end
  endtask

  // Reference verdicts from per-iteration bookkeeping
  task automatic build_expectation();
    logic [Lanes-1:0] layer_parity;
    logic [Contexts-1:0] drop_model;
    layer_parity = '0;
    drop_model   = '0;
    for (int unsigned time_index = 0; time_index < Horizon; time_index++) begin
      parity_ev_t event_parity;
      write_ev_t  event_write;
      event_parity = parity_line[time_index];
      event_write = write_line[time_index];
      expect_valid[time_index] = 1'b0;
      expect_ctx[time_index] = '0;
      expect_converged[time_index] = 1'b0;
      expect_score[time_index] = 0;

      if (event_parity.valid) begin
        automatic int id = parity_iteration[time_index];
        if (!iteration_fail.exists(id)) begin
          iteration_fail[id]  = 1'b0;
          iteration_flip[id]  = 1'b0;
          iteration_score[id] = 0;
        end
        layer_parity = (event_parity.first ? '0 : layer_parity) ^ event_parity.parity;
        if (event_parity.last && layer_parity != '0) begin
          iteration_fail[id] = 1'b1;
        end
        if (event_parity.last) begin
          iteration_score[id] += $countones(layer_parity);
        end
      end

      if (event_write.valid && event_write.kind == BeatLayer) begin
        automatic int id = write_iteration[time_index];
        if (event_write.flip) begin
          iteration_flip[id] = 1'b1;
        end
        if (event_write.iter_last && !drop_model[event_write.ctx]) begin
          expect_valid[time_index] = 1'b1;
          expect_ctx[time_index] = event_write.ctx;
          expect_converged[time_index] = !iteration_fail[id] && !iteration_flip[id];
          expect_score[time_index] = iteration_score[id];
          if (expect_converged[time_index]) begin
            drop_model[event_write.ctx] = 1'b1;
          end
        end
      end
      if (event_write.valid && event_write.kind == BeatInject) begin
        drop_model[event_write.ctx] = 1'b0;
      end
      expect_drop[time_index] = drop_model;
    end
  endtask

  // Skip decision against a direct count of held rounds
  task automatic check_skip();
    for (int unsigned trial = 0; trial < 2000; trial++) begin
      for (int ctx = 0; ctx < Contexts; ctx++) begin
        win[ctx] = window_t'({$urandom, $urandom});
        win[ctx].rounds = (WinRoundW + 1)'($urandom_range(1, WinRounds));
        round_nonzero[ctx] = WinRounds'(1) << $urandom_range(0, WinRounds - 1);
        if ($urandom_range(0, 1) == 0) begin
          round_nonzero[ctx] = 8'($urandom) & 8'($urandom);
        end
      end
      #1;
      for (int ctx = 0; ctx < Contexts; ctx++) begin
        automatic logic expected = 1'b1;
        for (int unsigned round = 0; round < int'(win[ctx].rounds); round++) begin
          if (round_nonzero[ctx][round]) begin
            expected = 1'b0;
          end
        end
        checks++;
        if (skip[ctx] !== expected) begin
          fail($sformatf(
               "skip %0d for rounds %0d nonzero %b", skip[ctx], win[ctx].rounds, round_nonzero[ctx]
               ));
        end
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    verdicts = 0;
    converged_verdicts = 0;
    suppressed = 0;
    abandoned = 0;
    max_score = 0;
    zero_scores = 0;
    context_verdicts = '{default: 0};
    context_drops = '{default: 0};
    write_delay = $urandom_range(MaxBeats + 9 + 1, WriteLatencyMax);
    rst_n = 1'b0;
    parity = '0;
    write = '0;
    win = '0;
    round_nonzero = '0;
    $display("kao_conv_tb: seed %0d, W = %0d, %0d cycles", seed, write_delay, Cycles);

    build_timeline();
    build_expectation();
    $display("kao_conv_tb: timeline built, %0d iterations abandoned", abandoned);

    check_skip();
    $display("kao_conv_tb: skip checked, %0d errors", errors);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Drive the events and compare the registered outputs a cycle later
    for (int unsigned time_index = 0; time_index < Horizon; time_index++) begin
      @(negedge clk);
      if (time_index > 0) begin
        checks++;
        if (verdict_valid !== expect_valid[time_index-1] ||
            (expect_valid[time_index-1] && (verdict_ctx !== expect_ctx[time_index-1] ||
             verdict_converged !== expect_converged[time_index-1] ||
             int'(verdict_score) != expect_score[time_index-1])) ||
            drop !== expect_drop[time_index-1]) begin
          fail($sformatf(
               "cycle %0d: verdict %0d ctx %0d converged %0d score %0d drop %b, expected %0d %0d %0d %0d %b",
               time_index - 1,
               verdict_valid,
               verdict_ctx,
               verdict_converged,
               verdict_score,
               drop,
               expect_valid[time_index-1],
               expect_ctx[time_index-1],
               expect_converged[time_index-1],
               expect_score[time_index-1],
               expect_drop[time_index-1]
               ));
        end
        if (expect_valid[time_index-1]) begin
          verdicts++;
          context_verdicts[expect_ctx[time_index-1]]++;
          if (expect_converged[time_index-1]) context_drops[expect_ctx[time_index-1]]++;
          converged_verdicts += expect_converged[time_index-1] ? 1 : 0;
          if (expect_score[time_index-1] > int'(max_score)) begin
            max_score = expect_score[time_index-1];
          end
          if (!expect_converged[time_index-1] && expect_score[time_index-1] == 0) begin
            zero_scores++;
          end
        end else if (write_line[time_index-1].valid && write_line[time_index-1].iter_last) begin
          suppressed++;
        end
      end
      parity = parity_line[time_index];
      write  = write_line[time_index];
      if (time_index % 20000 == 0) begin
        $display("kao_conv_tb: cycle %0d, %0d verdicts, %0d errors", time_index, verdicts, errors);
      end
    end

    // Require scores above one layer and unconverged verdicts that fail only on flips
    if (verdicts < 100 || converged_verdicts < 20 || suppressed < 10 || abandoned < 20 ||
        max_score <= Lanes || zero_scores < 5) begin
      fail($sformatf(
           "weak stimulus: %0d verdicts, %0d converged, %0d suppressed, %0d abandoned, score up to %0d, %0d zero",
           verdicts,
           converged_verdicts,
           suppressed,
           abandoned,
           max_score,
           zero_scores
           ));
    end
    for (int ctx = 0; ctx < Contexts; ctx++) begin
      $display("kao_conv_tb: context %0d, %0d verdicts, %0d converged", ctx,
               context_verdicts[ctx], context_drops[ctx]);
      if (context_verdicts[ctx] < 10 || context_drops[ctx] < 2) begin
        fail($sformatf("weak stimulus for context %0d", ctx));
      end
    end
    if (errors != 0) begin
      $display("FAIL kao_conv_tb: %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
    $display(
        "PASS kao_conv_tb: %0d checks, %0d verdicts (%0d converged), %0d suppressed, score up to %0d",
        checks, verdicts, converged_verdicts, suppressed, max_score);
    $finish;
  end

  // Watchdog, about twenty times the normal run
  initial begin
    longint unsigned limit_ns = 12000;
    void'($value$plusargs("watchdog_ns=%d", limit_ns));
    repeat (limit_ns) #1ns;
    $display("FAIL kao_conv_tb: watchdog after %0d ns", limit_ns);
    $fatal(1, "watchdog");
  end

endmodule
