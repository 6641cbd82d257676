// Check-node unit test

`include "kao_assert.svh"

module kao_cnu_tb;
  import kao_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned DrainCycles = CnuLatency + 2;
  localparam int unsigned ReportLimit = 20;

  // Lane patterns
  localparam int unsigned Patterns = 8;

  typedef enum logic [2:0] {
    PatRandom,
    PatSmall,
    PatTie,
    PatTieSecond,
    PatEqual,
    PatSaturated,
    PatClipped,
    PatZero
  } pattern_e;

  // Slot-valid patterns
  typedef enum int {
    SlotsFull,
    SlotsRandom,
    SlotsSparse,
    SlotsMixed
  } slots_e;

  // Lane-mask patterns
  typedef enum int {
    MaskAll,
    MaskBelowZ,
    MaskRandom
  } mask_e;

  typedef struct {
    string name;
    scale_mode_e mode;
    int param;
    int layers;
    int min_beats;
    int max_beats;
    int weights[Patterns];
    slots_e slots;
    mask_e mask;
    int gap_percent;
    int max_gap;
    bit alternate_ctx;
  } group_t;

  typedef struct {
    int unsigned due;
    int unsigned id;
    string group;
    ctx_t ctx;
    logic [LayerW-1:0] layer;
    int beats;
    int edges;
    cmsg_word_t msg;
    logic [Lanes-1:0] index_known;
  } expect_t;

  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  scale_mode_e scale_mode;
  logic [ScaleW-1:0] scale_param;
  cnu_in_t beat;
  cnu_out_t layer;

  int unsigned cycle;
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned group_checks = 0;
  int unsigned group_errors = 0;
  int unsigned groups_passed = 0;
  int unsigned groups_failed = 0;
  int unsigned layer_id = 0;
  int unsigned undefined_index = 0;
  int unsigned undefined_index_zero = 0;
  int unsigned seed;
  expect_t expected[$];
  expect_t pending[$];
  cnu_in_t plan[$];
  int plan_item[$];

  // Event coverage of the stimulus
  int unsigned seen_tie = 0;
  int unsigned seen_clipped = 0;
  int unsigned seen_saturated = 0;
  int unsigned seen_zero = 0;
  int unsigned seen_single_edge = 0;
  int unsigned seen_no_edge = 0;
  int unsigned seen_masked_lane = 0;
  int unsigned seen_back_to_back = 0;
  int unsigned seen_beats[MaxBeats+1];

  kao_cnu u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .scale_mode_i (scale_mode),
      .scale_param_i(scale_param),
      .beat_i       (beat),
      .layer_o      (layer)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Count cycles from reset release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  `KAO_ASSERT_KNOWN_CLK(OutValidKnown_A, layer.valid, clk, rst_n)

  // Reference check-node computation

  function automatic int scale(scale_mode_e mode, int param, int value);
    if (mode == ScaleOffset) return (value > param) ? value - param : 0;
    return (value * param) / 16;
  endfunction

  function automatic int magnitude(logic [PostW-1:0] value);
    int signed_value;
    signed_value = int'($signed(value));
    if (signed_value < 0) signed_value = -signed_value;
    return (signed_value > int'(MagMax)) ? int'(MagMax) : signed_value;
  endfunction

  function automatic void predict(input cnu_in_t beats[MaxBeats], input int count,
                                  input scale_mode_e mode, input int param, output cmsg_word_t msg,
                                  output logic [Lanes-1:0] index_known);
    for (int lane = 0; lane < Lanes; lane++) begin
      int min1;
      int min2;
      int index;
      bit found;
      bit sign_xor;
      bit in_set[LayerEdges];
      bit sign_bit[LayerEdges];
      int mag[LayerEdges];

      msg[lane] = '0;
      index_known[lane] = 1'b1;
      if (!beats[0].lane_mask[lane]) continue;

      // Gather the unmasked edges
      for (int e = 0; e < LayerEdges; e++) begin
        int b;
        int s;
        b = e / Slots;
        s = e % Slots;
        in_set[e] = (b < count) && beats[b].slot_valid[s];
        mag[e] = in_set[e] ? magnitude(beats[b].q[s][lane]) : 0;
        sign_bit[e] = in_set[e] && beats[b].q[s][lane][PostW-1];
      end

      // Find min1 and its lowest edge
      min1  = int'(MagMax);
      index = 0;
      found = 0;
      for (int e = 0; e < LayerEdges; e++) begin
        if (!in_set[e]) continue;
        if (!found || mag[e] < min1) begin
          min1  = mag[e];
          index = e;
          found = 1;
        end
      end

      // Find min2 without the min1 edge
      min2 = int'(MagMax);
      for (int e = 0; e < LayerEdges; e++) begin
        if (in_set[e] && e != index && mag[e] < min2) min2 = mag[e];
      end

      // Form the signs from the syndrome and the other edges
      sign_xor = beats[0].syndrome[lane];
      for (int e = 0; e < LayerEdges; e++) sign_xor ^= sign_bit[e];
      for (int e = 0; e < LayerEdges; e++) begin
        msg[lane].sign[e] = in_set[e] ? (sign_xor ^ sign_bit[e]) : 1'b0;
      end

      msg[lane].min1 = MagW'(scale(mode, param, min1));
      msg[lane].min2 = MagW'(scale(mode, param, min2));
      msg[lane].index = found ? EdgeW'(index) : '0;
      index_known[lane] = found;
    end
  endfunction

  // Output check, once per cycle

  function automatic void fail(string text);
    errors++;
    group_errors++;
    if (errors <= ReportLimit) $display("FAIL cycle %0d: %s", cycle, text);
  endfunction

  logic [Contexts-1:0] contexts_seen = '0;

  function automatic void compare(expect_t item);
    int lane_errors;
    lane_errors = 0;
    contexts_seen[item.ctx] = 1'b1;
    checks += 2;
    group_checks += 2;
    if (layer.ctx !== item.ctx || layer.layer !== item.layer) begin
      fail($sformatf(
           "layer %0d (%s): ctx %0d layer %0d, expected ctx %0d layer %0d",
           item.id,
           item.group,
           layer.ctx,
           layer.layer,
           item.ctx,
           item.layer
           ));
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      cmsg_t got;
      cmsg_t want;
      bit bad;
      got  = layer.msg[lane];
      want = item.msg[lane];
      bad  = 0;
      checks += 3;
      group_checks += 3;
      if (got.min1 !== want.min1 || got.min2 !== want.min2 || got.sign !== want.sign) bad = 1;
      if (item.index_known[lane]) begin
        checks++;
        group_checks++;
        if (got.index !== want.index) bad = 1;
      end else begin
        undefined_index++;
        if (got.index == '0) undefined_index_zero++;
      end
      if (bad) begin
        lane_errors++;
        fail($sformatf(
             {
               "layer %0d (%s, %0d beats, %0d edges) lane %0d: min1 %0d min2 %0d ",
               "index %0d sign %h, expected min1 %0d min2 %0d index %0d%s sign %h"
             },
             item.id,
             item.group,
             item.beats,
             item.edges,
             lane,
             got.min1,
             got.min2,
             got.index,
             got.sign,
             want.min1,
             want.min2,
             want.index,
             item.index_known[lane] ? "" : " (not compared)",
             want.sign
             ));
      end
    end
  endfunction

  // Compare the output of this cycle with the layer due in it
  function automatic void check_cycle();
    checks++;
    group_checks++;
    if (expected.size() > 0 && expected[0].due == cycle) begin
      if (layer.valid !== 1'b1) begin
        fail($sformatf("layer %0d (%s): no output in its cycle", expected[0].id, expected[0].group
             ));
      end else begin
        compare(expected[0]);
      end
      void'(expected.pop_front());
    end else if (layer.valid !== 1'b0) begin
      fail($sformatf("output valid with no layer due (ctx %0d layer %0d)", layer.ctx, layer.layer));
    end
  endfunction

  // Stimulus

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PostW-1:0] q_of(int value);
    return value[PostW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int with_sign(int size);
    return ($urandom_range(1) != 0) ? -size : size;
  endfunction

  function automatic int pick(int weights[Patterns]);
    int total;
    int draw;
    total = 0;
    foreach (weights[n]) total += weights[n];
    draw = int'($urandom_range(total - 1));
    foreach (weights[n]) begin
      if (draw < weights[n]) return n;
      draw -= weights[n];
    end
    return 0;
  endfunction

  function automatic logic [Slots-1:0] slot_draw(slots_e mode);
    logic [Slots-1:0] bits;
    int choice;
    case (mode)
      SlotsFull:   return '1;
      SlotsRandom: return Slots'($urandom);
      SlotsSparse: begin
        bits = '0;
        for (int n = int'($urandom_range(2)); n > 0; n--) bits[$urandom_range(Slots-1)] = 1'b1;
        return bits;
      end
      default: begin
        choice = int'($urandom_range(4));
        if (choice == 0) return '1;
        if (choice == 1) return '0;
        if (choice == 2) return Slots'(1) << $urandom_range(Slots - 1);
        return Slots'($urandom);
      end
    endcase
  endfunction

  function automatic logic [Lanes-1:0] mask_draw(mask_e mode);
    int z;
    case (mode)
      MaskAll: return '1;
      MaskBelowZ: begin
        z = int'($urandom_range(Lanes - 1, 1));
        return (Lanes'(1) << z) - Lanes'(1);
      end
      default: return {$urandom, $urandom};
    endcase
  endfunction

  // Fill the valid edges of one lane with a pattern
  function automatic void fill_lane(ref cnu_in_t beats[MaxBeats], input int count, input int lane,
                                    input pattern_e pattern);
    int edge_beat[$];
    int edge_slot[$];
    int size;
    int low;
    int first;
    int second;
    for (int b = 0; b < count; b++) begin
      for (int s = 0; s < Slots; s++) begin
        if (beats[b].slot_valid[s]) begin
          edge_beat.push_back(b);
          edge_slot.push_back(s);
        end
      end
    end
    if (edge_beat.size() == 0) return;

    case (pattern)
      PatSmall: begin
        foreach (edge_beat[n])
        beats[edge_beat[n]].q[edge_slot[n]][lane] = q_of(int'($urandom_range(80)) - 40);
      end
      PatTie, PatTieSecond: begin
        low = int'($urandom_range(3) == 0 ? $urandom_range(60, 31) : $urandom_range(30));
        foreach (edge_beat[n]) begin
          beats[edge_beat[n]].q[edge_slot[n]][lane] = q_of(with_sign($urandom_range(127, low + 1)));
        end
        first = int'($urandom_range(edge_beat.size() - 1));
        second = int'($urandom_range(edge_beat.size() - 1));
        beats[edge_beat[first]].q[edge_slot[first]][lane] = q_of(with_sign(low));
        beats[edge_beat[second]].q[edge_slot[second]][lane] = q_of(with_sign(low));
        if (pattern == PatTieSecond && edge_beat.size() >= 3 && low > 0) begin
          // Make one lower edge so the tie moves to min2
          first = int'($urandom_range(edge_beat.size() - 1));
          if (beats[edge_beat[first]].q[edge_slot[first]][lane] != q_of(
                  low
              ) && beats[edge_beat[first]].q[edge_slot[first]][lane] != q_of(
                  -low
              )) begin
            beats[edge_beat[first]].q[edge_slot[first]][lane] =
                q_of(with_sign($urandom_range(low - 1)));
          end
        end
      end
      PatEqual: begin
        size = int'($urandom_range(1) != 0 ? $urandom_range(31) : $urandom_range(127, 32));
        foreach (edge_beat[n]) beats[edge_beat[n]].q[edge_slot[n]][lane] = q_of(with_sign(size));
      end
      PatSaturated: begin
        foreach (edge_beat[n]) beats[edge_beat[n]].q[edge_slot[n]][lane] = q_of(with_sign(127));
        if ($urandom_range(2) == 0) begin
          first = int'($urandom_range(edge_beat.size() - 1));
          beats[edge_beat[first]].q[edge_slot[first]][lane] = q_of(with_sign($urandom_range(40)));
        end
      end
      PatClipped: begin
        foreach (edge_beat[n]) begin
          beats[edge_beat[n]].q[edge_slot[n]][lane] = q_of(with_sign($urandom_range(127, 32)));
        end
      end
      PatZero: begin
        foreach (edge_beat[n]) begin
          beats[edge_beat[n]].q[edge_slot[n]][lane] = ($urandom_range(1) != 0) ? q_of(0) :
              q_of(with_sign($urandom_range(127)));
        end
      end
      default: begin
        foreach (edge_beat[n]) begin
          beats[edge_beat[n]].q[edge_slot[n]][lane] = q_of(with_sign($urandom_range(127)));
        end
      end
    endcase
  endfunction

  // Count what one layer exercises
  function automatic void tally(cnu_in_t beats[MaxBeats], int count);
    seen_beats[count]++;
    for (int lane = 0; lane < Lanes; lane++) begin
      int mags[$];
      if (!beats[0].lane_mask[lane]) begin
        seen_masked_lane++;
        continue;
      end
      for (int b = 0; b < count; b++) begin
        for (int s = 0; s < Slots; s++) begin
          int value;
          if (!beats[b].slot_valid[s]) continue;
          value = int'($signed(beats[b].q[s][lane]));
          mags.push_back(magnitude(beats[b].q[s][lane]));
          if (value == 127 || value == -127) seen_saturated++;
          else if (value > 31 || value < -31) seen_clipped++;
          if (value == 0) seen_zero++;
        end
      end
      if (mags.size() == 0) seen_no_edge++;
      if (mags.size() == 1) seen_single_edge++;
      if (mags.size() >= 2) begin
        mags.sort();
        if (mags[0] == mags[1]) seen_tie++;
      end
    end
  endfunction

  // Random fields with valid low
  function automatic cnu_in_t garbage();
    cnu_in_t value;
    value.valid = 1'b0;
    value.first = 1'($urandom);
    value.last = 1'($urandom);
    value.ctx = CtxW'($urandom);
    value.layer = LayerW'($urandom);
    value.beat = BeatW'($urandom);
    value.slot_valid = Slots'($urandom);
    value.lane_mask = {$urandom, $urandom};
    value.syndrome = {$urandom, $urandom};
    for (int s = 0; s < Slots; s++) begin
      for (int lane = 0; lane < Lanes; lane++) value.q[s][lane] = PostW'($urandom);
    end
    return value;
  endfunction

  // Append one layer to the plan and its prediction to the pending list
  function automatic void plan_layer(group_t group, ctx_t ctx);
    cnu_in_t beats[MaxBeats];
    int count;
    int edges;
    logic [Lanes-1:0] lane_mask;
    logic [Lanes-1:0] syndrome;
    logic [LayerW-1:0] layer_index;
    expect_t item;

    count = int'($urandom_range(group.max_beats, group.min_beats));
    lane_mask = mask_draw(group.mask);
    syndrome = {$urandom, $urandom};
    layer_index = LayerW'($urandom);

    // Build the beats with garbage in masked slots and lanes
    edges = 0;
    for (int b = 0; b < int'(MaxBeats); b++) begin
      beats[b] = garbage();
      beats[b].valid = 1'b1;
      beats[b].first = (b == 0);
      beats[b].last = (b == count - 1);
      beats[b].ctx = ctx;
      beats[b].layer = layer_index;
      beats[b].beat = BeatW'(b);
      beats[b].slot_valid = slot_draw(group.slots);
      beats[b].lane_mask = lane_mask;
      beats[b].syndrome = syndrome;
      if (b < count) edges += $countones(beats[b].slot_valid);
    end
    for (int lane = 0; lane < int'(Lanes); lane++) begin
      fill_lane(beats, count, lane, pattern_e'(pick(group.weights)));
    end

    predict(beats, count, group.mode, group.param, item.msg, item.index_known);
    tally(beats, count);
    item.due = 0;
    item.id = layer_id++;
    item.group = group.name;
    item.ctx = ctx;
    item.layer = layer_index;
    item.beats = count;
    item.edges = edges;
    for (int b = 0; b < count; b++) begin
      plan.push_back(beats[b]);
      plan_item.push_back((b == count - 1) ? int'(pending.size()) : -1);
    end
    pending.push_back(item);
  endfunction

  function automatic void plan_idle(int cycles);
    for (int n = 0; n < cycles; n++) begin
      plan.push_back(garbage());
      plan_item.push_back(-1);
    end
  endfunction

  // Plan a whole group, then drive it one beat per cycle
  task automatic run_group(group_t group);
    ctx_t ctx;
    bit   gap_before;
    group_checks = 0;
    group_errors = 0;
    plan = {};
    plan_item = {};
    pending = {};

    ctx = CtxW'($urandom_range(Contexts - 1));
    gap_before = 1;
    for (int n = 0; n < group.layers; n++) begin
      if (int'($urandom_range(99)) < group.gap_percent) begin
        plan_idle(int'($urandom_range(group.max_gap, 1)));
        gap_before = 1;
      end else begin
        if (!gap_before) seen_back_to_back++;
        gap_before = 0;
      end
      plan_layer(group, ctx);
      ctx = group.alternate_ctx ? CtxW'((int'(ctx) + 1) % Contexts) :
          CtxW'($urandom_range(Contexts - 1));
    end
    plan_idle(int'(DrainCycles));

    // The scaling inputs change only while the pipeline is empty
    scale_mode  = group.mode;
    scale_param = ScaleW'(group.param);
    foreach (plan[n]) begin
      @(negedge clk);
      check_cycle();
      beat = plan[n];
      if (plan_item[n] >= 0) begin
        pending[plan_item[n]].due = cycle + CnuLatency;
        expected.push_back(pending[plan_item[n]]);
      end
    end
    @(negedge clk);
    check_cycle();
    if (expected.size() != 0) fail($sformatf("%0d layers never appeared", expected.size()));
    expected = {};

    if (group_checks == 0) fail($sformatf("group %s checked nothing", group.name));
    if (group_errors == 0) begin
      groups_passed++;
      $display("PASS %s: %0d layers, %0d checks", group.name, group.layers, group_checks);
    end else begin
      groups_failed++;
      $display("FAIL %s: %0d of %0d checks failed", group.name, group_errors, group_checks);
    end
  endtask

  function automatic group_t make_group(string name, scale_mode_e mode, int param, int layers);
    group_t group;
    group.name = name;
    group.mode = mode;
    group.param = param;
    group.layers = layers;
    group.min_beats = 1;
    group.max_beats = int'(MaxBeats);
    group.weights = '{4, 3, 2, 1, 1, 1, 1, 1};
    group.slots = SlotsRandom;
    group.mask = MaskAll;
    group.gap_percent = 30;
    group.max_gap = 4;
    group.alternate_ctx = 1;
    return group;
  endfunction

  function automatic group_t only(group_t group, pattern_e pattern);
    foreach (group.weights[n]) group.weights[n] = (n == int'(pattern)) ? 1 : 0;
    return group;
  endfunction

  // Directed groups, then random groups over every scaling value
  function automatic void plan_groups(ref group_t groups[$], input int layers);
    group_t group;
    groups = {};

    group  = make_group("idle after reset", ScaleOffset, 0, 0);
    groups.push_back(group);

    group = make_group("one beat, offset beta 0", ScaleOffset, 0, 60);
    group.max_beats = 1;
    group.gap_percent = 0;
    groups.push_back(group);

    groups.push_back(only(make_group("ties min1 = min2", ScaleOffset, 0, 80), PatTie));

    group = only(make_group("tie in min2 below a unique min1", ScaleOffset, 0, 60), PatTieSecond);
    group.slots = SlotsFull;
    groups.push_back(group);

    groups.push_back(only(make_group("all magnitudes equal", ScaleOffset, 0, 60), PatEqual));
    groups.push_back(only(make_group("saturated q", ScaleOffset, 0, 60), PatSaturated));
    groups.push_back(only(make_group("clipped q", ScaleOffset, 3, 60), PatClipped));
    groups.push_back(only(make_group("zero q", ScaleOffset, 1, 60), PatZero));

    group = make_group("offset beta 7", ScaleOffset, 7, 80);
    group.weights[PatSmall] = 8;
    groups.push_back(group);

    groups.push_back(make_group("normalized k 8", ScaleNormalized, 8, 80));
    groups.push_back(make_group("normalized k 16", ScaleNormalized, 16, 80));

    group = make_group("lanes above Z", ScaleNormalized, 12, 80);
    group.mask = MaskBelowZ;
    groups.push_back(group);

    group = make_group("random lane mask", ScaleOffset, 2, 40);
    group.mask = MaskRandom;
    groups.push_back(group);

    group = make_group("masked slots and empty lanes", ScaleOffset, 1, 120);
    group.slots = SlotsSparse;
    groups.push_back(group);

    group = make_group("mixed slot masks", ScaleNormalized, 13, 120);
    group.slots = SlotsMixed;
    groups.push_back(group);

    group = make_group("full slots, four beats", ScaleOffset, 1, 60);
    group.slots = SlotsFull;
    group.min_beats = 4;
    groups.push_back(group);

    group = make_group("back to back, alternating contexts", ScaleOffset, 1, 200);
    group.gap_percent = 0;
    groups.push_back(group);

    group = make_group("back to back, random contexts", ScaleNormalized, 11, 200);
    group.gap_percent = 5;
    group.alternate_ctx = 0;
    groups.push_back(group);

    for (int beta = 0; beta <= 7; beta++) begin
      group = make_group($sformatf("random, offset beta %0d", beta), ScaleOffset, beta, layers / 4);
      group.slots = SlotsMixed;
      group.mask = (beta % 2 == 0) ? MaskAll : MaskBelowZ;
      groups.push_back(group);
    end
    for (int k = 8; k <= 16; k++) begin
      group = make_group($sformatf("random, normalized k %0d", k), ScaleNormalized, k, layers / 4);
      group.slots = (k % 2 == 0) ? SlotsRandom : SlotsMixed;
      group.alternate_ctx = (k % 3 != 0);
      groups.push_back(group);
    end

    group = make_group("random, long run", ScaleOffset, 1, layers);
    group.slots = SlotsMixed;
    group.mask = MaskBelowZ;
    groups.push_back(group);
  endfunction

  initial begin
    group_t groups[$];
    int layers;
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("layers=%d", layers)) layers = 400;
    void'($urandom(seed));
    $display("kao_cnu_tb: seed %0d, %0d layers per random group", seed, layers);
    foreach (seen_beats[n]) seen_beats[n] = 0;

    // Hold reset with random fields and valid low, as a reset upstream stage drives it
    scale_mode  = ScaleOffset;
    scale_param = '0;
    for (int n = 0; n < int'(ResetCycles); n++) begin
      @(negedge clk);
      beat = garbage();
      checks++;
      if (layer.valid !== 1'b0) fail("output valid during reset");
    end
    @(negedge clk);
    beat  = garbage();
    rst_n = 1'b1;

    plan_groups(groups, layers);
    foreach (groups[n]) run_group(groups[n]);

    // Report
    $display("stimulus: beats per layer 1:%0d 2:%0d 3:%0d 4:%0d, %0d back-to-back layers",
             seen_beats[1], seen_beats[2], seen_beats[3], seen_beats[4], seen_back_to_back);
    $display("stimulus: %0d lanes with a min1 tie, %0d clipped and %0d saturated q, %0d zero q",
             seen_tie, seen_clipped, seen_saturated, seen_zero);
    $display("stimulus: %0d single-edge lanes, %0d lanes without edges, %0d masked lanes",
             seen_single_edge, seen_no_edge, seen_masked_lane);
    $display(
        "index not compared in %0d lanes without an unmasked edge (not defined), %0d of them 0",
        undefined_index, undefined_index_zero);
    if (seen_tie == 0 || seen_clipped == 0 || seen_saturated == 0 || seen_zero == 0 ||
        seen_single_edge == 0 || seen_no_edge == 0 || seen_masked_lane == 0 ||
        seen_back_to_back == 0) begin
      fail("a stimulus class was never driven");
    end
    for (int n = 1; n <= int'(MaxBeats); n++) begin
      if (seen_beats[n] == 0) fail($sformatf("no layer of %0d beats was driven", n));
    end
    $display("stimulus: layers of contexts %b compared", contexts_seen);
    if (contexts_seen != '1) fail("a context never had a layer compared");
    if (errors == 0 && checks > 0 && groups_failed == 0) $display("PASS kao_cnu_tb");
    else $display("FAIL kao_cnu_tb");
    $display("%0d passed, %0d failed", checks - errors, errors);
    $display("%0d groups passed, %0d groups failed", groups_passed, groups_failed);
    $finish;
  end

  // Watchdog, about twenty times the normal run
  initial begin
    longint unsigned limit_ns = 2400;
    void'($value$plusargs("watchdog_ns=%d", limit_ns));
    repeat (limit_ns) #1ns;
    $display("FAIL kao_cnu_tb: watchdog after %0d ns", limit_ns);
    $fatal(1, "watchdog");
  end

endmodule
