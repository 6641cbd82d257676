// Decoder reference model

package kao_model_pkg;

  import kao_pkg::*;

  localparam int unsigned SectionBase[Bases] = '{
      ImageHeaderWords,
      ImageHeaderWords + BasisSectionWords
  };
  localparam int unsigned CrcWord = ImageWords - 1;

  // Fields of image version 2 beyond the section offsets of kao_pkg
  localparam int unsigned CondPriorWords = 8;
  localparam int unsigned PartnerFieldW = 5;
  localparam int unsigned CapSumMax = 511;

  // Frame stream layout, which keeps 64 lanes per column in a reduced-lane build
  localparam int unsigned FrameLanes = 64;
  localparam int unsigned CorrectionBeats = Cols * FrameLanes / 32;
  localparam int RoundOrder[WinRounds] = '{0, 2, 4, 6, 1, 3, 5, 7};

  typedef struct {
    int o;
    int j;
    int a;
    int b;
    int row;
    int beat;
  } model_entry_t;

  // One unmasked edge of a layer
  typedef struct {
    int e;
    int fault_q;
    int j;
    int a;
    int b;
  } model_edge_t;

  // What a window offers its partner at the end of phase 1
  typedef enum int {
    OfferNone,
    OfferCopy,
    OfferTokenAllZero,
    OfferTokenNoPaired,
    OfferTokenStoreErr
  } offer_e;

  // Why a window ran no phase 2
  typedef enum int {
    NoPhase2None,
    NoPhase2ModeClear,
    NoPhase2AllZero,
    NoPhase2StoreErr,
    NoPhase2TokenAllZero,
    NoPhase2TokenNoPaired,
    NoPhase2TokenStoreErr,
    NoPhase2NoPartner,
    NoPhase2PartnerCut,
    NoPhase2Watermark,
    NoPhase2Deadline,
    NoPhase2BothCuts
  } no_phase2_e;

  // How a phase 2 that started ended
  typedef enum int {
    Phase2None,
    Phase2Lower,
    Phase2NotLower,
    Phase2Rescue,
    Phase2Cap,
    Phase2Cut
  } phase2_e;

  // CRC-32 as zlib computes it, over the little-endian bytes of the words
  function automatic logic [31:0] image_crc(logic [63:0] words[$], int unsigned count);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int unsigned n = 0; n < count; n++) begin
      for (int byte_index = 0; byte_index < 8; byte_index++) begin
        crc ^= 32'(words[n][8*byte_index+:8]);
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
        end
      end
    end
    return ~crc;
  endfunction

  function automatic int sat(int value, int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // Image file with one 16-digit word per line and // comments
  function automatic bit read_image_hex(string path, output logic [63:0] words[$]);
    int fd;
    string line;
    logic [63:0] word;
    words = {};
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    line = "";
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 16 || line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%h", word) == 1) words.push_back(word);
    end
    $fclose(fd);
    return 1;
  endfunction

  // Code description of one basis
  class kao_basis_cfg;
    int z;
    int l;
    int m;
    int beats[Rows];
    bit [Rows-1:0] row_mask;
    bit [Cols-1:0] final_mask;
    int bank[Cols];
    model_entry_t entries[$];
    int prior[Cols][Lanes];
    int obs[Cols][Lanes];
    int strength[StrengthSets][Cols][Lanes];
    int cond_prior[Cols][Lanes];
    int partner[Cols];

    function int pi(int c, int a, int b);
      int c1;
      int c2;
      c1 = c / m;
      c2 = c % m;
      return ((c1 + a) % l) * m + ((c2 + b) % m);
    endfunction
  endclass

  // Everything known about one window after its prediction
  class kao_window_state;
    int basis;
    int k;
    int held;
    bit final_window;
    logic [Lanes-1:0] syndrome[WinRounds][Rows];
    logic [Lanes-1:0] hard[WinRounds][Cols];
    int iterations;
    int legs;
    int natural_iterations;
    int natural_legs;
    int solutions;
    int better;
    int natural_better;
    bit better_seen;
    bit natural_better_seen;
    int extra_flips;
    int extra_flip_leg;
    int extra_flip_iteration;
    int extra_flip_lanes;
    int best_weight;
    int leg_unsat[$];
    int leg_iterations[$];
    int committed_leg;
    bit exists[WinRounds][Cols];
    bit in_order[Rows][WinRounds];
    logic [Lanes-1:0] forward[Rows];
    bit forward_in;
    logic [31:0] status;
    logic [31:0] beats[$];
    logic [63:0] record[EscRecordWords];

    // Correlated mode
    bit skipped;
    bit adopted;
    logic [Lanes-1:0] first_hard[WinRounds][Cols];
    int first_solutions;
    int first_legs;
    int first_iterations;
    bit first_cut;
    offer_e offer;
    bit phase2;
    bit natural_phase2_solution;
    int phase2_iterations;
    phase2_e phase2_outcome;
    no_phase2_e no_phase2;
    bit correlated;
    int weight_first;
    int weight_second;
    logic [Lanes-1:0] cond[WinRounds][Cols];
  endclass

  class kao_model;
    // Configuration
    bit cfg_valid;
    int mem_basis;
    int leg_limit;
    int sol_count;
    int scale_mode;
    int scale_param;
    int leg_cap[MaxLegs];
    bit corr_mode;
    int corr_cap;
    kao_basis_cfg cfg[Bases];
    bit esc_enable;

    // Code block whose stream this instance predicts, for the escalation header
    int unsigned block;

    // Stream
    logic [SynDataW-1:0] raw[Bases][$];
    bit last_set[Bases];
    int last_round[Bases];
    bit readout_seen;

    // Windows predicted so far
    kao_window_state windows[Bases][$];

    // First phase of a partner window, run ahead of its own status beat when the other basis
    // needs its copy, and the checks left open until a partner window is predicted
    kao_window_state ahead[Bases][int];
    bit ahead_used[Bases][int];
    string partner_check[Bases][int];
    bit not_ready;
    int unsigned corr_legs;
    int unsigned corr_wins;
    int unsigned adopted_decoded;

    // Detector flips of a round as a flagged window reads it, and mask flips as the commit
    // reads them. Both stay in the store, so every read of the word sees them.
    logic [Lanes-1:0] round_flip[Bases][int][Rows];
    logic [ObsW-1:0] obs_flip[Bases][Cols][Lanes];

    // Decoder state of the window being predicted
    int post[WinRounds][Cols][Lanes];
    int msg[Layers][Lanes][LayerEdges];
    int delta[WinRounds][Cols][Lanes];
    bit exists[WinRounds][Cols];
    int layer_row[$];
    int layer_q[$];
    model_edge_t layer_edges[Layers][$];
    logic [Lanes-1:0] cur_syndrome[WinRounds][Rows];
    int last_unsat;
    bit quiet_run;

    // Check-node and saturation events of natural runs
    bit counting;
    int unsigned event_layers;
    int unsigned event_lanes;
    int unsigned event_ties;
    int unsigned event_ties_below_max;
    int unsigned event_q_saturated;
    int unsigned event_q_at_max;
    int unsigned event_q_clipped;
    int unsigned event_post_saturated;

    function new();
      for (int b = 0; b < Bases; b++) cfg[b] = new();
      cfg_valid  = 0;
      esc_enable = 0;
      clear_events();
      start_run();
    endfunction

    function void clear_events();
      counting = 0;
      event_layers = 0;
      event_lanes = 0;
      event_ties = 0;
      event_ties_below_max = 0;
      event_q_saturated = 0;
      event_q_at_max = 0;
      event_q_clipped = 0;
      event_post_saturated = 0;
    endfunction

    // Image load

    function int unsigned load_image(logic [63:0] words[$], output int unsigned index);
      int unsigned code;
      code = check_image(words, index);
      cfg_valid = (code == 0);
      return code;
    endfunction

    function int unsigned check_image(logic [63:0] words[$], output int unsigned index);
      int valid_count;
      int slot_owner[Rows][MaxBeats][Slots];
      model_entry_t seen[$];
      index = 0;

      // Length and header
      if (words.size() != ImageWords) return int'(CfgErrLength);
      if (words[0][31:0] != ImageMagic || words[0][39:32] != ImageVersion) return int'(CfgErrMagic);
      mem_basis = int'(words[1][0]);
      leg_limit = int'(words[1][7:4]);
      sol_count = int'(words[1][11:8]);
      scale_mode = int'(words[1][12]);
      scale_param = int'(words[1][20:16]);
      corr_mode = words[1][24];
      corr_cap = int'(words[1][37:32]);
      index = 1;
      if (leg_limit < 1 || leg_limit > 8 || sol_count < 1 || sol_count > 8)
        return int'(CfgErrParam);
      if (scale_mode == 0 && scale_param > 7) return int'(CfgErrParam);
      if (scale_mode == 1 && (scale_param < 8 || scale_param > 16)) return int'(CfgErrParam);
      if (corr_mode && corr_cap == 0) return int'(CfgErrParam);
      index = 2;
      for (int leg = 0; leg < MaxLegs; leg++) begin
        leg_cap[leg] = int'(words[2][6*leg+:6]);
        if (leg < leg_limit && leg_cap[leg] == 0) return int'(CfgErrParam);
      end

      // Check the sum of the caps in correlated mode
      if (corr_mode) begin
        int cap_sum;
        cap_sum = corr_cap;
        for (int leg = 0; leg < leg_limit; leg++) cap_sum += leg_cap[leg];
        if (cap_sum > int'(CapSumMax)) return int'(CfgErrParam);
      end

      // Basis sections
      for (int b = 0; b < Bases; b++) begin
        kao_basis_cfg c;
        int base;
        c = cfg[b];
        base = int'(SectionBase[b]);
        index = base;
        c.z = int'(words[base][6:0]);
        c.l = int'(words[base][14:8]);
        c.m = int'(words[base][22:16]);
        c.beats[0] = int'(words[base][26:24]);
        c.beats[1] = int'(words[base][30:28]);
        c.row_mask = words[base][33:32];
        c.final_mask = words[base][47:36];
        if (c.z < 1 || c.z > int'(Lanes) || c.l < 1 || c.l > 64 || c.m < 1 || c.m > 64)
          return int'(CfgErrSize);
        if (c.l * c.m != c.z || c.beats[0] > 4 || c.beats[1] > 4) return int'(CfgErrSize);
        if (corr_mode && b == 1 && (c.z != cfg[0].z || c.l != cfg[0].l || c.m != cfg[0].m))
          return int'(CfgErrGeometry);
        for (int j = 0; j < Cols; j++) c.bank[j] = int'(words[base+1][3*j+:3]);

        // Base table in stream order
        c.entries = {};
        seen = {};
        valid_count = 0;
        foreach (slot_owner[row, beat, slot]) slot_owner[row][beat][slot] = -1;
        for (int row = 0; row < Rows; row++) begin
          for (int beat = 0; beat < MaxBeats; beat++) begin
            for (int position = 0; position < Slots; position++) begin
              logic [31:0] field;
              model_entry_t entry;
              int slot;
              index = base + 2 + (row * 4 + beat) * 4 + position / 2;
              field = words[index][32*(position%2)+:32];
              if (!field[0]) continue;
              entry.o = int'(field[1]);
              entry.j = int'(field[7:4]);
              entry.a = int'(field[13:8]);
              entry.b = int'(field[21:16]);
              entry.row = row;
              entry.beat = beat;
              if (entry.j >= Cols) return int'(CfgErrColumn);
              if (entry.a >= c.l || entry.b >= c.m) return int'(CfgErrShift);
              if (beat >= c.beats[row]) return int'(CfgErrDegree);
              slot = (c.bank[entry.j] - entry.o + Slots) % Slots;
              if (slot_owner[row][beat][slot] >= 0) return int'(CfgErrConflict);
              foreach (seen[n]) begin
                if (seen[n].row == row && seen[n].o == entry.o && seen[n].j == entry.j &&
                    seen[n].a == entry.a && seen[n].b == entry.b)
                  return int'(CfgErrDuplicate);
              end
              foreach (seen[n]) begin
                if (seen[n].row != row || seen[n].o != entry.o || seen[n].j != entry.j) continue;
                if (beat == 0 || slot_owner[row][beat-1][slot] != entry.o * Cols + entry.j)
                  return int'(CfgErrPlacement);
              end
              valid_count++;
              if (valid_count > int'(MaxRoundEntries)) return int'(CfgErrEntries);
              slot_owner[row][beat][slot] = entry.o * Cols + entry.j;
              seen.push_back(entry);
              c.entries.push_back(entry);
            end
          end
        end

        // Tables
        for (int j = 0; j < Cols; j++) begin
          for (int lane = 0; lane < Lanes; lane++) begin
            int prior_word;
            logic [3:0] nibble;
            prior_word = base + SectionPriors + PriorWordsPerCol * j + lane / 8;
            c.prior[j][lane] = int'(words[prior_word][8*(lane%8)+:6]);
            c.cond_prior[j][lane] = int'(words[prior_word+CondPriorWords][8*(lane%8)+:6]);
            c.obs[j][lane] = int'(words[base+SectionObs+16*j+lane/4][16*(lane%4)+:16]);
            for (int set = 0; set < StrengthSets; set++) begin
              nibble = words[base+SectionStrengths+4*(12*set+j)+lane/16][4*(lane%16)+:4];
              c.strength[set][j][lane] = int'($signed(nibble));
            end
          end
        end

        // Read the partner table, which only correlated mode checks
        index = base + SectionPartner;
        for (int j = 0; j < Cols; j++) begin
          logic [PartnerFieldW-1:0] field;
          field = words[index][PartnerFieldW*j+:PartnerFieldW];
          c.partner[j] = field[4] ? int'(field[3:0]) : -1;
          if (corr_mode && c.partner[j] >= int'(Cols)) return int'(CfgErrPartner);
        end
        if (corr_mode && b == 1) begin
          for (int j = 0; j < Cols; j++) begin
            if (cfg[0].partner[j] >= 0 && cfg[1].partner[cfg[0].partner[j]] != j)
              return int'(CfgErrPairing);
            if (cfg[1].partner[j] >= 0 && cfg[0].partner[cfg[1].partner[j]] != j)
              return int'(CfgErrPairing);
          end
        end
      end

      // Checksum
      index = CrcWord;
      if (words[CrcWord][31:0] != image_crc(words, CrcWord)) return int'(CfgErrCrc);
      index = 0;
      return int'(CfgOk);
    endfunction

    // Stream

    function void set_esc_enable(bit enable);
      esc_enable = enable;
    endfunction

    function void start_run();
      for (int b = 0; b < Bases; b++) begin
        raw[b] = {};
        last_set[b] = 0;
        last_round[b] = -1;
        windows[b] = {};
        ahead[b].delete();
        partner_check[b].delete();
      end
      readout_seen = 0;
      not_ready = 0;
      corr_legs = 0;
      corr_wins = 0;
      adopted_decoded = 0;
    endfunction

    function void push_beat(logic [127:0] data, logic [15:0] round, bit basis, bit final_flag,
                            bit last_flag = 0);
      raw[basis].push_back(data);

      // Take the last round of the other basis from its flagged beat
      if (last_flag && !final_flag && basis != mem_basis[0] && !last_set[basis]) begin
        last_set[basis]   = 1;
        last_round[basis] = raw[basis].size() - 1;
      end
      if (final_flag) begin
        readout_seen = 1;
        last_set[basis] = 1;
        last_round[basis] = raw[basis].size() - 1;
        if (!last_set[!basis]) begin
          last_set[!basis]   = 1;
          last_round[!basis] = raw[basis].size() - 2;
        end
      end
    endfunction

    function void stop();
      for (int b = 0; b < Bases; b++) begin
        if (!last_set[b]) begin
          last_set[b]   = 1;
          last_round[b] = raw[b].size() - 1;
        end
      end
    endfunction

    function bit last_known(bit basis);
      return last_set[basis];
    endfunction

    function int unsigned window_count(bit basis);
      if (!last_set[basis] || last_round[basis] < 0) return 0;
      return int'(last_round[basis] / 4) + 1;
    endfunction

    // Detectors

    function logic [Lanes-1:0] lane_mask(int basis);
      return (cfg[basis].z == 64) ? '1 : ((64'd1 << cfg[basis].z) - 64'd1);
    endfunction

    function logic [Lanes-1:0] detector(int basis, int n, int row);
      logic [Lanes-1:0] word;
      if (cfg[basis].beats[row] == 0) return '0;
      if (n == 0) begin
        if (basis != mem_basis || !cfg[basis].row_mask[row]) return '0;
        word = raw[basis][0][64*row+:64];
      end else begin
        word = raw[basis][n][64*row+:64] ^ raw[basis][n-1][64*row+:64];
      end
      return word & lane_mask(basis);
    endfunction

    // Window setup

    // Find the rounds held by window k. A full window resolves once its eighth round is in,
    // because the final-round column mask applies to the readout round only, and that round
    // sets the last round as it arrives.
    function bit window_bounds(int basis, int k, output int held, output bit known_last,
                               output bit final_window);
      int first;
      first = 4 * k;
      known_last = 0;
      final_window = 0;
      held = 0;
      if (last_set[basis]) begin
        if (last_round[basis] < first) return 0;
        known_last = (last_round[basis] <= first + 7);
        held = known_last ? last_round[basis] - first + 1 : 8;
        final_window = (k == last_round[basis] / 4);
        return (raw[basis].size() > first + held - 1);
      end
      held = 8;
      return (raw[basis].size() > first + 7);
    endfunction

    function void build_layers(int basis, int k, int held, bit known_last);
      kao_basis_cfg c;
      c = cfg[basis];
      layer_row = {};
      layer_q = {};
      for (int lid = 0; lid < Layers; lid++) layer_edges[lid] = {};
      for (int q = 0; q < WinRounds; q++) begin
        for (int j = 0; j < Cols; j++) begin
          exists[q][j] = (q < held) && !(known_last && readout_seen && basis == mem_basis &&
                                         q == held - 1 && !c.final_mask[j]);
        end
      end
      for (int row = 0; row < Rows; row++) begin
        for (int step = 0; step < WinRounds; step++) begin
          int q;
          int lid;
          q = RoundOrder[step];
          if (q >= held || c.beats[row] == 0) continue;
          if (k == 0 && q == 0 && (basis != mem_basis || !c.row_mask[row])) continue;
          lid = row * WinRounds + q;
          layer_row.push_back(row);
          layer_q.push_back(q);
          foreach (c.entries[n]) begin
            model_edge_t edge_item;
            int position;
            if (c.entries[n].row != row) continue;
            if (q - c.entries[n].o < 0) continue;
            if (!exists[q-c.entries[n].o][c.entries[n].j]) continue;
            edge_item.e = c.entries[n].beat * Slots +
                          (c.bank[c.entries[n].j] + q - c.entries[n].o + Slots) % Slots;
            edge_item.fault_q = q - c.entries[n].o;
            edge_item.j = c.entries[n].j;
            edge_item.a = c.entries[n].a;
            edge_item.b = c.entries[n].b;

            // Keep the edges sorted by edge number
            position = layer_edges[lid].size();
            while (position > 0 && layer_edges[lid][position-1].e > edge_item.e) position--;
            layer_edges[lid].insert(position, edge_item);
          end
        end
      end
    endfunction

    // Start window k once it is next in order and its rounds are in
    function bit open_window(bit basis, int unsigned k, string action, output kao_window_state w,
                             output bit known_last, output string why);
      int held;
      bit final_window;
      w   = null;
      why = "";
      if (k != windows[basis].size()) begin
        why = $sformatf("window %0d %s out of order, expected window %0d", k, action,
                        windows[basis].size());
        return 0;
      end
      if (!window_bounds(int'(basis), k, held, known_last, final_window)) begin
        why = $sformatf("window %0d of basis %0d cannot be resolved from the rounds pushed so far",
                        k, basis);
        return 0;
      end
      w = new();
      w.basis = int'(basis);
      w.k = k;
      w.held = held;
      w.final_window = final_window;
      return 1;
    endfunction

    // Fill in the syndrome and layers of window w and say whether any detector is set. With
    // as_read set, the detector flips of the store apply as well.
    function bit prepare_window(kao_window_state w, bit known_last, bit as_read);
      kao_basis_cfg c;
      int first;
      bit nonzero;
      c = cfg[w.basis];
      first = 4 * w.k;

      // Read the detectors
      for (int q = 0; q < WinRounds; q++) begin
        for (int row = 0; row < Rows; row++) begin
          w.syndrome[q][row] = (q < w.held) ? detector(w.basis, first + q, row) : '0;
          if (as_read && q < w.held && round_flip[w.basis].exists(first + q)) begin
            w.syndrome[q][row] ^= round_flip[w.basis][first+q][row] & lane_mask(w.basis);
          end
        end
      end

      // Patch the boundary from the window before
      w.forward = '{default: '0};
      w.forward_in = 0;
      if (w.k > 0) begin
        kao_window_state previous;
        previous = windows[w.basis][w.k-1];
        foreach (c.entries[n]) begin
          if (c.entries[n].o != 1) continue;
          for (int lane = 0; lane < c.z; lane++) begin
            w.syndrome[0][c.entries[n].row][lane] ^=
                previous.hard[3][c.entries[n].j][c.pi(lane, c.entries[n].a, c.entries[n].b)];
          end
        end

        // Forward the residual of an unconverged window
        if (previous.status[26]) begin
          residual(previous, w.forward);
          w.forward_in = 1;
          for (int row = 0; row < Rows; row++) w.syndrome[0][row] ^= w.forward[row];
        end
      end

      // Note any set detector, then build the layers
      nonzero = 0;
      for (int q = 0; q < WinRounds; q++) begin
        for (int row = 0; row < Rows; row++) if (w.syndrome[q][row] != '0) nonzero = 1;
      end
      build_layers(w.basis, w.k, w.held, known_last);
      w.exists   = exists;
      w.in_order = '{default: 0};
      foreach (layer_row[n]) w.in_order[layer_row[n]][layer_q[n]] = 1;
      return nonzero;
    endfunction

    // Engine

    function int scale(int value);
      int scaled;
      if (scale_mode == 0) scaled = (value > scale_param) ? value - scale_param : 0;
      else scaled = (value * scale_param) / 16;
      return scaled;
    endfunction

    function void inject(int basis, int leg);
      kao_basis_cfg c;
      c = cfg[basis];
      for (int q = 0; q < WinRounds; q++) begin
        for (int j = 0; j < Cols; j++) begin
          for (int lane = 0; lane < Lanes; lane++) begin
            int lambda;
            int gamma;
            if (!exists[q][j] || lane >= c.z) begin
              post[q][j][lane] = 0;
              continue;
            end
            lambda = c.prior[j][lane];
            if (leg == 0) begin
              post[q][j][lane] = lambda;
            end else begin
              gamma = c.strength[(leg-1)%StrengthSets][j][lane];
              post[q][j][lane] =
                  sat(lambda + ((gamma * (post[q][j][lane] - lambda)) >>> 3), PostMax);
            end
          end
        end
      end
    endfunction

    // Run one iteration over every layer
    function bit iterate(int basis, bit zero_msg);
      kao_basis_cfg c;
      bit held;
      bit flipped;
      c = cfg[basis];
      held = 1;
      flipped = 0;
      last_unsat = 0;
      foreach (layer_row[n]) begin
        int row;
        int q;
        int lid;
        int count;
        bit touched[WinRounds][Cols];
        row = layer_row[n];
        q = layer_q[n];
        lid = row * WinRounds + q;
        count = layer_edges[lid].size();
        touched = '{default: 0};
        if (counting && count > 0) begin
          event_layers++;
          event_lanes += c.z;
        end

        for (int lane = 0; lane < c.z; lane++) begin
          bit parity;
          bit sign_xor;
          int min1;
          int min2;
          int index;
          int scaled1;
          int scaled2;
          int lanes_v[LayerEdges];
          int r_old[LayerEdges];
          bit sign_bit[LayerEdges];
          parity = cur_syndrome[q][row][lane];
          sign_xor = 0;
          min1 = MagMax;
          min2 = MagMax;
          index = -1;

          // Read, Q and minimum search
          for (int x = 0; x < count; x++) begin
            model_edge_t ed;
            int p_old;
            int q_value;
            int magnitude;
            ed = layer_edges[lid][x];
            lanes_v[x] = c.pi(lane, ed.a, ed.b);
            p_old = post[ed.fault_q][ed.j][lanes_v[x]];
            r_old[x] = zero_msg ? 0 : msg[lid][lane][ed.e];
            parity ^= (p_old < 0);
            if (counting && (p_old - r_old[x] > PostMax || p_old - r_old[x] < -PostMax))
              event_q_saturated++;
            q_value = sat(p_old - r_old[x], PostMax);
            if (counting && (q_value == PostMax || q_value == -PostMax)) event_q_at_max++;
            if (counting && (q_value > int'(MagMax) || q_value < -int'(MagMax))) event_q_clipped++;
            magnitude = (q_value < 0) ? -q_value : q_value;
            if (magnitude > MagMax) magnitude = MagMax;
            sign_bit[x] = (q_value < 0);
            sign_xor ^= sign_bit[x];
            if (magnitude < min1) begin
              min2  = min1;
              min1  = magnitude;
              index = ed.e;
            end else if (magnitude < min2) begin
              min2 = magnitude;
            end
          end
          if (parity) begin
            held = 0;
            last_unsat++;
          end
          if (counting && count > 1 && min1 == min2) begin
            event_ties++;
            if (min1 < int'(MagMax)) event_ties_below_max++;
          end
          scaled1 = scale(min1);
          scaled2 = scale(min2);

          // New messages and their change
          for (int x = 0; x < count; x++) begin
            model_edge_t ed;
            int magnitude;
            int r_new;
            ed = layer_edges[lid][x];
            magnitude = (ed.e == index) ? scaled2 : scaled1;
            r_new = (cur_syndrome[q][row][lane] ^ sign_xor ^ sign_bit[x]) ? -magnitude : magnitude;
            msg[lid][lane][ed.e] = r_new;
            delta[ed.fault_q][ed.j][lanes_v[x]] += r_new - r_old[x];
            touched[ed.fault_q][ed.j] = 1;
          end
        end

        // Write-back with one saturation per column lane
        for (int fq = 0; fq < WinRounds; fq++) begin
          for (int j = 0; j < Cols; j++) begin
            if (!touched[fq][j]) continue;
            for (int lane = 0; lane < c.z; lane++) begin
              int p_new;
              if (counting && (post[fq][j][lane] + delta[fq][j][lane] > PostMax ||
                               post[fq][j][lane] + delta[fq][j][lane] < -PostMax))
                event_post_saturated++;
              p_new = sat(post[fq][j][lane] + delta[fq][j][lane], PostMax);
              if ((p_new < 0) != (post[fq][j][lane] < 0)) flipped = 1;
              post[fq][j][lane]  = p_new;
              delta[fq][j][lane] = 0;
            end
          end
        end
      end
      return held && !flipped;
    endfunction

    function void hard_decision(int basis, output logic [Lanes-1:0] hard[WinRounds][Cols]);
      for (int q = 0; q < WinRounds; q++) begin
        for (int j = 0; j < Cols; j++) begin
          for (int lane = 0; lane < Lanes; lane++) hard[q][j][lane] = (post[q][j][lane] < 0);
        end
      end
    endfunction

    function int weight(int basis, logic [Lanes-1:0] hard[WinRounds][Cols]);
      int total;
      total = 0;
      for (int q = 0; q < WinRounds; q++) begin
        for (int j = 0; j < Cols; j++) begin
          if (!exists[q][j]) continue;
          for (int lane = 0; lane < cfg[basis].z; lane++) begin
            if (hard[q][j][lane]) total += cfg[basis].prior[j][lane];
          end
        end
      end
      return total;
    endfunction

    // Run one more iteration on a copy of the state after a converged iteration and record
    // whether it would flip a hard decision. The decoder must drop those writes.
    function void check_extra_iteration(kao_window_state w,
                                        logic [Lanes-1:0] converged_hard[WinRounds][Cols]);
      int saved_post[WinRounds][Cols][Lanes];
      int saved_msg[Layers][Lanes][LayerEdges];
      logic [Lanes-1:0] trial[WinRounds][Cols];
      bit saved_counting;
      int saved_unsat;
      int lanes_changed;
      saved_post = post;
      saved_msg = msg;
      saved_counting = counting;
      saved_unsat = last_unsat;
      counting = 0;
      void'(iterate(w.basis, 0));
      hard_decision(w.basis, trial);
      lanes_changed = 0;
      for (int q = 0; q < WinRounds; q++) begin
        for (int j = 0; j < Cols; j++) begin
          lanes_changed += $countones(trial[q][j] ^ converged_hard[q][j]);
        end
      end
      if (lanes_changed > 0) begin
        if (w.extra_flips == 0) begin
          w.extra_flip_leg = w.legs - 1;
          w.extra_flip_iteration = w.iterations;
          w.extra_flip_lanes = lanes_changed;
        end
        w.extra_flips++;
      end
      post = saved_post;
      msg = saved_msg;
      counting = saved_counting;
      last_unsat = saved_unsat;
    endfunction

    // Run the legs of a window. With cut set, no leg starts once cut_legs have started and no
    // iteration starts once cut_iterations have run, and the result says whether the cut ended it.
    function bit run_legs(kao_window_state w, bit cut, int cut_legs, int cut_iterations,
                          output bit leg0_cut_inside);
      logic [Lanes-1:0] best[WinRounds][Cols];
      logic [Lanes-1:0] candidate[WinRounds][Cols];
      logic [Lanes-1:0] first[WinRounds][Cols];
      logic [Lanes-1:0] fallback[WinRounds][Cols];
      int fallback_unsat;
      bit stopped;
      w.legs = 0;
      w.iterations = 0;
      w.solutions = 0;
      w.best_weight = 0;
      w.better = 0;
      w.better_seen = 0;
      w.extra_flips = 0;
      w.extra_flip_leg = -1;
      w.extra_flip_iteration = -1;
      w.extra_flip_lanes = 0;
      w.leg_unsat = {};
      w.leg_iterations = {};
      w.committed_leg = -1;
      fallback_unsat = 0;
      stopped = 0;
      leg0_cut_inside = 0;
      counting = !cut && !quiet_run;
      while (w.legs < leg_limit && w.solutions < sol_count) begin
        int leg_iterations;
        bit converged;
        bit leg_cut;
        if (cut && w.legs == cut_legs) begin
          stopped = 1;
          break;
        end
        inject(w.basis, w.legs);
        w.legs++;
        leg_iterations = 0;
        converged = 0;
        leg_cut = 0;
        while (leg_iterations < leg_cap[w.legs-1]) begin
          if (cut && w.iterations == cut_iterations) begin
            stopped = 1;
            leg_cut = 1;
            leg0_cut_inside = (w.legs == 1);
            break;
          end
          converged = iterate(w.basis, leg_iterations == 0);
          leg_iterations++;
          w.iterations++;
          if (converged) break;
        end
        if (converged) begin
          int candidate_weight;
          hard_decision(w.basis, candidate);
          if (!cut && !quiet_run) check_extra_iteration(w, candidate);
          candidate_weight = weight(w.basis, candidate);
          if (w.solutions > 0 && candidate_weight < w.best_weight) w.better++;
          if (w.solutions == 0) first = candidate;
          if (w.solutions == 0 || candidate_weight < w.best_weight) begin
            best = candidate;
            w.best_weight = candidate_weight;
          end
          w.solutions++;
        end

        // Score a completed leg, keep the first with the fewest failing parities
        if (!converged && !leg_cut) begin
          if (w.committed_leg < 0 || last_unsat < fallback_unsat) begin
            hard_decision(w.basis, fallback);
            fallback_unsat  = last_unsat;
            w.committed_leg = w.legs - 1;
          end
          w.leg_unsat.push_back(last_unsat);
        end else begin
          w.leg_unsat.push_back(-1);
        end
        w.leg_iterations.push_back(leg_iterations);
        if (stopped) break;
      end

      counting = 0;

      // Note whether a later, lighter solution changes a committed round
      for (int q = 0; q < CommitRounds && q < w.held; q++) begin
        for (int j = 0; j < Cols; j++) begin
          if (w.better > 0 && best[q][j] != first[q][j]) w.better_seen = 1;
        end
      end

      // Committed hard decision. The final posterior counts only when leg 0 was cut.
      if (w.solutions > 0) begin
        w.hard = best;
        w.committed_leg = -1;
      end else if (w.committed_leg >= 0) begin
        w.hard = fallback;
      end else begin
        hard_decision(w.basis, w.hard);
      end
      return stopped;
    endfunction

    // Residual of a window over the layers of its committed rounds, from its decoded syndrome
    // and its committed hard decision
    function void residual(kao_window_state w, output logic [Lanes-1:0] forward[Rows]);
      kao_basis_cfg c;
      c = cfg[w.basis];
      forward = '{default: '0};
      for (int row = 0; row < Rows; row++) begin
        for (int q = 0; q < CommitRounds; q++) begin
          if (!w.in_order[row][q]) continue;
          for (int lane = 0; lane < c.z; lane++) begin
            bit parity;
            parity = w.syndrome[q][row][lane];
            foreach (c.entries[n]) begin
              int fault_q;
              if (c.entries[n].row != row) continue;
              fault_q = q - c.entries[n].o;
              if (fault_q < 0 || !w.exists[fault_q][c.entries[n].j]) continue;
              parity ^= w.hard[fault_q][c.entries[n].j][c.pi(lane, c.entries[n].a, c.entries[n].b)];
            end
            forward[row][lane] ^= parity;
          end
        end
      end
    endfunction

    // Correlated mode

    function void inject_cond(int basis, logic [Lanes-1:0] cond[WinRounds][Cols]);
      kao_basis_cfg c;
      c = cfg[basis];
      for (int q = 0; q < WinRounds; q++) begin
        for (int j = 0; j < Cols; j++) begin
          for (int lane = 0; lane < Lanes; lane++) begin
            if (!exists[q][j] || lane >= c.z) post[q][j][lane] = 0;
            else if (cond[q][j][lane]) post[q][j][lane] = c.cond_prior[j][lane];
            else post[q][j][lane] = c.prior[j][lane];
          end
        end
      end
    endfunction

    // Weight under the conditioned priors Lambda'
    function int cond_weight(int basis, logic [Lanes-1:0] hard[WinRounds][Cols],
                             logic [Lanes-1:0] cond[WinRounds][Cols]);
      int total;
      total = 0;
      for (int q = 0; q < WinRounds; q++) begin
        for (int j = 0; j < Cols; j++) begin
          if (!exists[q][j]) continue;
          for (int lane = 0; lane < cfg[basis].z; lane++) begin
            if (!hard[q][j][lane]) continue;
            total += cond[q][j][lane] ? cfg[basis].cond_prior[j][lane] : cfg[basis].prior[j][lane];
          end
        end
      end
      return total;
    endfunction

    // What window w offers window k of the other basis, which holds dest_held rounds, and the
    // conditioning word that a copy carries
    function offer_e offer_of(kao_window_state w, int dest_held,
                              output logic [Lanes-1:0] cond[WinRounds][Cols]);
      kao_basis_cfg dest;
      bit any;
      dest = cfg[!w.basis[0]];
      cond = '{default: '0};
      if (w.adopted) return OfferTokenStoreErr;
      if (w.skipped) return OfferTokenAllZero;
      any = 0;
      for (int q = 0; q < WinRounds; q++) begin
        if (q >= w.held || q >= dest_held || 4 * w.k + q == 0) continue;
        for (int j = 0; j < Cols; j++) begin
          if (dest.partner[j] < 0) continue;
          cond[q][j] = w.first_hard[q][dest.partner[j]] & lane_mask(!w.basis[0]);
          if (cond[q][j] != '0) any = 1;
        end
      end
      return any ? OfferCopy : OfferTokenNoPaired;
    endfunction

    // Run the first phase of a window whose syndrome and layers are prepared
    function void first_phase(kao_window_state w, bit nonzero, bit quiet);
      bit leg0_cut_inside;
      bit saved_counting;
      w.skipped = !nonzero;
      if (nonzero) begin
        saved_counting = counting;
        quiet_run = quiet;
        void'(run_legs(w, 0, 0, 0, leg0_cut_inside));
        quiet_run = 0;
        counting  = saved_counting;
      end else begin
        w.legs = 0;
        w.iterations = 0;
        w.solutions = 0;
        w.committed_leg = -1;
        w.leg_unsat = {};
        w.leg_iterations = {};
        w.hard = '{default: '0};
      end
      w.natural_legs = w.legs;
      w.natural_iterations = w.iterations;
      w.natural_better = w.better;
      w.natural_better_seen = w.better_seen;
    endfunction

    // Window k of the other basis, as predicted, or run ahead to the end of its first phase.
    // Returns 0 while its existence or its rounds are not known yet.
    function bit partner_state(bit basis, int unsigned k, output kao_window_state partner,
                               output bit partner_exists);
      bit other;
      int held;
      bit known_last;
      bit final_window;
      bit nonzero;
      other = !basis;
      partner = null;
      partner_exists = 0;
      if (k < windows[other].size()) begin
        partner = windows[other][k];
        partner_exists = 1;
        return 1;
      end

      // The window exists once its first round is in or the last round lies at or after it
      if (last_set[other]) partner_exists = (last_round[other] >= 4 * int'(k));
      else if (raw[other].size() > 4 * k) partner_exists = 1;
      else return 0;
      if (!partner_exists) return 1;
      if (ahead[other].exists(k)) begin
        partner = ahead[other][k];
        return 1;
      end

      // Run its first phase from the predicted window before it
      if (k != windows[other].size()) return 0;
      if (!window_bounds(int'(other), int'(k), held, known_last, final_window)) return 0;
      partner = new();
      partner.basis = int'(other);
      partner.k = k;
      partner.held = held;
      partner.final_window = final_window;
      nonzero = prepare_window(partner, known_last, 0);
      cur_syndrome = partner.syndrome;
      first_phase(partner, nonzero, 1);
      partner.first_hard = partner.hard;
      ahead[other][k] = partner;
      return 1;
    endfunction

    // Phase 2 from the conditioning word of window w. With cut set, no iteration starts once
    // cut_iterations have run. Returns whether the leg converged and leaves its decision in hard.
    function bit second_phase(kao_window_state w, bit cut, int cut_iterations,
                              output int iterations,
                              output logic [Lanes-1:0] hard[WinRounds][Cols]);
      bit converged;
      bit saved_counting;
      saved_counting = counting;
      counting = !cut;
      inject_cond(w.basis, w.cond);
      iterations = 0;
      converged  = 0;
      while (iterations < corr_cap) begin
        if (cut && iterations == cut_iterations) break;
        converged = iterate(w.basis, iterations == 0);
        iterations++;
        if (converged) break;
      end
      hard_decision(w.basis, hard);
      if (converged && !cut) begin
        w.legs = w.first_legs + 1;
        w.iterations = w.first_iterations + iterations;
        check_extra_iteration(w, hard);
      end
      counting = saved_counting;
      return converged;
    endfunction

    // Decide and run phase 2 of window w after its first phase. The status beat tells whether
    // phase 2 started and where a cut took it. Without a beat (no legs) the natural run applies.
    function bit correlate(kao_window_state w, kao_window_state partner, bit partner_exists,
                           logic [31:0] dut_status, output string why);
      offer_e incoming;
      bit follow;
      bit expected;
      bit ran;
      bit any_cut;
      bit converged;
      int dut_legs;
      int dut_iterations;
      int natural_second;
      logic [Lanes-1:0] second[WinRounds][Cols];
      why = "";
      dut_legs = int'(dut_status[24:21]);
      dut_iterations = int'(dut_status[20:12]);
      any_cut = dut_status[27] || dut_status[28];
      follow = (dut_legs != 0);
      incoming = OfferNone;
      w.cond = '{default: '0};
      if (partner_exists) incoming = offer_of(partner, w.held, w.cond);

      // Find the reason from the rules alone
      if (w.skipped) w.no_phase2 = NoPhase2AllZero;
      else if (!partner_exists) w.no_phase2 = NoPhase2NoPartner;
      else if (incoming == OfferTokenAllZero) w.no_phase2 = NoPhase2TokenAllZero;
      else if (incoming == OfferTokenNoPaired) w.no_phase2 = NoPhase2TokenNoPaired;
      else if (incoming == OfferTokenStoreErr) w.no_phase2 = NoPhase2TokenStoreErr;
      else w.no_phase2 = NoPhase2None;
      expected = (w.no_phase2 == NoPhase2None);
      ran = follow ? (!w.skipped && dut_legs == w.natural_legs + 1) : expected;
      if (ran && !expected) begin
        why = $sformatf(
            "phase 2 started (%0d legs after %0d in phase 1), but %s",
            dut_legs,
            w.natural_legs,
            w.no_phase2.name()
        );
        return 0;
      end

      // Run the natural phase 2, which the natural counts include
      if (expected) begin
        converged = second_phase(w, 0, 0, natural_second, second);
        w.natural_phase2_solution = converged;
        w.natural_legs = w.natural_legs + 1;
        w.natural_iterations = w.natural_iterations + natural_second;
      end

      // Follow a phase 2 that started to its cut or its end
      if (ran) begin
        corr_legs++;
        w.phase2 = 1;
        w.legs = w.first_legs + 1;
        w.weight_first = cond_weight(w.basis, w.first_hard, w.cond);
        if (any_cut) begin
          w.phase2_iterations = dut_iterations - w.first_iterations;
          if (w.phase2_iterations < 0 || w.phase2_iterations >= natural_second) begin
            why = $sformatf(
                "phase 2 cut after %0d iterations, outside its natural run of %0d iterations",
                w.phase2_iterations,
                natural_second
            );
            return 0;
          end
          w.iterations = dut_iterations;
          w.phase2_outcome = Phase2Cut;
          w.hard = w.first_hard;
          return 1;
        end
        w.phase2_iterations = natural_second;
        w.iterations = w.first_iterations + natural_second;
        if (!converged) begin
          w.phase2_outcome = Phase2Cap;
          w.hard = w.first_hard;
          return 1;
        end
        w.weight_second = cond_weight(w.basis, second, w.cond);
        if (w.first_solutions == 0) w.phase2_outcome = Phase2Rescue;
        else if (w.weight_second < w.weight_first) w.phase2_outcome = Phase2Lower;
        else w.phase2_outcome = Phase2NotLower;
        w.correlated = (w.phase2_outcome != Phase2NotLower);
        w.hard = w.correlated ? second : w.first_hard;
        if (w.correlated) corr_wins++;
        return 1;
      end

      // Find the cut that kept phase 2 from starting after a copy, here or in the partner
      w.legs = w.first_legs;
      w.iterations = w.first_iterations;
      w.hard = w.first_hard;
      if (!expected) return 1;
      if (any_cut) begin
        if (dut_status[27] && dut_status[28]) w.no_phase2 = NoPhase2BothCuts;
        else if (dut_status[27]) w.no_phase2 = NoPhase2Watermark;
        else w.no_phase2 = NoPhase2Deadline;
        return 1;
      end
      w.no_phase2 = NoPhase2PartnerCut;
      if (w.k < windows[!w.basis[0]].size()) begin
        why = partner_cut_problem(windows[!w.basis[0]][w.k]);
        return (why == "");
      end
      partner_check[!w.basis[0]][w.k] = $sformatf(
          "window %0d of basis %0d ran no phase 2 after its copy, with no cut of its own",
          w.k,
          w.basis
      );
      return 1;
    endfunction

    // A partner that kept a window from phase 2 must carry a cut and have run no phase 2
    function string partner_cut_problem(kao_window_state partner);
      if (partner.adopted) return "";
      if (!partner.status[27] && !partner.status[28]) begin
        return
            $sformatf("no phase 2 after a copy, but partner window %0d carries no cut", partner.k);
      end
      if (partner.phase2) begin
        return $sformatf("no phase 2 after a copy, but partner window %0d ran its own phase 2",
                         partner.k);
      end
      return "";
    endfunction

    // Checks of window w against its partner once both are predicted
    function string partner_checks(kao_window_state w);
      kao_window_state partner;
      logic [Lanes-1:0] cond[WinRounds][Cols];
      offer_e offer;
      string problem;
      problem = "";
      if (partner_check[w.basis].exists(w.k)) begin
        problem = partner_cut_problem(w);
        if (problem != "") problem = {partner_check[w.basis][w.k], ": ", problem};
        partner_check[w.basis].delete(w.k);
      end
      if (problem != "" || w.k >= windows[!w.basis[0]].size()) return problem;
      partner = windows[!w.basis[0]][w.k];
      if (!partner.phase2) return "";
      offer = offer_of(w, partner.held, cond);
      if (offer != OfferCopy) begin
        return $sformatf("partner window %0d ran phase 2, but this window offers %s", w.k,
                         offer.name());
      end
      if (cond != partner.cond) begin
        return $sformatf(
            "partner window %0d ran phase 2 on a copy that differs from this window's first decision",
            w.k
        );
      end
      return "";
    endfunction

    // Prediction

    function bit predict_window(bit basis, int unsigned k, logic [31:0] dut_status, bit debug,
                                output logic [31:0] beats[$], output string why);
      kao_window_state w;
      kao_window_state partner;
      kao_basis_cfg c;
      bit partner_exists;
      bit known_last;
      bit nonzero;
      bit watermark_cut;
      bit deadline_cut;
      bit converged_flag;
      bit unconverged_flag;
      bit skipped;
      bit stopped;
      bit leg0_cut_inside;
      bit wait_cut;
      logic [31:0] status;
      beats = {};
      why = "";
      not_ready = 0;
      c = cfg[basis];

      // Window order and bounds
      if (!cfg_valid) begin
        why = "no valid image loaded";
        return 0;
      end
      if (!open_window(basis, k, "predicted", w, known_last, why)) return 0;

      // Run the partner's first phase ahead, before this window takes the engine state
      partner = null;
      partner_exists = 0;
      if (corr_mode && !partner_state(basis, k, partner, partner_exists)) begin
        not_ready = 1;
        why = $sformatf("window %0d of basis %0d is not resolved yet, so its copy is unknown", k,
                        !basis);
        return 0;
      end

      // Detectors and the boundary patch
      nonzero = prepare_window(w, known_last, 0);
      cur_syndrome = w.syndrome;

      // Natural run first, then the cut run if the DUT reports one
      watermark_cut = dut_status[27];
      deadline_cut = dut_status[28];
      skipped = !nonzero;
      wait_cut = 0;
      first_phase(w, nonzero, 0);
      // Accept a cut of the token wait on an all-zero window in correlated mode
      if (skipped) begin
        if ((watermark_cut || deadline_cut) && !corr_mode) begin
          why = $sformatf("window %0d is all-zero and is never decoded, but a cut is reported", k);
          return 0;
        end
      end else if (watermark_cut || deadline_cut) begin
        int cut_legs;
        int cut_iterations;
        cut_legs = int'(dut_status[24:21]);
        cut_iterations = int'(dut_status[20:12]);

        // In correlated mode a cut can also come inside phase 2, or after phase 1 in a window
        // that waits for its partner
        wait_cut = corr_mode && partner_exists && cut_legs == w.natural_legs &&
            cut_iterations == w.natural_iterations;
        if (!wait_cut && !(corr_mode && cut_legs == w.natural_legs + 1)) begin
          if (cut_legs < 1 || cut_iterations < 1) begin
            why = $sformatf(
                "cut before the first iteration of leg 0 (legs %0d, iterations %0d)",
                cut_legs,
                cut_iterations
            );
            return 0;
          end

          // Check every flagged cut at the point the counts give. A watermark and a deadline
          // that end the window at one boundary both flag it, so both are checked there.
          stopped = run_legs(w, 1, cut_legs, cut_iterations, leg0_cut_inside);
          if (!stopped) begin
            why = $sformatf(
                {
                  "cut at legs %0d, iterations %0d, but the natural run ends earlier ",
                  "at legs %0d, iterations %0d"
                },
                cut_legs,
                cut_iterations,
                w.natural_legs,
                w.natural_iterations
            );
            return 0;
          end
          if (w.legs != cut_legs || w.iterations != cut_iterations) begin
            why = $sformatf(
                {
                  "cut at legs %0d, iterations %0d is not an iteration boundary of the ",
                  "natural run (legs %0d, iterations %0d)"
                },
                cut_legs,
                cut_iterations,
                w.natural_legs,
                w.natural_iterations
            );
            return 0;
          end

          // The check in the wait can add a watermark flag to a deadline cut in leg 0
          if (watermark_cut && leg0_cut_inside && !(corr_mode && partner_exists && deadline_cut))
          begin
            why = $sformatf(
                "watermark cut inside leg 0 (iterations %0d%s)",
                cut_iterations,
                deadline_cut ? ", with a deadline cut" : ""
            );
            return 0;
          end
          w.first_cut = 1;
        end
      end

      // Keep the first decision, then run phase 2 where it applies
      w.first_hard = w.hard;
      w.first_solutions = w.solutions;
      w.first_legs = w.legs;
      w.first_iterations = w.iterations;
      if (!corr_mode) w.no_phase2 = NoPhase2ModeClear;
      else if (!correlate(w, partner, partner_exists, dut_status, why)) return 0;

      // Status beat
      converged_flag = !skipped && (w.solutions > 0 || w.correlated);
      unconverged_flag = !skipped && !converged_flag;
      status = '0;
      status[9:0] = k[9:0];
      status[10] = w.correlated;
      status[20:12] = w.iterations[8:0];
      status[24:21] = w.legs[3:0];
      status[25] = converged_flag;
      status[26] = unconverged_flag;
      status[27] = (!skipped || corr_mode) && watermark_cut;
      status[28] = (!skipped || corr_mode) && deadline_cut;
      status[29] = skipped;
      status[30] = w.final_window;
      status[31] = unconverged_flag && esc_enable;
      w.status = status;
      beats.push_back(status);

      // Round beats and corrections
      for (int q = 0; q < CommitRounds && q < w.held; q++) begin
        logic [31:0] round_beat;
        logic [ObsW-1:0] frame;
        logic [32*CorrectionBeats-1:0] faults;
        int round_number;
        frame  = frame_of(basis, w.hard[q], 0);
        faults = '0;
        for (int j = 0; j < Cols; j++) begin
          for (int lane = 0; lane < c.z; lane++) faults[j*FrameLanes+lane] = w.hard[q][j][lane];
        end
        round_number = 4 * k + q;
        round_beat   = {round_number[15:0], frame};
        beats.push_back(round_beat);
        if (debug) begin
          for (int n = 0; n < CorrectionBeats; n++) beats.push_back(faults[32*n+:32]);
        end
      end

      // Keep the window and its escalation record, then check it against its partner
      close_window(w, beats);
      if (corr_mode) begin
        why = partner_checks(w);
        if (why != "") return 0;
      end
      return 1;
    endfunction

    // Keep window w with its beats and its escalation record
    function void close_window(kao_window_state w, logic [31:0] beats[$]);
      int first_round;
      first_round = 4 * w.k;
      w.record[0] = '0;
      w.record[0][13:0] = w.k[13:0];
      w.record[0][29:14] = first_round[15:0];
      w.record[0][33:30] = w.held[3:0];
      w.record[0][37:34] = w.legs[3:0];
      w.record[0][46:38] = w.iterations[8:0];
      w.record[0][47] = w.basis[0];
      w.record[0][54:48] = w.status[31:25];
      w.record[0][55] = w.status[11];
      w.record[0][56] = w.status[10];
      w.record[0][58:57] = block[1:0];
      for (int q = 0; q < WinRounds; q++) begin
        w.record[1+2*q] = w.syndrome[q][0];
        w.record[2+2*q] = w.syndrome[q][1];
      end
      w.beats = beats;
      windows[w.basis].push_back(w);
      if (ahead[w.basis].exists(w.k)) ahead[w.basis].delete(w.k);
    endfunction

    function void escalation_record(bit basis, int unsigned k, output logic [63:0] words[17]);
      for (int n = 0; n < EscRecordWords; n++) words[n] = '0;
      if (k < windows[basis].size()) words = windows[basis][k].record;
    endfunction

    // Store errors

    function void clear_store_errors();
      for (int b = 0; b < Bases; b++) begin
        round_flip[b].delete();
        obs_flip[b] = '{default: '0};
      end
    endfunction

    function void flip_round(bit basis, int round, logic [Lanes-1:0] row_flip[Rows]);
      round_flip[basis][round] = row_flip;
    endfunction

    function void flip_obs(bit basis, int j, int lane, logic [ObsW-1:0] mask);
      obs_flip[basis][j][lane] ^= mask;
    endfunction

    function logic [ObsW-1:0] frame_of(bit basis, logic [Lanes-1:0] hard[Cols], bit as_read);
      logic [ObsW-1:0] frame;
      frame = '0;
      for (int j = 0; j < Cols; j++) begin
        for (int lane = 0; lane < cfg[basis].z; lane++) begin
          if (!hard[j][lane]) continue;
          frame ^= ObsW'(cfg[basis].obs[j][lane]);
          if (as_read) frame ^= obs_flip[basis][j][lane];
        end
      end
      return frame;
    endfunction

    // Follow a window that the block flagged STORE_ERR. Its commit depends on when the failing
    // word was read, so the committed bits come from its correction beats and the counts and
    // flags from its status beat. The flags must still be those of a flagged window, and the
    // frame updates must follow from the committed bits and the masks as stored.
    function bit adopt_window(bit basis, int unsigned k, logic [31:0] dut_beats[$], bit debug,
                              output logic [31:0] beats[$], output string why);
      kao_window_state w;
      kao_basis_cfg c;
      int committed;
      int cap_total;
      bit known_last;
      bit nonzero;
      logic [31:0] status;
      beats = {};
      why = "";
      c = cfg[basis];

      // Window order and bounds
      if (!cfg_valid) begin
        why = "no valid image loaded";
        return 0;
      end
      if (!debug) begin
        why = "a flagged window in the operating mode leaves its committed bits unknown";
        return 0;
      end
      if (!open_window(basis, k, "adopted", w, known_last, why)) return 0;
      committed = (w.held < CommitRounds) ? w.held : CommitRounds;

      // Detectors as read, with the patch and forward of the window before
      nonzero = prepare_window(w, known_last, 1);

      // Flags of a flagged window
      status = dut_beats[0];
      w.iterations = int'(status[20:12]);
      w.legs = int'(status[24:21]);
      cap_total = 0;
      for (int leg = 0; leg < w.legs && leg < MaxLegs; leg++) cap_total += leg_cap[leg];
      if (corr_mode) cap_total += corr_cap;
      if (status[9:0] != k[9:0]) why = $sformatf("window index %0d", status[9:0]);
      else if (!status[11]) why = "STORE_ERR clear";
      else if (status[10] && !corr_mode) why = "CORRELATED set with the mode clear";
      else if (status[10] && !nonzero) why = "CORRELATED set on a skipped window";
      else if (status[25] || !status[26]) why = "a flagged window must be unconverged only";
      else if (status[29] == nonzero) why = $sformatf("skipped flag %0d", status[29]);
      else if (status[30] != w.final_window) why = $sformatf("final flag %0d", status[30]);
      else if (status[31] != esc_enable) why = $sformatf("escalated flag %0d", status[31]);
      else if (!nonzero && (w.legs != 0 || w.iterations != 0 || (!corr_mode && (status[27] || status[28]))))
        why = "a skipped window is never decoded";
      else if (nonzero && (w.legs < 1 || w.legs > leg_limit + int'(corr_mode)))
        why = $sformatf("%0d legs", w.legs);
      else if (nonzero && (w.iterations < 1 || w.iterations > cap_total))
        why = $sformatf("%0d iterations over %0d legs", w.iterations, w.legs);
      else if (dut_beats.size() != 1 + committed * (1 + CorrectionBeats))
        why = $sformatf("%0d beats for %0d committed rounds", dut_beats.size(), committed);
      if (why != "") begin
        why = {"flagged window: ", why};
        return 0;
      end
      w.status = status;
      w.solutions = 0;
      w.committed_leg = -1;
      w.leg_unsat = {};
      w.natural_legs = w.legs;
      w.natural_iterations = w.iterations;
      beats.push_back(status);

      // A flagged window is taken to have sent a token, and its partner cannot have used a copy
      w.adopted = 1;
      w.skipped = !nonzero;
      w.no_phase2 = corr_mode ? NoPhase2StoreErr : NoPhase2ModeClear;
      w.correlated = status[10];
      if (corr_mode && nonzero) adopted_decoded++;
      if (status[10]) corr_wins++;
      if (corr_mode && k < windows[!basis].size() && windows[!basis][k].phase2) begin
        why = $sformatf("flagged window: partner window %0d ran phase 2 on its copy", k);
        return 0;
      end
      if (partner_check[basis].exists(k)) partner_check[basis].delete(k);

      // Committed bits from the correction beats, which must stay inside the code
      w.hard = '{default: '0};
      for (int q = 0; q < committed; q++) begin
        logic [32*CorrectionBeats-1:0] faults;
        logic [ObsW-1:0] frame;
        int position;
        int round_number;
        position = 1 + q * (1 + CorrectionBeats);
        for (int n = 0; n < CorrectionBeats; n++) faults[32*n+:32] = dut_beats[position+1+n];
        for (int j = 0; j < Cols; j++) begin
          for (int lane = 0; lane < FrameLanes; lane++) begin
            if (!faults[j*FrameLanes+lane]) continue;
            if (!nonzero) begin
              why = $sformatf("flagged window: skipped, but commits round %0d column %0d lane %0d",
                              q, j, lane);
              return 0;
            end
            if (lane >= c.z || !w.exists[q][j]) begin
              why = $sformatf(
                  "flagged window: committed bit on round %0d column %0d lane %0d, which does not exist",
                  q,
                  j,
                  lane
              );
              return 0;
            end
            w.hard[q][j][lane] = 1'b1;
          end
        end

        // Take the frame of the masks as stored when it is not the clean one
        frame = frame_of(basis, w.hard[q], 0);
        if (dut_beats[position][15:0] != frame && dut_beats[position][15:0] == frame_of(
                basis, w.hard[q], 1
            )) begin
          frame = frame_of(basis, w.hard[q], 1);
        end
        round_number = 4 * k + q;
        beats.push_back({round_number[15:0], frame});
        for (int n = 0; n < CorrectionBeats; n++) beats.push_back(faults[32*n+:32]);
      end

      // Escalation record with the syndrome as decoded
      close_window(w, beats);
      return 1;
    endfunction

    // Observability

    // Check that window k can be predicted
    function bit window_ready(bit basis, int unsigned k);
      int held;
      bit known_last;
      bit final_window;
      return window_bounds(int'(basis), int'(k), held, known_last, final_window);
    endfunction

    function logic [Lanes-1:0] patched_syndrome(bit basis, int unsigned k, int q, int row);
      if (k >= windows[basis].size()) return '0;
      return windows[basis][k].syndrome[q][row];
    endfunction

    function int natural_iterations(bit basis, int unsigned k);
      if (k >= windows[basis].size()) return -1;
      return windows[basis][k].natural_iterations;
    endfunction

    function int natural_legs(bit basis, int unsigned k);
      if (k >= windows[basis].size()) return -1;
      return windows[basis][k].natural_legs;
    endfunction

    // Solutions of the window, with a natural phase 2 that converged
    function int solution_count(bit basis, int unsigned k);
      if (k >= windows[basis].size()) return -1;
      return windows[basis][k].solutions + int'(windows[basis][k].natural_phase2_solution);
    endfunction

    // Later solutions of the natural run that strictly beat the best one before them
    function int later_better(bit basis, int unsigned k);
      if (k >= windows[basis].size()) return -1;
      return windows[basis][k].natural_better;
    endfunction

    // True when that lighter solution differs from the first in a committed round
    function bit later_better_seen(bit basis, int unsigned k);
      if (k >= windows[basis].size()) return 0;
      return windows[basis][k].natural_better_seen;
    endfunction

    // Windows that forwarded a residual: unconverged and not the last of their basis
    function int unsigned forward_count();
      int unsigned total;
      total = 0;
      for (int b = 0; b < Bases; b++) begin
        foreach (windows[b][k]) total += (windows[b][k].status[26] && !windows[b][k].status[30]);
      end
      return total;
    endfunction

    // Residual XORed into round 0 of window k, zero when none was forwarded
    function logic [Lanes-1:0] forwarded_residual(bit basis, int unsigned k, int row);
      if (k >= windows[basis].size()) return '0;
      return windows[basis][k].forward[row];
    endfunction

    // Score of leg n of window k, or -1 when that leg converged, was cut or did not run
    function int leg_score(bit basis, int unsigned k, int leg);
      if (k >= windows[basis].size() || leg >= windows[basis][k].leg_unsat.size()) return -1;
      return windows[basis][k].leg_unsat[leg];
    endfunction

    // Iterations that leg n of window k ran, or -1 when that leg did not run
    function int leg_iteration_count(bit basis, int unsigned k, int leg);
      if (k >= windows[basis].size() || leg >= windows[basis][k].leg_iterations.size()) return -1;
      return windows[basis][k].leg_iterations[leg];
    endfunction

    // Leg whose hard decision an unconverged window committed, or -1 for its final posterior
    function int committed_leg(bit basis, int unsigned k);
      if (k >= windows[basis].size()) return -1;
      return windows[basis][k].committed_leg;
    endfunction

    // Why window k ran no phase 2, and how its phase 2 ended
    function no_phase2_e no_phase2_reason(bit basis, int unsigned k);
      if (k >= windows[basis].size()) return NoPhase2None;
      return windows[basis][k].no_phase2;
    endfunction

    function phase2_e phase2_outcome(bit basis, int unsigned k);
      if (k >= windows[basis].size()) return Phase2None;
      return windows[basis][k].phase2_outcome;
    endfunction

    // Checks still waiting for a partner window, with the first of them
    function int unsigned open_partner_checks(output string first);
      int unsigned count;
      count = 0;
      first = "";
      for (int b = 0; b < Bases; b++) begin
        foreach (partner_check[b][k]) begin
          if (count == 0) first = partner_check[b][k];
          count++;
        end
      end
      return count;
    endfunction

    function int windows_predicted(bit basis);
      return windows[basis].size();
    endfunction

    // True when one more layered iteration after a converged iteration of the natural run of
    // window k would flip a hard decision
    function bit flips_after_convergence(bit basis, int unsigned k);
      if (k >= windows[basis].size()) return 0;
      return windows[basis][k].extra_flips > 0;
    endfunction

    function string extra_flip_text(bit basis, int unsigned k);
      kao_window_state w;
      if (k >= windows[basis].size()) return "not predicted";
      w = windows[basis][k];
      return $sformatf(
          "%0d converged legs flip, first in leg %0d after iteration %0d (%0d lanes)",
          w.extra_flips,
          w.extra_flip_leg,
          w.extra_flip_iteration,
          w.extra_flip_lanes
      );
    endfunction

    // Event counts over the natural runs of every window predicted since the image load
    function int unsigned event_count(string name);
      case (name)
        "layers": return event_layers;
        "lanes": return event_lanes;
        "ties": return event_ties;
        "ties_below_max": return event_ties_below_max;
        "q_saturated": return event_q_saturated;
        "q_at_max": return event_q_at_max;
        "q_clipped": return event_q_clipped;
        "post_saturated": return event_post_saturated;
        default: return 0;
      endcase
    endfunction

  endclass

endpackage
