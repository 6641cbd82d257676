// Posterior datapath unit test

`include "kao_assert.svh"

module kao_post_tb;
  import kao_pkg::*;

  localparam int unsigned LayersPerCtx = 4;
  localparam int unsigned Configs = 7;
  localparam int unsigned DirectedConfig = Configs - 1;
  localparam int unsigned CycleLimit = 4000 * Blocks;
  localparam int unsigned Beta = 1;
  localparam int unsigned ReportLimit = 10;

  // Store words, even parity per 64 data bits above the data
  localparam int unsigned ParitySegmentW = 64;
  localparam int unsigned BankWordW = PostWordW + PostWordW / ParitySegmentW;
  localparam int unsigned LinePostDataW = Slots * Lanes * PostW;
  localparam int unsigned LinePostParityW = LinePostDataW / ParitySegmentW;
  localparam int unsigned LineMsgDataW = Lanes * (2 * MagW + EdgeW + Slots);
  localparam int unsigned LineMsgParityW = (LineMsgDataW + ParitySegmentW - 1) / ParitySegmentW;
  localparam int unsigned FlipW = LinePostDataW + LinePostParityW;

  // Report delays after the issue cycle, W is added for the line stores
  localparam int unsigned BankReportStage = 3;
  localparam int unsigned LineAddrOffset = 2;

  // One job of the beat stream: a layer or a 12-beat pass
  typedef struct packed {
    beat_kind_e kind;
    logic [1:0] layer;
    logic zero_msg;
    logic iter_last;
    logic iter_tag;
    logic restart;
    logic [SetW-1:0] set;
    logic fallback;
    logic corr;
    logic drop;
    logic hand_check;
  } job_t;

  typedef struct packed {
    logic [BeatCountW-1:0] beats;
    slot_t [MaxBeats-1:0][Slots-1:0] slot;
  } layer_def_t;

  logic clk;
  logic rst_n;
  geom_t [Bases-1:0] geom;
  logic [BeatCountW-1:0] max_beats;
  beat_t beat;
  logic syn_rd;
  ctx_t syn_rd_ctx;
  logic [LayerW-1:0] syn_rd_layer;
  logic [Lanes-1:0] syn_rd_data;
  cmsg_word_t msg_rd_data;
  logic [PriorWordW-1:0] inj_prior;
  logic [PriorWordW-1:0] inj_prior1;
  logic [Slots-1:0][Lanes-1:0] inj_cond;
  logic [StrengthWordW-1:0] inj_strength;
  cnu_in_t cnu_in;
  cnu_out_t cnu_out;
  parity_ev_t parity_ev;
  write_ev_t write_ev;
  logic [Contexts-1:0] drop;
  hard_beat_t hard_beat;
  logic [Blocks-1:0][4:0] sram_post;
  logic [Blocks-1:0][1:0] sram_msg;
  ecc_report_t post_report;
  ecc_report_t msg_report;
  logic [Contexts-1:0] post_store_err;
  logic [Contexts-1:0] msg_store_err;
  logic msg_store_err_tag;

  kao_post u_post (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .geom_i        (geom),
      .max_beats_i   (max_beats),
      .beat_i        (beat),
      .syn_rd_o      (syn_rd),
      .syn_rd_ctx_o  (syn_rd_ctx),
      .syn_rd_layer_o(syn_rd_layer),
      .syn_rd_data_i (syn_rd_data),
      .msg_rd_data_i (msg_rd_data),
      .inj_prior_i   (inj_prior),
      .inj_prior1_i  (inj_prior1),
      .inj_cond_i    (inj_cond),
      .inj_strength_i(inj_strength),
      .cnu_o         (cnu_in),
      .cnu_i         (cnu_out),
      .parity_o      (parity_ev),
      .write_o       (write_ev),
      .drop_i        (drop),
      .hard_o        (hard_beat),
      .ecc_o         (post_report),
      .store_err_o   (post_store_err),
      .sram_access_o (sram_post)
  );

  kao_msg u_msg (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .beat_i         (beat),
      .rd_data_o      (msg_rd_data),
      .wr_i           (cnu_out),
      .ecc_o          (msg_report),
      .store_err_o    (msg_store_err),
      .store_err_tag_o(msg_store_err_tag),
      .sram_access_o  (sram_msg)
  );

  // Reference state
  int ref_post[Contexts][Slots][Cols][Lanes];
  bit exists[Contexts][Slots][Cols];
  logic [PriorWordW-1:0] prior_word[Contexts][Cols];
  logic [PriorWordW-1:0] prior1_word[Contexts][Cols];
  logic [Slots-1:0][Lanes-1:0] cond_word[Contexts][Cols];
  logic [StrengthWordW-1:0] strength_word[Contexts][StrengthSets][Cols];
  logic [Lanes-1:0] syndrome[Contexts][Layers];
  cmsg_word_t stored_msg[Contexts][Layers];
  layer_def_t layer_def[Contexts][LayersPerCtx];
  int size_z[Contexts];
  int size_l[Contexts];
  int size_m[Contexts];
  int write_done[Contexts][Slots][Cols];
  int ctx_done[Contexts];
  int write_latency_cycles;

  // Flipped bits of every bank word, cleared when the word is written
  logic [BankWordW-1:0] bank_mask[Contexts][Slots][Cols];
  bit fault_config;

  // Flips waiting for their cycle, applied one time unit after its clock edge
  typedef enum int {
    FlipBank,
    FlipLinePost,
    FlipLineMsg
  } flip_store_e;

  typedef struct {
    int due;
    flip_store_e store;
    int slot;
    int address;
    logic [FlipW-1:0] mask;
  } flip_t;

  flip_t pending_flips[$];
  int now_cycle;

  // Expected read reports of kao_post by cycle, with the rank of the word described
  ecc_report_t exp_report[int];
  logic [Contexts-1:0] exp_store_err[int];
  int exp_rank[int];

  int unsigned bank_flips;
  int unsigned silent_flips;
  int unsigned data_flips;
  int unsigned line_post_flips;
  int unsigned line_msg_flips;
  int unsigned dropped_line_flips;
  int unsigned failing_reads[store_e];
  int unsigned report_cycles;
  int unsigned multi_reports;
  logic [Contexts-1:0] flagged_contexts;

  // Expected outputs by cycle, and driven inputs by cycle
  cnu_in_t exp_cnu[int];
  parity_ev_t exp_parity[int];
  write_ev_t exp_write[int];
  hard_beat_t exp_hard[int];
  int exp_access[int];
  logic [Blocks-1:0] counted_blocks;
  logic [Contexts-1:0] reported_contexts;
  cnu_out_t cnu_at[int];
  logic [Contexts-1:0] drop_at[int];

  int unsigned checks;
  int unsigned access_checks;
  int unsigned errors;
  int unsigned merges;
  int unsigned dropped_layers;
  int unsigned fifo_peak;
  int unsigned q_clips;
  int unsigned low_clips;
  int unsigned fallback_sign_changes;
  int unsigned prior1_lanes;
  int unsigned ignored_cond_lanes;
  int unsigned seed;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Apply the flips that are due, away from the clock edge
  task automatic apply_flip(flip_t flip);
    case (flip.store)
      FlipBank: begin
        case (flip.slot)
          0: u_post.g_bank[0].u_bank.flip(flip.address, flip.mask[BankWordW-1:0]);
          1: u_post.g_bank[1].u_bank.flip(flip.address, flip.mask[BankWordW-1:0]);
          2: u_post.g_bank[2].u_bank.flip(flip.address, flip.mask[BankWordW-1:0]);
          3: u_post.g_bank[3].u_bank.flip(flip.address, flip.mask[BankWordW-1:0]);
          4: u_post.g_bank[4].u_bank.flip(flip.address, flip.mask[BankWordW-1:0]);
          5: u_post.g_bank[5].u_bank.flip(flip.address, flip.mask[BankWordW-1:0]);
          6: u_post.g_bank[6].u_bank.flip(flip.address, flip.mask[BankWordW-1:0]);
          default: u_post.g_bank[7].u_bank.flip(flip.address, flip.mask[BankWordW-1:0]);
        endcase
      end
      FlipLinePost: u_post.u_line_post.flip(flip.address, flip.mask);
      default: u_post.u_line_msg.flip(flip.address, flip.mask[LineMsgDataW+LineMsgParityW-1:0]);
    endcase
  endtask

  always @(posedge clk) begin
    flip_t waiting[$];
    #1;
    waiting = {};
    foreach (pending_flips[index]) begin
      if (pending_flips[index].due <= now_cycle) apply_flip(pending_flips[index]);
      else waiting.push_back(pending_flips[index]);
    end
    pending_flips = waiting;
  end

  // Syndrome and injection tables, one-cycle reads like the real units
  always_ff @(posedge clk) begin
    syn_rd_data <= syn_rd ? syndrome[syn_rd_ctx][syn_rd_layer] : {$urandom, $urandom};
    if (beat.valid && beat.kind == BeatInject) begin
      inj_prior    <= prior_word[beat.ctx][beat.col];
      inj_prior1   <= prior1_word[beat.ctx][beat.col];
      inj_cond     <= cond_word[beat.ctx][beat.col];
      inj_strength <= strength_word[beat.ctx][beat.set][beat.col];
    end else begin
      inj_prior    <= {12{$urandom}};
      inj_prior1   <= {12{$urandom}};
      inj_cond     <= {16{$urandom}};
      inj_strength <= {8{$urandom}};
    end
  end

  // Arithmetic from the decoding chapter
  function automatic int sat(int value);
    if (value > PostMax) return PostMax;
    if (value < -PostMax) return -PostMax;
    return value;
  endfunction

  function automatic int floor_div8(int value);
    if (value >= 0) return value / 8;
    return -((-value + 7) / 8);
  endfunction

  function automatic int to_int8(logic [PostW-1:0] value);
    return int'($signed(value));
  endfunction

  function automatic int message(cmsg_t word, int edge_index);
    int magnitude;
    magnitude = (int'(word.index) == edge_index) ? int'(word.min2) : int'(word.min1);
    return word.sign[edge_index] ? -magnitude : magnitude;
  endfunction

  function automatic int column_lane(int ctx, int lane, int shift_x, int shift_y);
    int row;
    int column;
    int a;
    row = lane / size_m[ctx];
    column = lane % size_m[ctx];
    a = shift_x / size_m[ctx];
    return ((row + a) % size_l[ctx]) * size_m[ctx] + (column + shift_y) % size_m[ctx];
  endfunction

  function automatic int offset_scale(int value);
    return (value > int'(Beta)) ? value - int'(Beta) : 0;
  endfunction

  // Report a mismatch
  task automatic fail(string what, int cycle);
    errors++;
    if (errors <= ReportLimit) begin
      $display("FAIL kao_post_tb: %s at cycle %0d", what, cycle);
    end
  endtask

  // Parity of every segment of a bank word against its stored bit
  function automatic bit bank_fails(logic [BankWordW-1:0] mask);
    for (int segment = 0; segment < PostWordW / ParitySegmentW; segment++) begin
      if (^{mask[PostWordW+segment], mask[segment*ParitySegmentW+:ParitySegmentW]}) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Expect a failing read in a report cycle
  // The report counts every failing word and describes the lowest failing
  // bank, else the P_old word, else the R_old word.
  function automatic void expect_fail(int cycle, store_e store, int bank, int address, int ctx);
    ecc_report_t report;
    int rank;
    rank = (store == StorePost) ? bank : (store == StoreLinePost) ? Slots : Slots + 1;
    report = exp_report.exists(cycle) ? exp_report[cycle] : '0;
    if (!exp_report.exists(cycle) || rank < exp_rank[cycle]) begin
      report.store = store;
      report.ctx = CtxFieldW'(ctx);
      report.addr = EccAddrW'(address);
      if (store == StorePost) report.addr[EccAddrW-1-:SlotW] = SlotW'(bank);
      exp_rank[cycle] = rank;
    end
    report.uncorrectable = report.uncorrectable + EccCountW'(1);
    exp_report[cycle] = report;
    failing_reads[store] = (failing_reads.exists(store) ? failing_reads[store] : 0) + 1;
  endfunction

  // Expect a store_err_o pulse for a context
  function automatic void expect_flag(int cycle, int ctx);
    exp_store_err[cycle] = (exp_store_err.exists(cycle) ? exp_store_err[cycle] : '0) |
        Contexts'(1 << ctx);
  endfunction

  // Expect the report of a bank read when the word holds a visible flip
  function automatic void bank_read(int cycle, int ctx, int slot, int col);
    if (bank_fails(bank_mask[ctx][slot][col])) begin
      expect_fail(cycle + int'(BankReportStage), StorePost, slot, ctx * Cols + col, ctx);
      expect_flag(cycle + int'(BankReportStage), ctx);
    end
  endfunction

  // Flip one bit of a bank word that the next job reads
  // A data flip changes the reference too, because the data path takes the
  // word as read, and it avoids -128, which no posterior may hold. A silent
  // flip turns a data bit and the parity bit of its segment.
  function automatic void flip_bank(int ctx, int slot, int col);
    logic [BankWordW-1:0] mask;
    int kind;
    int lane;
    int position;
    logic [PostW-1:0] value;
    mask = '0;
    kind = int'($urandom_range(0, 3));
    if (kind == 0) begin
      mask[PostWordW+$urandom_range(0, PostWordW/ParitySegmentW-1)] = 1'b1;
    end else begin
      lane = int'($urandom_range(0, size_z[ctx] - 1));
      position = int'($urandom_range(0, PostW - 1));
      value = PostW'(ref_post[ctx][slot][col][lane]);
      if ((value ^ PostW'(1 << position)) == {1'b1, {(PostW - 1) {1'b0}}}) position = 1;
      mask[lane*PostW+position] = 1'b1;
      ref_post[ctx][slot][col][lane] = to_int8(value ^ PostW'(1 << position));
      data_flips++;
      if (kind == 3) begin
        mask[PostWordW+lane*PostW/ParitySegmentW] = 1'b1;
        silent_flips++;
      end
    end
    bank_mask[ctx][slot][col] ^= mask;
    pending_flips.push_back('{now_cycle, FlipBank, slot, ctx * Cols + col, FlipW'(mask)});
    bank_flips++;
  endfunction

  // Flip one parity bit of the line store words of a beat after their write
  // A P_old flip may also hit the data of a slot that the beat does not write.
  // Both words are reported when read, and they flag the context in stage
  // W + 1 unless the beat's write-back is dropped.
  function automatic void flip_line(int ctx, int start, bit layer_beat, slot_t [Slots-1:0] slots,
                                    bit dropped);
    logic [FlipW-1:0] mask;
    int address;
    int unused_slot;
    address = (start + int'(LineAddrOffset)) % LineDepth;
    mask = '0;
    unused_slot = -1;
    for (int slot = 0; slot < Slots; slot++) begin
      if (!slots[slot].valid) unused_slot = slot;
    end
    if (unused_slot >= 0 && $urandom_range(0, 1) == 0) begin
      mask[unused_slot*Lanes*PostW+$urandom_range(0, Lanes*PostW-1)] = 1'b1;
    end else begin
      mask[LinePostDataW+$urandom_range(0, LinePostParityW-1)] = 1'b1;
    end
    pending_flips.push_back('{start + 3, FlipLinePost, 0, address, mask});
    expect_fail(start + write_latency_cycles, StoreLinePost, 0, address, ctx);
    if (dropped) dropped_line_flips++;
    else expect_flag(start + write_latency_cycles + 1, ctx);
    line_post_flips++;
    if (layer_beat) begin
      mask = '0;
      mask[LineMsgDataW+$urandom_range(0, LineMsgParityW-1)] = 1'b1;
      pending_flips.push_back('{start + 3, FlipLineMsg, 0, address, mask});
      expect_fail(start + write_latency_cycles - 3, StoreLineMsg, 0, address, ctx);
      line_msg_flips++;
    end
  endfunction

  // Count RAM enables of one stage, seen on sram_access_o a cycle later
  // Every access counts for the block of its beat's context, block c / 2.
  function automatic int access_key(int cycle, int block);
    return cycle * int'(Blocks) + block;
  endfunction

  function automatic void add_access(int ctx, int cycle, int count);
    int key;
    key = access_key(cycle + 1, ctx / 2);
    exp_access[key] = (exp_access.exists(key) ? exp_access[key] : 0) + count;
  endfunction

  // Build one geometry and code
  task automatic setup(int config_index);
    bit heavy;
    bit taken [Slots][Cols];
    heavy = config_index == Configs - 2;
    max_beats = (config_index < MaxBeats) ? BeatCountW'(config_index + 1) : BeatCountW'(MaxBeats);
    if (config_index == DirectedConfig) max_beats = BeatCountW'(2);
    write_latency_cycles = int'(write_latency(max_beats));
    for (int ctx = 0; ctx < Contexts; ctx++) begin
      // Give each basis its geometry, shared by the contexts of every block
      if (ctx >= Bases) begin
        size_m[ctx] = size_m[ctx%Bases];
        size_l[ctx] = size_l[ctx%Bases];
      end else if (ctx == 0) begin
        size_m[ctx] = (config_index % 2 == 0) ? 8 : 16;
        size_l[ctx] = 64 / size_m[ctx];
      end else if (config_index == DirectedConfig) begin
        size_m[ctx] = 8;
        size_l[ctx] = 8;
      end else begin
        size_m[ctx] = 1 + int'($urandom_range(0, 12));
        size_l[ctx] = 1 + int'($urandom_range(0, 64 / size_m[ctx] - 1));
      end
      size_z[ctx] = size_l[ctx] * size_m[ctx];
      if (ctx < Bases) begin
        geom[ctx]   = '0;
        geom[ctx].z = ZW'(size_z[ctx]);
        geom[ctx].l = ZW'(size_l[ctx]);
        geom[ctx].m = ZW'(size_m[ctx]);
        for (int lane = 0; lane < Lanes; lane++) begin
          geom[ctx].lane_col[lane]  = LaneW'(lane % size_m[ctx]);
          geom[ctx].lane_mask[lane] = lane < size_z[ctx];
        end
      end

      // Columns present in each bank, priors and strengths
      for (int col = 0; col < Cols; col++) begin
        for (int slot = 0; slot < Slots; slot++) begin
          exists[ctx][slot][col] = ($urandom_range(0, 9) < 8);
          bank_mask[ctx][slot][col] = '0;
          write_done[ctx][slot][col] = -1;
          for (int lane = 0; lane < Lanes; lane++) begin
            ref_post[ctx][slot][col][lane] = 0;
          end
        end
        exists[ctx][col%Slots][col] = 1'b1;
        for (int slot = 0; slot < Slots; slot++) begin
          cond_word[ctx][col][slot] = {$urandom, $urandom};
        end
        for (int lane = 0; lane < Lanes; lane++) begin
          prior_word[ctx][col][lane*PriorW+:PriorW] = PriorW'($urandom_range(heavy ? 48 : 0, 63));
          prior1_word[ctx][col][lane*PriorW+:PriorW] = PriorW'($urandom_range(0, 63));
          for (int set = 0; set < StrengthSets; set++) begin
            strength_word[ctx][set][col][lane*StrengthW+:StrengthW] =
                heavy ? StrengthW'(-8) : StrengthW'($urandom);
          end
        end
      end
      if (config_index == DirectedConfig) begin
        exists[ctx][0][0]  = 1'b1;
        prior_word[ctx][0] = {Lanes{(ctx == 0) ? PriorW'(63) : PriorW'(0)}};
      end
      if (config_index == DirectedConfig && ctx == 1) begin
        for (int set = 0; set < StrengthSets; set++) begin
          strength_word[ctx][set][0] = {Lanes{StrengthW'(7)}};
        end
      end
      for (int layer = 0; layer < Layers; layer++) begin
        syndrome[ctx][layer]   = {$urandom, $urandom} & geom[ctx%Bases].lane_mask;
        stored_msg[ctx][layer] = '0;
      end
      ctx_done[ctx] = -1;

      // Layers, the first one as long as the image allows
      // Short layers get their own columns, so they can issue back to back.
      foreach (taken[slot, col]) taken[slot][col] = 1'b0;
      for (int index = 0; index < LayersPerCtx; index++) begin
        layer_def_t def;
        bit used[Slots][Cols];
        def = '0;
        foreach (used[slot, col]) used[slot][col] = (index > 0) && taken[slot][col];
        if (index == 0) begin
          def.beats = max_beats;
        end else if (config_index >= MaxBeats) begin
          def.beats = BeatCountW'(1);
        end else begin
          def.beats = BeatCountW'($urandom_range(1, int'(max_beats)));
        end
        for (int b = 0; b < int'(def.beats); b++) begin
          for (int slot = 0; slot < Slots; slot++) begin
            if (b > 0 && def.slot[b-1][slot].valid && $urandom_range(0, 3) == 0) begin
              def.slot[b][slot] = def.slot[b-1][slot];
              def.slot[b-1][slot].merge_next = 1'b1;
            end else if ($urandom_range(0, 9) < 6 || slot == b) begin
              int col;
              col = int'($urandom_range(0, Cols - 1));
              for (int tries = 0; tries < Cols; tries++) begin
                if (exists[ctx][slot][col] && !used[slot][col]) break;
                col = (col + 1) % Cols;
              end
              if (exists[ctx][slot][col] && !used[slot][col]) begin
                def.slot[b][slot].valid = 1'b1;
                def.slot[b][slot].col = ColW'(col);
                used[slot][col] = 1'b1;
              end
            end
            if (def.slot[b][slot].valid) begin
              def.slot[b][slot].merge_next = 1'b0;
              def.slot[b][slot].shift_y = LaneW'($urandom_range(0, size_m[ctx] - 1));
              def.slot[b][slot].shift_x = LaneW'($urandom_range(0, size_l[ctx] - 1) * size_m[ctx]);
            end
          end
        end
        // Put one edge on bank 0, column 0 in every layer of every context
        // Context 0 climbs to the positive limit. Context 1 falls past the
        // negative one and has a zero syndrome on layer 0 in lanes 0 to 31.
        // The contexts of further blocks use the same word of their own regions.
        if (config_index == DirectedConfig) begin
          def = '0;
          def.beats = BeatCountW'(1);
          def.slot[0][0].valid = 1'b1;
          if (ctx == 0) begin
            syndrome[ctx][layer_number(index)] = (index == 0) ? geom[ctx%Bases].lane_mask : '0;
          end else begin
            syndrome[ctx][layer_number(index)] = geom[ctx%Bases].lane_mask;
            if (index == 0) begin
              syndrome[ctx][layer_number(index)][Lanes/2-1:0] = '0;
            end
          end
        end
        layer_def[ctx][index] = def;
        if (config_index >= MaxBeats) begin
          foreach (used[slot, col]) taken[slot][col] |= used[slot][col];
        end
      end
    end
  endtask

  // Layer number of a layer index
  function automatic logic [LayerW-1:0] layer_number(int index);
    return LayerW'(index * 5);
  endfunction

  // Columns of a job are free when no write to them is pending
  function automatic bit job_ready(int ctx, job_t job, int cycle);
    if (job.kind != BeatLayer) begin
      return ctx_done[ctx] < cycle;
    end
    for (int b = 0; b < int'(layer_def[ctx][job.layer].beats); b++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        slot_t entry;
        entry = layer_def[ctx][job.layer].slot[b][slot];
        if (entry.valid && write_done[ctx][slot][entry.col] >= cycle) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Model a layer issued at cycle start, return its beats
  task automatic model_layer(int ctx, job_t job, int start, output beat_t beats[MaxBeats],
                             output int count);
    layer_def_t def;
    logic [LayerW-1:0] layer;
    int q[MaxBeats][Slots][Lanes];
    int r_old[MaxBeats][Slots][Lanes];
    int p_old[MaxBeats][Slots][Lanes];
    int sum[Slots][Cols][Lanes];
    int writer[Slots][Cols];
    cmsg_word_t fresh;
    int width;
    int last_cycle;

    def = layer_def[ctx][job.layer];
    layer = layer_number(int'(job.layer));
    count = int'(def.beats);
    width = write_latency_cycles;
    last_cycle = start + count - 1;
    foreach (writer[slot, col]) writer[slot][col] = -1;
    foreach (sum[slot, col, lane]) sum[slot][col][lane] = 0;

    // Old posteriors, old messages and Q
    for (int b = 0; b < count; b++) begin
      beats[b] = '0;
      beats[b].valid = 1'b1;
      beats[b].ctx = CtxW'(ctx);
      beats[b].kind = BeatLayer;
      beats[b].layer = layer;
      beats[b].beat = BeatW'(b);
      beats[b].first = b == 0;
      beats[b].last = b == count - 1;
      beats[b].iter_first = job.zero_msg && b == 0;
      beats[b].iter_last = job.iter_last && b == count - 1;
      beats[b].iter_tag = job.iter_tag;
      beats[b].corr = job.corr;
      beats[b].zero_msg = job.zero_msg;
      for (int slot = 0; slot < Slots; slot++) begin
        slot_t entry;
        entry = def.slot[b][slot];
        beats[b].slot[slot] = entry;
        if (entry.valid) bank_read(start + b, ctx, slot, int'(entry.col));
        for (int lane = 0; lane < Lanes; lane++) begin
          q[b][slot][lane] = 0;
          r_old[b][slot][lane] = 0;
          p_old[b][slot][lane] = 0;
          if (entry.valid && lane < size_z[ctx]) begin
            int v;
            v = column_lane(ctx, lane, int'(entry.shift_x), int'(entry.shift_y));
            p_old[b][slot][lane] = ref_post[ctx][slot][entry.col][v];
            r_old[b][slot][lane] = job.zero_msg ? 0 :
                message(stored_msg[ctx][layer][lane], b * Slots + slot);
            q[b][slot][lane] = sat(p_old[b][slot][lane] - r_old[b][slot][lane]);
            if (q[b][slot][lane] != p_old[b][slot][lane] - r_old[b][slot][lane]) q_clips++;
            if (p_old[b][slot][lane] - r_old[b][slot][lane] < -PostMax) low_clips++;
          end
        end
        if (entry.valid && !entry.merge_next) begin
          writer[slot][entry.col] = b;
        end
        if (entry.valid && entry.merge_next) begin
          merges++;
        end
      end
    end

    // Hand-computed layer of context 0: prior 63, then -30, +30, +30, +30
    // from the four single-edge layers (|Q| clipped to 31, offset 1), so the
    // second pass over layer 0 sees P = 123 and R_old = -30 and clips Q = 153
    // to 127.
    // Hand-computed layer of context 1: prior 0 and the layer messages
    // +30, -30, -30, -30 in lanes 0 to 31 (-30 four times in lanes 32 to 63)
    // end the first leg at -60 (-120). The restart with strength 7 gives
    // floor(7 * -60 / 8) = -53 (-105). The first restart iteration ends at
    // -113 in the low lanes and clips -135 and then -157 to -127 in the high
    // ones. The second pass over layer 0 clips Q = -113 - 30 = -143 to -127 in
    // the low lanes and forms Q = -127 + 30 = -97 in the high ones.
    if (job.hand_check) begin
      for (int lane = 0; lane < size_z[ctx]; lane++) begin
        int expected_p;
        int expected_r;
        int expected_q;
        if (ctx == 0) begin
          expected_p = 123;
          expected_r = -30;
          expected_q = 127;
        end else if (lane < Lanes / 2) begin
          expected_p = -113;
          expected_r = 30;
          expected_q = -127;
        end else begin
          expected_p = -127;
          expected_r = -30;
          expected_q = -97;
        end
        checks++;
        if (p_old[0][0][lane] != expected_p || r_old[0][0][lane] != expected_r ||
            q[0][0][lane] != expected_q) begin
          fail($sformatf(
               "reference gives P %0d, R %0d, Q %0d on lane %0d, expected %0d, %0d, %0d",
               p_old[0][0][lane],
               r_old[0][0][lane],
               q[0][0][lane],
               lane,
               expected_p,
               expected_r,
               expected_q
               ), start);
        end
      end
    end

    // Expected CNU input and parity
    for (int b = 0; b < count; b++) begin
      cnu_in_t cnu;
      parity_ev_t parity;
      cnu = '0;
      cnu.valid = 1'b1;
      cnu.first = b == 0;
      cnu.last = b == count - 1;
      cnu.ctx = CtxW'(ctx);
      cnu.layer = layer;
      cnu.beat = BeatW'(b);
      cnu.lane_mask = geom[ctx%Bases].lane_mask;
      cnu.syndrome = syndrome[ctx][layer];
      parity = '0;
      parity.valid = 1'b1;
      parity.ctx = CtxW'(ctx);
      parity.first = b == 0;
      parity.last = b == count - 1;
      parity.iter_tag = job.iter_tag;
      for (int slot = 0; slot < Slots; slot++) begin
        cnu.slot_valid[slot] = def.slot[b][slot].valid;
        for (int lane = 0; lane < size_z[ctx]; lane++) begin
          cnu.q[slot][lane] = PostW'(q[b][slot][lane]);
          if (def.slot[b][slot].valid && p_old[b][slot][lane] < 0) begin
            parity.parity[lane] ^= 1'b1;
          end
        end
      end
      if (b == 0) begin
        parity.parity ^= syndrome[ctx][layer];
      end
      exp_cnu[start+b+StageCnuBeat] = cnu;
      exp_parity[start+b+StageCnuBeat] = parity;
    end

    // Min-sum check update, garbage in lanes beyond Z
    for (int lane = 0; lane < Lanes; lane++) begin
      cmsg_t word;
      int min1;
      int min2;
      int index;
      bit total;
      word = cmsg_t'({$urandom, $urandom});
      if (lane < size_z[ctx]) begin
        min1  = MagMax;
        min2  = MagMax;
        index = 0;
        total = syndrome[ctx][layer][lane];
        for (int b = 0; b < count; b++) begin
          for (int slot = 0; slot < Slots; slot++) begin
            if (def.slot[b][slot].valid) begin
              int magnitude;
              magnitude = q[b][slot][lane] < 0 ? -q[b][slot][lane] : q[b][slot][lane];
              if (magnitude > MagMax) magnitude = MagMax;
              if (magnitude < min1) begin
                min2  = min1;
                min1  = magnitude;
                index = b * Slots + slot;
              end else if (magnitude < min2) begin
                min2 = magnitude;
              end
              total ^= q[b][slot][lane] < 0;
            end
          end
        end
        word = '0;
        word.min1 = MagW'(offset_scale(min1));
        word.min2 = MagW'(offset_scale(min2));
        word.index = EdgeW'(index);
        for (int b = 0; b < count; b++) begin
          for (int slot = 0; slot < Slots; slot++) begin
            if (def.slot[b][slot].valid) begin
              word.sign[b*Slots+slot] = total ^ (q[b][slot][lane] < 0);
            end
          end
        end
      end
      fresh[lane] = word;
    end
    cnu_at[last_cycle+StageQ+1+CnuLatency] = '{
        valid: 1'b1,
        ctx: CtxW'(ctx),
        layer: layer,
        msg: fresh
    };

    // Column sums of DeltaR
    for (int b = 0; b < count; b++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        slot_t entry;
        entry = def.slot[b][slot];
        if (entry.valid) begin
          for (int lane = 0; lane < size_z[ctx]; lane++) begin
            int v;
            v = column_lane(ctx, lane, int'(entry.shift_x), int'(entry.shift_y));
            sum[slot][entry.col][v] += message(
                fresh[lane], b * Slots + slot
            ) - r_old[b][slot][lane];
          end
        end
      end
    end

    // Write-back, flips per writing beat
    for (int b = 0; b < count; b++) begin
      write_ev_t event_value;
      event_value = '0;
      event_value.valid = 1'b1;
      event_value.ctx = CtxW'(ctx);
      event_value.kind = BeatLayer;
      event_value.iter_tag = job.iter_tag;
      event_value.iter_last = job.iter_last && b == count - 1;
      for (int slot = 0; slot < Slots; slot++) begin
        slot_t entry;
        entry = def.slot[b][slot];
        if (entry.valid && writer[slot][entry.col] == b) begin
          for (int lane = 0; lane < size_z[ctx]; lane++) begin
            int old_value;
            int new_value;
            old_value = ref_post[ctx][slot][entry.col][lane];
            new_value = sat(old_value + sum[slot][entry.col][lane]);
            if (old_value + sum[slot][entry.col][lane] < -PostMax) low_clips++;
            if ((old_value < 0) != (new_value < 0)) event_value.flip = 1'b1;
            if (!job.drop) ref_post[ctx][slot][entry.col][lane] = new_value;
          end
          if (!job.drop) bank_mask[ctx][slot][entry.col] = '0;
          write_done[ctx][slot][entry.col] = start + b + width;
        end
      end
      exp_write[start+b+width] = event_value;
      if (job.drop) begin
        drop_at[start+b+width] = drop_at.exists(start + b + width) ?
            drop_at[start+b+width] | (1 << ctx) : Contexts'(1 << ctx);
      end
    end
    // Bank reads and writes, line store writes in stage 2 and reads in W-6 and W-3
    for (int b = 0; b < count; b++) begin
      int reads;
      int writes;
      reads  = 0;
      writes = 0;
      for (int slot = 0; slot < Slots; slot++) begin
        if (def.slot[b][slot].valid) reads++;
        if (def.slot[b][slot].valid && !def.slot[b][slot].merge_next && !job.drop) writes++;
      end
      add_access(ctx, start + b, reads);
      add_access(ctx, start + b + StageInject, 2);
      add_access(ctx, start + b + width - 6, 1);
      add_access(ctx, start + b + width - 3, 1);
      add_access(ctx, start + b + width, writes);
    end
    if (job.drop) dropped_layers++;
    ctx_done[ctx] = last_cycle + width;
    stored_msg[ctx][layer] = fresh;
  endtask

  // Model a 12-beat pass issued at cycle start
  task automatic model_pass(int ctx, job_t job, int start, output beat_t beats[Cols]);
    for (int col = 0; col < Cols; col++) begin
      hard_beat_t hard;
      write_ev_t  event_value;
      beats[col] = '0;
      beats[col].valid = 1'b1;
      beats[col].ctx = CtxW'(ctx);
      beats[col].kind = job.kind;
      beats[col].first = col == 0;
      beats[col].last = col == Cols - 1;
      beats[col].restart = job.restart;
      beats[col].set = job.set;
      beats[col].fallback = job.fallback;
      beats[col].corr = job.corr;
      beats[col].col = ColW'(col);
      hard = '0;
      hard.valid = 1'b1;
      hard.ctx = CtxW'(ctx);
      hard.kind = job.kind;
      hard.col = ColW'(col);
      hard.last = col == Cols - 1;
      for (int slot = 0; slot < Slots; slot++) begin
        beats[col].slot[slot].valid = exists[ctx][slot][col];
        beats[col].slot[slot].col   = ColW'(col);
        if (exists[ctx][slot][col] && (job.kind != BeatInject || job.restart)) begin
          bank_read(start + col, ctx, slot, col);
        end
        if (exists[ctx][slot][col] && job.kind == BeatInject) begin
          bank_mask[ctx][slot][col] = '0;
        end
        if (exists[ctx][slot][col]) begin
          for (int lane = 0; lane < Lanes; lane++) begin
            int prior;
            int prior1;
            bit take_prior1;
            int strength;
            int value;
            int bank_value;
            prior = int'(prior_word[ctx][col][lane*PriorW+:PriorW]);
            prior1 = int'(prior1_word[ctx][col][lane*PriorW+:PriorW]);
            take_prior1 = cond_word[ctx][col][slot][lane];
            strength = int'($signed(strength_word[ctx][job.set][col][lane*StrengthW+:StrengthW]));
            value = ref_post[ctx][slot][col][lane];
            bank_value = lane < size_z[ctx] ? value : 0;
            if (lane >= size_z[ctx]) begin
              value = 0;
            end else if (job.kind == BeatInject) begin
              if (job.restart) value = sat(prior + floor_div8(strength * (value - prior)));
              else if (job.corr && take_prior1) value = prior1;
              else value = prior;
              if (take_prior1 && prior1 != prior && !job.restart) begin
                if (job.corr) prior1_lanes++;
                else ignored_cond_lanes++;
              end
            end
            if (job.kind == BeatInject) begin
              ref_post[ctx][slot][col][lane] = value;
              write_done[ctx][slot][col] = start + col + write_latency_cycles;
            end
            // Send the sign of the bank data, not of the injected value, for a fallback
            hard.bits[slot][lane] = job.kind == BeatInject ? bank_value < 0 : value < 0;
            if (job.fallback && (bank_value < 0) != (value < 0)) fallback_sign_changes++;
          end
        end
      end
      if (job.kind inside {BeatSolve, BeatCapture} || job.fallback) begin
        exp_hard[start+col+StageInject] = hard;
      end
      event_value = '0;
      event_value.valid = 1'b1;
      event_value.ctx = CtxW'(ctx);
      event_value.kind = job.kind;
      exp_write[start+col+write_latency_cycles] = event_value;

      // Leg 0 injection writes the priors without reading the banks
      begin
        int slots;
        slots = 0;
        for (int slot = 0; slot < Slots; slot++) begin
          if (exists[ctx][slot][col]) slots++;
        end
        if (job.kind != BeatInject || job.restart) add_access(ctx, start + col, slots);
        if (job.kind == BeatInject) begin
          add_access(ctx, start + col + StageInject, 1);
          add_access(ctx, start + col + write_latency_cycles - 3, 1);
          add_access(ctx, start + col + write_latency_cycles, slots);
        end
      end
    end
    ctx_done[ctx] = start + Cols - 1 + write_latency_cycles;
  endtask

  // Compare the registered outputs of one cycle
  task automatic check_outputs(int cycle);
    if (exp_cnu.exists(cycle)) begin
      checks++;
      if (cnu_in !== exp_cnu[cycle]) begin
        fail($sformatf("cnu_o layer %0d beat %0d", exp_cnu[cycle].layer, exp_cnu[cycle].beat),
             cycle);
      end
      exp_cnu.delete(cycle);
    end else if (cnu_in.valid) begin
      fail("unexpected cnu_o", cycle);
    end
    if (exp_parity.exists(cycle)) begin
      checks++;
      if (parity_ev !== exp_parity[cycle]) fail("parity_o", cycle);
      exp_parity.delete(cycle);
    end else if (parity_ev.valid) begin
      fail("unexpected parity_o", cycle);
    end
    if (exp_write.exists(cycle)) begin
      checks++;
      if (write_ev !== exp_write[cycle]) begin
        fail($sformatf("write_o %p expected %p", write_ev, exp_write[cycle]), cycle);
      end
      exp_write.delete(cycle);
    end else if (write_ev.valid) begin
      fail("unexpected write_o", cycle);
    end
    if (exp_hard.exists(cycle)) begin
      checks++;
      if (hard_beat !== exp_hard[cycle]) fail("hard_o", cycle);
      exp_hard.delete(cycle);
    end else if (hard_beat.valid) begin
      fail("unexpected hard_o", cycle);
    end
    begin
      ecc_report_t report_expected;
      logic [Contexts-1:0] store_err_expected;
      report_expected = exp_report.exists(cycle) ? exp_report[cycle] : '0;
      store_err_expected = exp_store_err.exists(cycle) ? exp_store_err[cycle] : '0;
      checks++;
      if (post_report !== report_expected) begin
        fail($sformatf("ecc_o %p, expected %p", post_report, report_expected), cycle);
      end
      if (post_store_err !== store_err_expected) begin
        fail($sformatf("store_err_o %b, expected %b", post_store_err, store_err_expected), cycle);
      end
      if (msg_report !== '0 || msg_store_err !== '0 || msg_store_err_tag !== 1'b0) begin
        fail("report of the message store", cycle);
      end
      if (post_report != '0) begin
        report_cycles++;
        reported_contexts[post_report.ctx] = 1'b1;
      end
      if (post_report.uncorrectable > 1) multi_reports++;
      flagged_contexts |= post_store_err;
      exp_report.delete(cycle);
      exp_store_err.delete(cycle);
      exp_rank.delete(cycle);
    end
    for (int block = 0; block < int'(Blocks); block++) begin
      int expected;
      int key;
      key = access_key(cycle, block);
      expected = exp_access.exists(key) ? exp_access[key] : 0;
      checks++;
      if (expected != 0) begin
        access_checks++;
        counted_blocks[block] = 1'b1;
      end
      if (int'(sram_post[block]) != expected) begin
        fail($sformatf("sram_access_o of block %0d is %0d, expected %0d", block, sram_post[block],
                       expected), cycle);
      end
      exp_access.delete(key);
    end
  endtask

  // Bank contents against the reference
  logic [BankAddrW-1:0] peek_addr;
  logic [Slots-1:0][PostWordW-1:0] peek_word;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_peek
    assign peek_word[slot] = u_post.g_bank[slot].u_bank.g_flops.mem_q[peek_addr][PostWordW-1:0];
  end

  task automatic check_banks();
    for (int ctx = 0; ctx < Contexts; ctx++) begin
      for (int col = 0; col < Cols; col++) begin
        peek_addr = BankAddrW'(ctx * Cols + col);
        #1;
        for (int slot = 0; slot < Slots; slot++) begin
          if (exists[ctx][slot][col]) begin
            for (int lane = 0; lane < Lanes; lane++) begin
              checks++;
              if (to_int8(
                      peek_word[slot][lane*PostW+:PostW]
                  ) != ref_post[ctx][slot][col][lane]) begin
                fail($sformatf(
                     "bank %0d ctx %0d col %0d lane %0d holds %0d, expected %0d",
                     slot,
                     ctx,
                     col,
                     lane,
                     to_int8(
                         peek_word[slot][lane*PostW+:PostW]
                     ),
                     ref_post[ctx][slot][col][lane]
                     ), -1);
              end
            end
          end
        end
      end
    end
  endtask

  // Job list of one context
  task automatic plan_jobs(int ctx, int restart_iterations, bit directed, ref job_t jobs[$]);
    job_t job;
    jobs = {};
    job = '0;
    job.kind = BeatInject;
    jobs.push_back(job);
    for (int iteration = 0; iteration < 3; iteration++) begin
      for (int index = 0; index < LayersPerCtx; index++) begin
        job = '0;
        job.kind = BeatLayer;
        job.layer = 2'(index);
        job.zero_msg = iteration == 0;
        job.iter_last = index == LayersPerCtx - 1;
        job.iter_tag = iteration[0];
        job.drop = ctx % 4 == 1 && iteration == 2;
        job.hand_check = directed && ctx == 0 && iteration == 1 && index == 0;
        jobs.push_back(job);
      end
    end
    job = '0;
    job.kind = BeatSolve;
    jobs.push_back(job);
    job = '0;
    job.kind = BeatInject;
    job.restart = 1'b1;
    job.set = SetW'($urandom);
    job.fallback = ctx == 0 || $urandom_range(0, 1) == 0;
    jobs.push_back(job);
    for (int iteration = 0; iteration < restart_iterations; iteration++) begin
      for (int index = 0; index < LayersPerCtx; index++) begin
        job = '0;
        job.kind = BeatLayer;
        job.layer = 2'(index);
        job.zero_msg = iteration == 0;
        job.iter_last = index == LayersPerCtx - 1;
        job.iter_tag = iteration[0];
        job.hand_check = directed && ctx == 1 && iteration == 1 && index == 0;
        jobs.push_back(job);
      end
    end
    job = '0;
    job.kind = BeatCapture;
    jobs.push_back(job);
    job = '0;
    job.kind = BeatInject;
    job.corr = 1'b1;
    jobs.push_back(job);
    for (int index = 0; index < LayersPerCtx; index++) begin
      job = '0;
      job.kind = BeatLayer;
      job.layer = 2'(index);
      job.zero_msg = 1'b1;
      job.iter_last = index == LayersPerCtx - 1;
      job.corr = 1'b1;
      jobs.push_back(job);
    end
    job = '0;
    job.kind = BeatSolve;
    job.corr = 1'b1;
    jobs.push_back(job);
  endtask

  // Flip one or two of the bank words that a job reads
  function automatic void flip_job_words(int ctx, job_t job);
    int candidate_slot[$];
    int candidate_col[$];
    if (job.kind == BeatLayer) begin
      layer_def_t def;
      def = layer_def[ctx][job.layer];
      for (int b = 0; b < int'(def.beats); b++) begin
        for (int slot = 0; slot < Slots; slot++) begin
          if (def.slot[b][slot].valid) begin
            candidate_slot.push_back(slot);
            candidate_col.push_back(int'(def.slot[b][slot].col));
          end
        end
      end
    end else if (job.kind != BeatInject || job.restart) begin
      for (int col = 0; col < Cols; col++) begin
        for (int slot = 0; slot < Slots; slot++) begin
          if (exists[ctx][slot][col]) begin
            candidate_slot.push_back(slot);
            candidate_col.push_back(col);
          end
        end
      end
    end
    if (candidate_slot.size() == 0) return;
    for (int flip = int'($urandom_range(1, 2)); flip > 0; flip--) begin
      int pick;
      pick = int'($urandom_range(0, candidate_slot.size() - 1));
      flip_bank(ctx, candidate_slot[pick], candidate_col[pick]);
    end
  endfunction

  // Run one configuration to completion
  task automatic run_config(int config_index);
    job_t jobs[Contexts][$];
    beat_t pending[$];
    int cycle;
    int prefer;
    int idle_run;
    int jobs_left;

    setup(config_index);
    for (int ctx = 0; ctx < Contexts; ctx++) begin
      plan_jobs(ctx, (config_index == Configs - 2) ? 6 : 2, config_index == DirectedConfig,
                jobs[ctx]);
    end
    exp_cnu.delete();
    exp_parity.delete();
    exp_write.delete();
    exp_hard.delete();
    exp_access.delete();
    exp_report.delete();
    exp_store_err.delete();
    exp_rank.delete();
    pending_flips.delete();
    fault_config = config_index % 2 == 1 && config_index != DirectedConfig;
    cnu_at.delete();
    drop_at.delete();
    $display("kao_post_tb: config %0d, max_beats %0d (W = %0d), ctx 1 is %0d x %0d, %s",
             config_index, max_beats, write_latency_cycles, size_l[1], size_m[1],
             fault_config ? "with flips" : "clean");

    beat    <= '0;
    cnu_out <= '0;
    drop    <= '0;
    rst_n   <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    cycle = 0;
    prefer = 0;
    idle_run = 0;
    while (cycle < CycleLimit) begin
      int next;
      beat_t issue;
      next = cycle + 1;
      now_cycle = cycle;
      check_outputs(cycle);
      if (u_post.u_fifo.count_q > fifo_peak) fifo_peak = int'(u_post.u_fifo.count_q);

      // Start the next job when its columns are free
      if (pending.size() == 0 && (config_index >= MaxBeats || $urandom_range(0, 9) != 0)) begin
        for (int turn = 0; turn < Contexts; turn++) begin
          int ctx;
          ctx = (prefer + turn) % Contexts;
          if (pending.size() == 0 && jobs[ctx].size() != 0 && job_ready(
                  ctx, jobs[ctx][0], next
              )) begin
            job_t job;
            job = jobs[ctx].pop_front();
            if (fault_config && $urandom_range(0, 2) == 0) flip_job_words(ctx, job);
            if (job.kind == BeatLayer) begin
              beat_t beats[MaxBeats];
              int count;
              model_layer(ctx, job, next, beats, count);
              for (int b = 0; b < count; b++) pending.push_back(beats[b]);
              if (fault_config && $urandom_range(0, 2) == 0) begin
                int b;
                b = int'($urandom_range(0, count - 1));
                flip_line(ctx, next + b, 1'b1, beats[b].slot, job.drop);
              end
            end else begin
              beat_t beats[Cols];
              model_pass(ctx, job, next, beats);
              for (int col = 0; col < Cols; col++) pending.push_back(beats[col]);
              if (fault_config && job.kind == BeatInject && $urandom_range(0, 1) == 0) begin
                int col;
                col = int'($urandom_range(0, Cols - 1));
                flip_line(ctx, next + col, 1'b0, beats[col].slot, 1'b0);
              end
            end
            prefer = ctx + 1;
          end
        end
      end
      issue = (pending.size() != 0) ? pending.pop_front() : '0;

      // Drive the inputs of the next cycle
      beat    <= issue;
      cnu_out <= cnu_at.exists(next) ? cnu_at[next] : '0;
      drop    <= drop_at.exists(next) ? drop_at[next] : '0;
      @(posedge clk);
      cycle = next;

      jobs_left = 0;
      for (int ctx = 0; ctx < Contexts; ctx++) jobs_left += jobs[ctx].size();
      if (pending.size() == 0 && jobs_left == 0) begin
        idle_run++;
        if (idle_run > write_latency_cycles + 4) break;
      end
    end

    if (cycle >= CycleLimit) fail("time-out before the job list finished", cycle);
    if (exp_cnu.size() + exp_parity.size() + exp_write.size() + exp_hard.size() +
        exp_access.size() + exp_report.size() + pending_flips.size() != 0) begin
      fail("expected outputs never appeared", cycle);
    end
    check_banks();
    $display("kao_post_tb: config %0d done after %0d cycles, %0d checks, %0d errors", config_index,
             cycle, checks, errors);
  endtask

  initial begin
    checks = 0;
    access_checks = 0;
    errors = 0;
    merges = 0;
    dropped_layers = 0;
    fifo_peak = 0;
    q_clips = 0;
    low_clips = 0;
    fallback_sign_changes = 0;
    prior1_lanes = 0;
    ignored_cond_lanes = 0;
    bank_flips = 0;
    silent_flips = 0;
    data_flips = 0;
    line_post_flips = 0;
    line_msg_flips = 0;
    dropped_line_flips = 0;
    report_cycles = 0;
    multi_reports = 0;
    flagged_contexts = '0;
    counted_blocks = '0;
    reported_contexts = '0;
    now_cycle = 0;
    peek_addr = '0;
    rst_n = 1'b0;
    beat = '0;
    cnu_out = '0;
    drop = '0;
    geom = '0;
    max_beats = BeatCountW'(1);
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("kao_post_tb: seed %0d, %0d configurations", seed, Configs);

    for (int config_index = 0; config_index < Configs; config_index++) begin
      run_config(config_index);
    end

    $display("kao_post_tb: %0d merged slots, %0d dropped layers, message queue peak %0d", merges,
             dropped_layers, fifo_peak);
    $display("kao_post_tb: %0d clipped Q values, %0d Q or posterior values clipped at -%0d",
             q_clips, low_clips, PostMax);
    $display("kao_post_tb: %0d fallback lanes whose injection changes the sign",
             fallback_sign_changes);
    $display("kao_post_tb: %0d lanes injected with Lambda1, %0d conditioning bits ignored",
             prior1_lanes, ignored_cond_lanes);
    $display("kao_post_tb: %0d cycles with RAM enables counted", access_checks);
    $display("kao_post_tb: %0d bank flips (%0d in data, %0d silent), %0d P_old and %0d R_old flips",
             bank_flips, data_flips, silent_flips, line_post_flips, line_msg_flips);
    $display("kao_post_tb: %0d line store flips in beats whose write-back is dropped",
             dropped_line_flips);
    $display("kao_post_tb: %0d, %0d and %0d failing bank, P_old and R_old reads", failing_reads[
             StorePost], failing_reads[StoreLinePost], failing_reads[StoreLineMsg]);
    $display("kao_post_tb: %0d report cycles, %0d with several words, contexts flagged %b",
             report_cycles, multi_reports, flagged_contexts);
    $display("kao_post_tb: contexts in reports %b, blocks with accesses counted %b",
             reported_contexts, counted_blocks);
    if (checks == 0 || access_checks == 0 || merges == 0 || dropped_layers == 0 ||
        fifo_peak < MaxBeats - 1 ||
        q_clips == 0 || low_clips == 0 || fallback_sign_changes == 0 ||
        prior1_lanes == 0 || ignored_cond_lanes == 0 ||
        failing_reads[StorePost] == 0 || failing_reads[StoreLinePost] == 0 ||
        failing_reads[StoreLineMsg] == 0 || data_flips == 0 || silent_flips == 0 ||
        multi_reports == 0 || flagged_contexts != '1 || dropped_line_flips == 0 ||
        reported_contexts != '1 || counted_blocks != '1) begin
      $display("FAIL kao_post_tb: a scenario was not exercised");
      $fatal(1);
    end
    if (errors != 0) begin
      $display("FAIL kao_post_tb: %0d of %0d checks failed", errors, checks);
      $fatal(1);
    end
    $display("PASS kao_post_tb: %0d checks", checks);
    $finish;
  end

  // Watchdog, about twenty times the normal run
  initial begin
    longint unsigned limit_ns = 600 * Blocks;
    void'($value$plusargs("watchdog_ns=%d", limit_ns));
    repeat (limit_ns) #1ns;
    $display("FAIL kao_post_tb: watchdog after %0d ns", limit_ns);
    $fatal(1, "watchdog");
  end

endmodule
