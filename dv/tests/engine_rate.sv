// Engine rate at full size

localparam int unsigned SteadyIteration = 96;
localparam int unsigned FullLayers = 16;
localparam int unsigned FullBeats = 48;
localparam real EngineBudget = 106.0;

// Layer runs of one context between its passes, and its iteration starts
typedef struct {
  longint unsigned start;
  longint unsigned finish;
} tb_span_t;

typedef struct {
  longint unsigned cycle;
  int unsigned span;
  int unsigned beats;
  int unsigned layers;
  bit first_of_span;
} tb_iteration_t;

// Check that iteration starts are SteadyIteration apart while both contexts run full layers
task automatic check_steady_rate(output int unsigned checked);
  tb_span_t spans[Contexts][$];
  tb_iteration_t iterations[Contexts][$];
  bit in_span[Contexts];
  int unsigned off_rate;
  checked = 0;
  off_rate = 0;
  in_span = '{default: 0};

  // Split the issue log into layer spans and iterations
  foreach (issued[index]) begin
    tb_issue_t beat_now = issued[index];
    int unsigned ctx = beat_now.ctx;
    if (beat_now.kind != BeatLayer) begin
      in_span[ctx] = 0;
      continue;
    end
    if (!in_span[ctx]) begin
      tb_span_t span;
      span.start = beat_now.cycle;
      span.finish = beat_now.cycle;
      spans[ctx].push_back(span);
      in_span[ctx] = 1;
    end
    spans[ctx][$].finish = beat_now.cycle;
    if (beat_now.first && beat_now.iter_first) begin
      tb_iteration_t iteration;
      iteration.cycle = beat_now.cycle;
      iteration.span = spans[ctx].size() - 1;
      iteration.beats = 0;
      iteration.layers = 0;
      iteration.first_of_span = iterations[ctx].size() == 0 ||
          iterations[ctx][$].span != iteration.span;
      iterations[ctx].push_back(iteration);
    end
    if (iterations[ctx].size() != 0 && iterations[ctx][$].span == spans[ctx].size() - 1) begin
      iterations[ctx][$].beats++;
      if (beat_now.first) iterations[ctx][$].layers++;
    end
  end

  // Compare consecutive starts of one span while the other context is in full layers
  for (int unsigned ctx = 0; ctx < Contexts; ctx++) begin
    int unsigned other = ctx ^ 1;
    for (int unsigned index = 0; index + 1 < iterations[ctx].size(); index++) begin
      tb_iteration_t now = iterations[ctx][index];
      tb_iteration_t next = iterations[ctx][index+1];
      bit covered = 0;
      bit other_full = 1;
      if (next.span != now.span || now.first_of_span) continue;
      if (now.beats != FullBeats || now.layers != FullLayers) continue;

      // Skip starts whose interval the other context does not cover from a period before
      foreach (spans[other][span]) begin
        if (spans[other][span].start + SteadyIteration <= now.cycle &&
            spans[other][span].finish >= next.cycle) begin
          covered = 1;
          foreach (iterations[other][position]) begin
            if (iterations[other][position].span != span) continue;
            if (iterations[other][position].cycle + SteadyIteration < now.cycle) continue;
            if (iterations[other][position].cycle > next.cycle) break;
            if (iterations[other][position].layers != FullLayers) other_full = 0;
          end
        end
      end
      if (!covered || !other_full) continue;
      checked++;
      if (next.cycle - now.cycle != SteadyIteration) begin
        off_rate++;
        if (off_rate <= 5) begin
          tb_error($sformatf(
                   "context %0d: iterations start at %0d and %0d, %0d cycles apart with both contexts in their layers, expected %0d",
                   ctx, now.cycle, next.cycle, next.cycle - now.cycle, SteadyIteration));
        end
      end
    end
  end
  tb_note($sformatf("steady state: %0d iteration intervals checked, %0d not %0d cycles",
                    checked, off_rate, SteadyIteration));
  if (checked < 10) tb_error($sformatf("only %0d steady-state iteration intervals found", checked));
endtask

// Full size at 533-cycle pacing: steady state and the engine budget
task automatic test_full_size_rate(bit debug = 0);
  kao_tb_case tcase = open_case("full_size");
  real per_iteration;
  int unsigned checked;
  if (tcase == null) return;
  cfg_debug = debug;
  u_source.pace = RoundCycles;
  tb_note($sformatf("full size in the %s mode at %0d-cycle pacing", mode_name(debug), RoundCycles));
  issue_log_start();
  run_case(tcase);
  issue_log_on = 0;
  tb_note($sformatf("full size: %0d beats issued", issued.size()));

  // Check the steady-state iteration rate
  check_steady_rate(checked);

  // Check engine-active cycles per iteration over both windows
  if (counters[CntIterations] == 0) begin
    tb_error("full size: no iteration counted");
    return;
  end
  per_iteration = 2.0 * real'(counters[CntEngineActive]) / real'(counters[CntIterations]);
  tb_note($sformatf(
          "full size: %0d iterations, %0d engine cycles, %0.1f engine cycles per iteration over both windows (budget %0.0f)",
          counters[CntIterations], counters[CntEngineActive], per_iteration, EngineBudget));
  if (per_iteration > EngineBudget) begin
    tb_error($sformatf("full size: %0.1f engine cycles per iteration exceed the budget of %0.0f",
                       per_iteration, EngineBudget));
  end
endtask
