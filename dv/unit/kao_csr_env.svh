// Shared kao_csr unit test environment

  localparam int Sections = BasisSectionWords;
  localparam int CrcWord = ImageWords - 1;
  localparam int Timeout = 20000;

  // Interrupt bits, banks and store error registers as the register map gives them
  localparam logic [31:0] IrqAll = 32'h723;
  localparam logic [31:0] IrqBlockAll = 32'h1DC;
  localparam int IrqSummaryLsb = 16;
  localparam logic [ApbAddrW-1:0] BankStride = 12'h100;
  localparam logic [ApbAddrW-1:0] BankCtrl = 12'h008;
  localparam logic [ApbAddrW-1:0] BankStatus = 12'h00C;
  localparam logic [ApbAddrW-1:0] BankIrqStatus = 12'h038;
  localparam logic [ApbAddrW-1:0] BankIrqEnable = 12'h03C;
  localparam logic [ApbAddrW-1:0] BankIrqTest = 12'h040;
  localparam logic [ApbAddrW-1:0] BankFifoLevel = 12'h048;
  localparam logic [ApbAddrW-1:0] BankLastRound = 12'h04C;
  localparam logic [ApbAddrW-1:0] CntEngineOffset = 12'h0A8;
  localparam logic [ApbAddrW-1:0] CntCyclesOffset = 12'h0AC;
  localparam logic [ApbAddrW-1:0] CntForwardsOffset = 12'h0C0;
  localparam int IrqEccCorrBit = 9;
  localparam int IrqStoreErrBit = 10;
  localparam logic [ApbAddrW-1:0] EccLogOffset = 12'h050;
  localparam logic [ApbAddrW-1:0] CntEccCorrOffset = 12'h0C4;
  localparam logic [ApbAddrW-1:0] CntEccUncorrOffset = 12'h0C8;
  localparam logic [ApbAddrW-1:0] CntCorrLegsOffset = 12'h0CC;
  localparam logic [ApbAddrW-1:0] CntCorrWinsOffset = 12'h0D0;
  localparam logic [ApbAddrW-1:0] CounterEnd = 12'h0D4;

  // Image layout as the specification gives it
  localparam int Version = 2;
  localparam int PriorOffset = 34;
  localparam int ObsOffset = 226;
  localparam int StrengthOffset = 418;
  localparam int PartnerOffset = 610;
  localparam int CapSumLimit = 511;

  logic clk;
  logic rst_n;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [ApbDataW/8-1:0] pstrb;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;

  // Shared control outputs
  logic [FifoLevelW-1:0] watermark;
  logic [DeadlineW-1:0] deadline;
  logic clk_gate_en;
  logic clk_force;
  logic [AxiAddrW-1:0] esc_base;
  logic [EscIndexW-1:0] esc_size;
  logic [EscIndexW-1:0] esc_cons;
  logic [EscIndexW-1:0] esc_prod;
  params_t params;
  geom_t [Bases-1:0] geom;
  base_table_t [Bases-1:0] base_table;
  cfg_write_t cfg_write;

  // Fetch
  logic fetch_start;
  logic [AxiAddrW-1:0] fetch_base;
  logic [AxiAddrW-1:0] fetch_len;
  logic fetch_abort;
  logic img_valid;
  logic [ImageWordW-1:0] img_data;
  logic img_err;
  logic img_last;
  logic fetch_busy;

  // Block control
  logic [Blocks-1:0] run;
  logic [Blocks-1:0] stop;
  logic [Blocks-1:0] running;
  logic [Blocks-1:0] active;
  logic [Blocks-1:0] debug_mode;
  logic [Blocks-1:0] nostall;
  logic [BlockW:0] running_blocks;
  logic engine_busy;
  logic ring_clear;

  // Status and events
  logic [Blocks-1:0][Bases-1:0][FifoLevelW-1:0] fifo_level;
  logic [Blocks-1:0] backpressure;
  logic [Blocks-1:0] overflow;
  logic [Blocks-1:0] seq_err;
  logic [Blocks-1:0] halted;
  logic [Blocks-1:0][Bases-1:0] last_valid;
  logic [Blocks-1:0][Bases-1:0][RoundW-1:0] last_round;
  logic [Blocks-1:0] drained;
  logic dma_err;
  logic engine_active;
  logic [Blocks-1:0] round_done;
  logic result_fire;
  win_result_t result;
  logic result_flagged;
  logic release_valid;
  esc_header_t release_header;
  logic [Blocks-1:0] latency_valid;
  logic [Blocks-1:0][TimeW-1:0] latency;
  logic [Blocks-1:0] escalation;
  logic [Blocks-1:0] esc_drop;
  logic [Blocks-1:0][6:0] sram_access;
  logic [Blocks-1:0] corr_leg;
  logic [Blocks-1:0] corr_win;
  logic [Blocks-1:0] issue_block;
  ecc_report_t [EccUnits-1:0] ecc;
  logic irq;

  // Table update, and a steering table written together with the last image word
  logic table_update;
  logic tables_settled;
  logic late_override;
  logic late_update;
  bit late_write;
  longint cycle_count;
  longint late_cycle;

  int unsigned seed;
  int unsigned checks;
  int unsigned errors;
  int unsigned code_seen[32];

  kao_csr u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .port_en_i      (rst_n),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (3'b000),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .run_o          (run),
      .stop_o         (stop),
      .running_o      (running),
      .active_o       (active),
      .debug_o        (debug_mode),
      .nostall_o      (nostall),
      .running_blocks_o(running_blocks),
      .engine_busy_i  (engine_busy),
      .ring_clear_o   (ring_clear),
      .watermark_o    (watermark),
      .deadline_o     (deadline),
      .clk_gate_en_o  (clk_gate_en),
      .clk_force_o    (clk_force),
      .esc_base_o     (esc_base),
      .esc_size_o     (esc_size),
      .esc_cons_o     (esc_cons),
      .esc_prod_i     (esc_prod),
      .params_o       (params),
      .geom_o         (geom),
      .table_o        (base_table),
      .cfg_write_o    (cfg_write),
      .table_update_o (table_update),
      .tables_settled_i(tables_settled),
      .fetch_start_o  (fetch_start),
      .fetch_base_o   (fetch_base),
      .fetch_len_o    (fetch_len),
      .fetch_abort_o  (fetch_abort),
      .img_valid_i    (img_valid),
      .img_data_i     (img_data),
      .img_err_i      (img_err),
      .img_last_i     (img_last),
      .fetch_busy_i   (fetch_busy),
      .fifo_level_i   (fifo_level),
      .backpressure_i (backpressure),
      .overflow_i     (overflow),
      .seq_err_i      (seq_err),
      .halted_i       (halted),
      .last_valid_i   (last_valid),
      .last_round_i   (last_round),
      .drained_i      (drained),
      .dma_err_i      (dma_err),
      .engine_active_i(engine_active),
      .round_done_i   (round_done),
      .result_fire_i  (result_fire),
      .result_i       (result),
      .release_valid_i (release_valid),
      .release_header_i(release_header),
      .latency_valid_i(latency_valid),
      .latency_i      (latency),
      .escalation_i   (escalation),
      .esc_drop_i     (esc_drop),
      .sram_access_i  (sram_access),
      .corr_leg_i     (corr_leg),
      .corr_win_i     (corr_win),
      .issue_block_i  (issue_block),
      .ecc_i          (ecc),
      .irq_o          (irq)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Image under test and its reference verdict
  logic [ImageWordW-1:0] image[ImageWords];
  bit bus_error[ImageWords];
  int ref_valid[Bases][Rows][MaxBeats][Slots];
  int ref_offset[Bases][Rows][MaxBeats][Slots];
  int ref_col[Bases][Rows][MaxBeats][Slots];
  int ref_shift_x[Bases][Rows][MaxBeats][Slots];
  int ref_shift_y[Bases][Rows][MaxBeats][Slots];
  int ref_merge[Bases][Rows][MaxBeats][Slots];



  // Release each result with its final flags in the same cycle
  always_comb begin
    release_valid = result_fire;
    release_header = '0;
    release_header.flags = result.flags;
    release_header.store_err = result_flagged;
    release_header.block = BlockFieldW'(ctx_block(result.ctx));
    if (result_flagged) begin
      release_header.flags.converged = 1'b0;
      release_header.flags.unconverged = 1'b1;
    end
  end

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("FAIL %s (time %0t)", what, $time);
    end
  endtask

  // Address of a register in the bank of block b
  function automatic logic [ApbAddrW-1:0] bank(int b, logic [ApbAddrW-1:0] offset);
    return ApbAddrW'(BankStride * (b + 1)) + offset;
  endfunction

  // Reference CRC-32, one byte at a time
  function automatic logic [31:0] crc_bytes(logic [31:0] crc, logic [63:0] word, int bytes);
    for (int index = 0; index < bytes; index++) begin
      crc ^= 32'(word[index*8+:8]);
      for (int step = 0; step < 8; step++) begin
        crc = crc[0] ? (crc >> 1) ^ 32'hEDB88320 : crc >> 1;
      end
    end
    return crc;
  endfunction

  function automatic int field(logic [63:0] word, int low, int width);
    return int'((word >> low) & ((64'd1 << width) - 1));
  endfunction

  // Check an image the way the specification reads, one entry after another
  function automatic void ref_check(logic [31:0] base, logic [31:0] length, output int code,
                                    output int index);
    int legs;
    bit corr;
    int corr_cap;
    int size_z[Bases];
    int partner_paired[Bases][Cols];
    int partner_col[Bases][Cols];
    int size_l[Bases];
    int size_m[Bases];
    int beats[Bases][Rows];
    int bank[Bases][Cols];
    int count[Bases];
    int list_beat[$];
    int list_key[$];
    int list_row[$];
    int list_basis[$];
    logic [31:0] crc = 32'hFFFFFFFF;
    code  = 0;
    index = 0;
    legs  = 0;
    corr  = 0;
    corr_cap = 0;
    count = '{0, 0};
    foreach (ref_valid[b, r, t, s]) begin
      ref_valid[b][r][t][s] = 0;
      ref_merge[b][r][t][s] = 0;
    end
    if (length != 32'(ImageBytes) || base[2:0] != 3'd0) begin
      code = 1;
      return;
    end
    for (int n = 0; n < ImageWords; n++) begin
      logic [63:0] word = image[n];
      index = n;
      if (bus_error[n]) begin
        code = 13;
        return;
      end
      if (n < CrcWord) crc = crc_bytes(crc, word, 8);
      if (n == 0) begin
        if (word[31:0] != 32'h4B414F49 || word[39:32] != 8'(Version)) code = 2;
      end else if (n == 1) begin
        int scale = field(word, 16, 5);
        legs = field(word, 4, 4);
        corr = word[24];
        corr_cap = field(word, 32, 6);
        if (legs < 1 || legs > 8 || field(word, 8, 4) < 1 || field(word, 8, 4) > 8) code = 3;
        if (word[12] == 1'b0 && scale > 7) code = 3;
        if (word[12] == 1'b1 && (scale < 8 || scale > 16)) code = 3;
        if (corr && corr_cap == 0) code = 3;
      end else if (n == 2) begin
        int sum = corr_cap;
        for (int leg = 0; leg < legs; leg++) begin
          if (field(word, 6 * leg, 6) == 0) code = 3;
          sum += field(word, 6 * leg, 6);
        end
        if (corr && sum > CapSumLimit) code = 3;
      end else if (n == CrcWord) begin
        if (word[31:0] != ~crc) code = 12;
      end else begin
        int b = (n - 3) / Sections;
        int offset = (n - 3) % Sections;
        if (offset == 0) begin
          int z = field(word, 0, 7);
          size_z[b]   = z;
          size_l[b]   = field(word, 8, 7);
          size_m[b]   = field(word, 16, 7);
          beats[b][0] = field(word, 24, 3);
          beats[b][1] = field(word, 28, 3);
          if (z < 1 || z > 64 || size_l[b] < 1 || size_l[b] > 64 || size_m[b] < 1 || size_m[b] > 64
              || size_l[b] * size_m[b] != z || beats[b][0] > 4 || beats[b][1] > 4)
            code = 4;
          else if (corr && b == 1 && (size_z[1] != size_z[0] || size_l[1] != size_l[0]
                   || size_m[1] != size_m[0]))
            code = 16;
        end else if (offset == PartnerOffset) begin
          for (int j = 0; j < Cols; j++) begin
            partner_paired[b][j] = int'(word[5*j+4]);
            partner_col[b][j] = field(word, 5 * j, 4);
            if (corr && partner_paired[b][j] != 0 && partner_col[b][j] >= Cols) code = 14;
          end
          if (corr && b == 1 && code == 0) begin
            for (int j = 0; j < Cols; j++) begin
              if (partner_paired[0][j] != 0 && (partner_paired[1][partner_col[0][j]] == 0
                  || partner_col[1][partner_col[0][j]] != j))
                code = 15;
              if (partner_paired[1][j] != 0 && (partner_paired[0][partner_col[1][j]] == 0
                  || partner_col[0][partner_col[1][j]] != j))
                code = 15;
            end
          end
        end else if (offset == 1) begin
          for (int j = 0; j < Cols; j++) bank[b][j] = field(word, 3 * j, 3);
        end else if (offset < PriorOffset) begin
          int row = (offset - 2) / 16;
          int beat = ((offset - 2) % 16) / 4;
          for (int half = 0; half < 2 && code == 0; half++) begin
            logic [31:0] entry = word[half*32+:32];
            int o = int'(entry[1]);
            int j = field(64'(entry), 4, 4);
            int a = field(64'(entry), 8, 6);
            int y = field(64'(entry), 16, 6);
            int key = (o << 16) | (j << 12) | (a << 6) | y;
            int pair = (o << 16) | (j << 12);
            int slot;
            bit earlier = 0;
            bit previous = 0;
            bit duplicate = 0;
            if (!entry[0]) continue;
            if (j >= Cols) begin
              code = 5;
              break;
            end
            if (a >= size_l[b] || y >= size_m[b]) begin
              code = 6;
              break;
            end
            if (beat >= beats[b][row]) begin
              code = 7;
              break;
            end
            slot = (bank[b][j] - o + 8) % 8;
            if (ref_valid[b][row][beat][slot] != 0) begin
              code = 8;
              break;
            end
            foreach (list_key[k]) begin
              if (list_basis[k] != b || list_row[k] != row) continue;
              if (list_key[k] == key) duplicate = 1;
              if ((list_key[k] & 32'h1F000) == pair) begin
                if (list_beat[k] <= beat - 2) earlier = 1;
                if (list_beat[k] == beat - 1) previous = 1;
              end
            end
            if (duplicate) begin
              code = 9;
              break;
            end
            if (earlier && !previous) begin
              code = 10;
              break;
            end
            if (count[b] >= MaxRoundEntries) begin
              code = 11;
              break;
            end
            ref_valid[b][row][beat][slot] = 1;
            ref_offset[b][row][beat][slot] = o;
            ref_col[b][row][beat][slot] = j;
            ref_shift_x[b][row][beat][slot] = (a * size_m[b]) % 64;
            ref_shift_y[b][row][beat][slot] = y;
            if (previous) ref_merge[b][row][beat-1][slot] = 1;
            list_key.push_back(key);
            list_beat.push_back(beat);
            list_row.push_back(row);
            list_basis.push_back(b);
            count[b]++;
          end
        end
      end
      if (code != 0) return;
    end
    index = 0;
  endfunction

  // Put one entry at a position of a beat
  function automatic void put_entry(int b, int row, int beat, int position, logic [31:0] entry);
    int n = 3 + b * Sections + 2 + (row * 4 + beat) * 4 + position / 2;
    image[n][(position%2)*32+:32] = entry;
  endfunction

  function automatic logic [31:0] make_entry(int o, int j, int a, int y);
    return 32'(1 | (o << 1) | (j << 4) | (a << 8) | (y << 16));
  endfunction

  // Close the image with its CRC
  function automatic void seal();
    logic [31:0] crc = 32'hFFFFFFFF;
    for (int n = 0; n < CrcWord; n++) crc = crc_bytes(crc, image[n], 8);
    image[CrcWord] = {$urandom, ~crc};
  endfunction

  // Random geometry, banks, entries and tables
  function automatic void build_random_image();
    int legs = 1 + $urandom_range(7);
    int mode = $urandom_range(1);
    bit corr = $urandom_range(2) != 0;
    int size_l[Bases];
    int size_m[Bases];
    for (int n = 0; n < ImageWords; n++) begin
      image[n] = {$urandom, $urandom};
      bus_error[n] = 0;
    end
    image[0] = {24'h0, 8'(Version), 32'h4B414F49};
    image[1] = 64'($urandom_range(1)) | 64'(legs << 4) | 64'((1 + $urandom_range(7)) << 8) |
        64'(mode << 12) | 64'((mode ? 8 + $urandom_range(8) : $urandom_range(7)) << 16) |
        (64'(corr) << 24) | (64'(corr ? 1 + $urandom_range(62) : $urandom_range(63)) << 32);
    image[2] = '0;
    for (int leg = 0; leg < MaxLegs; leg++) begin
      image[2][leg*6+:6] = 6'(leg < legs ? 1 + $urandom_range(62) : $urandom_range(63));
    end

    // Share the X sizes with Z in correlated mode, and now and then without it
    size_l[0] = 1 + $urandom_range(7);
    size_m[0] = 1 + $urandom_range(64 / size_l[0] - 1);
    if (corr || $urandom_range(1) == 0) begin
      size_l[1] = size_l[0];
      size_m[1] = size_m[0];
    end else begin
      size_l[1] = 1 + $urandom_range(7);
      size_m[1] = 1 + $urandom_range(64 / size_l[1] - 1);
    end

    for (int b = 0; b < Bases; b++) begin
      int section = 3 + b * Sections;
      int l = size_l[b];
      int m = size_m[b];
      int beats[Rows];
      int banks[Cols];
      int taken[Rows][MaxBeats][Slots];
      int count = 0;
      beats[0] = 1 + $urandom_range(3);
      beats[1] = $urandom_range(4);
      image[section] = 64'(l * m) | 64'(l << 8) | 64'(m << 16) | 64'(beats[0] << 24)
          | 64'(beats[1] << 28) | (64'($urandom_range(3)) << 32) |
          (64'($urandom_range(4095)) << 36);
      image[section+1] = '0;
      for (int j = 0; j < Cols; j++) begin
        banks[j] = $urandom_range(7);
        image[section+1][3*j+:3] = 3'(banks[j]);
      end
      for (int n = 2; n < 34; n++) image[section+n] = '0;
      foreach (taken[r, t, s]) taken[r][t][s] = 0;
      for (int row = 0; row < Rows; row++) begin
        int last_o[Slots];
        int last_j[Slots];
        int last_beat[Slots];
        for (int s = 0; s < Slots; s++) last_beat[s] = -9;
        for (int beat = 0; beat < beats[row]; beat++) begin
          int position = $urandom_range(7);
          for (int tries = 0; tries < 6 && count < 40; tries++) begin
            int o = $urandom_range(1);
            int j = $urandom_range(Cols - 1);
            int slot;
            // Repeat the previous beat's column in this slot now and then
            if ($urandom_range(3) == 0) begin
              int pick = $urandom_range(Slots - 1);
              if (last_beat[pick] == beat - 1) begin
                o = last_o[pick];
                j = last_j[pick];
              end
            end
            slot = (banks[j] - o + 8) % 8;
            if (taken[row][beat][slot] != 0) continue;
            if (last_beat[slot] >= 0 && last_beat[slot] < beat - 1 && last_o[slot] == o
                && last_j[slot] == j)
              continue;
            taken[row][beat][slot] = 1;
            put_entry(b, row, beat, position, make_entry(
                      o, j, (beat + tries) % l, $urandom_range(m - 1)));
            position = (position + 1 + $urandom_range(1)) % 8;
            last_o[slot] = o;
            last_j[slot] = j;
            last_beat[slot] = beat;
            count++;
          end
        end
      end
    end
    if (corr) build_partners();
    seal();
  endfunction

  // Pair some X columns with distinct Z columns, both ways, with random unused bits
  function automatic void build_partners();
    int order[$];
    logic [63:0] word[Bases];
    word[0] = {$urandom, $urandom};
    word[1] = {$urandom, $urandom};
    for (int j = 0; j < Cols; j++) begin
      word[0][5*j+4] = 1'b0;
      word[1][5*j+4] = 1'b0;
      order.push_back(j);
    end
    order.shuffle();
    for (int j = 0; j < Cols; j++) begin
      if ($urandom_range(2) != 0) begin
        word[0][5*j+:5] = {1'b1, 4'(order[j])};
        word[1][5*order[j]+:5] = {1'b1, 4'(j)};
      end
    end
    image[3+PartnerOffset] = word[0];
    image[3+Sections+PartnerOffset] = word[1];
  endfunction

  // Draw random images until the reference accepts one
  function automatic void build_image();
    int code;
    int index;
    do begin
      build_random_image();
      ref_check(32'h0, 32'(ImageBytes), code, index);
    end while (code != 0);
  endfunction

  // Fill both rows with four beats of eight entries each
  function automatic void build_full_table(int b, int entries = 64);
    int section = 3 + b * Sections;
    int placed = 0;
    image[section]   = 64'(64) | 64'(8 << 8) | 64'(8 << 16) | 64'(4 << 24) | 64'(4 << 28);
    image[section+1] = '0;
    for (int j = 0; j < Cols; j++) image[section+1][3*j+:3] = 3'(j % 8);
    for (int row = 0; row < Rows; row++) begin
      for (int beat = 0; beat < MaxBeats; beat++) begin
        for (int position = 0; position < Slots; position++) begin
          put_entry(b, row, beat, position, placed < entries ? make_entry(0, position, beat, row
                    ) : 32'h0);
          placed++;
        end
      end
    end
  endfunction

  // APB transfers
  task automatic apb_write(logic [ApbAddrW-1:0] addr, logic [31:0] data, logic [3:0] strobe,
                           output bit error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = addr;
    pwdata = data;
    pstrb = strobe;
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(pready === 1'b1, "pready high in access");
    error = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_read(logic [ApbAddrW-1:0] addr, output logic [31:0] data, output bit error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    @(negedge clk);
    penable = 1'b1;
    #1;
    data  = prdata;
    error = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_ok(logic [ApbAddrW-1:0] addr, logic [31:0] data);
    bit error;
    apb_write(addr, data, 4'hF, error);
    check(!error, $sformatf("write 0x%03h without PSLVERR", addr));
  endtask

  task automatic read_ok(logic [ApbAddrW-1:0] addr, output logic [31:0] data);
    bit error;
    apb_read(addr, data, error);
    check(!error, $sformatf("read 0x%03h without PSLVERR", addr));
  endtask

  // Serve the fetch like the DMA, with gaps, bus errors and aborts
  task automatic serve_fetch(logic [31:0] base, logic [31:0] length);
    int waited = 0;
    while (!fetch_start && waited < 50) begin
      @(posedge clk);
      waited++;
    end
    check(fetch_start === 1'b1, "fetch_start pulsed");
    check(fetch_base == base && fetch_len == length, "fetch base and length");
    @(negedge clk);
    fetch_busy = 1'b1;
    for (int n = 0; n < ImageWords; n++) begin
      int gap = $urandom_range(3) == 0 ? $urandom_range(3) : 0;
      if (fetch_abort) break;
      repeat (gap) @(negedge clk);
      img_valid = 1'b1;
      img_data  = image[n];
      img_err   = bus_error[n];
      img_last  = n == CrcWord;
      // Write the steering table together with the last word, as an image ending in its table would
      if (late_write && n == CrcWord) begin
        late_override = 1'b1;
        late_update = 1'b1;
        late_cycle = cycle_count;
      end
      @(negedge clk);
      img_valid = 1'b0;
      img_err   = 1'b0;
      img_last  = 1'b0;
      late_update = 1'b0;
    end
    repeat ($urandom_range(5)) @(negedge clk);
    fetch_busy = 1'b0;
  endtask

  // Expected table write stream
  cfg_write_t expected_writes[$];

  function automatic void expect_writes();
    expected_writes.delete();
    for (int b = 0; b < Bases; b++) begin
      for (int offset = PriorOffset; offset < PartnerOffset; offset++) begin
        cfg_write_t write = '0;
        int k;
        write.valid = 1'b1;
        write.basis = basis_e'(b);
        write.data  = image[3+b*Sections+offset];
        if (offset < ObsOffset) begin
          k = offset - PriorOffset;
          write.table_id = TablePrior;
          write.col = ColW'(k / 16);
          write.word = 4'(k % 16);
          write.last = k % 16 == 15;
        end else if (offset < StrengthOffset) begin
          k = offset - ObsOffset;
          write.table_id = TableObs;
          write.col = ColW'(k / 16);
          write.word = 4'(k % 16);
          write.last = k % 16 == 15;
        end else begin
          k = offset - StrengthOffset;
          write.table_id = TableStrength;
          write.set = SetW'(k / 4 / 12);
          write.col = ColW'((k / 4) % 12);
          write.word = 4'(k % 4);
          write.last = k % 4 == 3;
        end
        expected_writes.push_back(write);
      end
    end
  endfunction

  int write_errors;
  bit write_compare;
  always @(posedge clk) begin
    if (rst_n && cfg_write.valid && write_compare) begin
      if (expected_writes.size() == 0) begin
        write_errors++;
      end else begin
        cfg_write_t want;
        want = expected_writes.pop_front();
        if (cfg_write !== want) begin
          write_errors++;
          if (write_errors <= 3) begin
            $display("FAIL table write %0d %0d s%0d c%0d w%0d l%0d %h", cfg_write.table_id,
                     cfg_write.basis, cfg_write.set, cfg_write.col, cfg_write.word, cfg_write.last,
                     cfg_write.data);
            $display("  expected %0d %0d s%0d c%0d w%0d l%0d %h", want.table_id, want.basis,
                     want.set, want.col, want.word, want.last, want.data);
          end
        end
      end
    end
  end

  // Compare the loaded configuration with the reference
  task automatic compare_config();
    int widest = 1;
    check(params.mem_basis == basis_e'(image[1][0]), "params memory basis");
    check(params.leg_limit == image[1][7:4], "params leg limit");
    check(params.sol_count == image[1][11:8], "params solution count");
    check(params.scale_mode == scale_mode_e'(image[1][12]), "params scale mode");
    check(params.scale_param == image[1][20:16], "params scale parameter");
    check(params.corr_mode == image[1][24], "params correlated mode");
    check(params.corr_cap == image[1][37:32], "params phase-2 cap");
    for (int leg = 0; leg < MaxLegs; leg++) begin
      check(params.leg_cap[leg] == image[2][leg*6+:6], "params leg cap");
    end
    for (int b = 0; b < Bases; b++) begin
      logic [63:0] word = image[3+b*Sections];
      int m = field(word, 16, 7);
      check(geom[b].z == word[6:0] && geom[b].l == word[14:8] && geom[b].m == word[22:16],
            "geometry sizes");
      check(geom[b].row_beats[0] == word[26:24] && geom[b].row_beats[1] == word[30:28],
            "geometry row beats");
      check(geom[b].first_row_mask == word[33:32] && geom[b].final_col_mask == word[47:36],
            "geometry masks");
      if (field(word, 24, 3) > widest) widest = field(word, 24, 3);
      if (field(word, 28, 3) > widest) widest = field(word, 28, 3);
      for (int j = 0; j < Cols; j++) begin
        logic [63:0] partner = image[3+b*Sections+PartnerOffset];
        check(geom[b].col_bank[j] == image[4+b*Sections][3*j+:3], "geometry bank");
        check(geom[b].partner[j].paired == (partner[5*j+4] && image[1][24]), $sformatf(
              "partner b%0d c%0d paired only in correlated mode", b, j));
        check(geom[b].partner[j].col == partner[5*j+:4], $sformatf("partner b%0d c%0d column", b,
              j));
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        check(geom[b].lane_col[lane] == LaneW'(lane % m), $sformatf("lane column %0d", lane));
        check(geom[b].lane_mask[lane] == (lane < field(word, 0, 7)), "lane mask");
      end
      foreach (ref_valid[, r, t, s]) begin
        entry_t got = base_table[b][r][t][s];
        if (ref_valid[b][r][t][s] != 0) begin
          check(
              got.valid && got.offset == 1'(ref_offset[b][r][t][s])
                && got.col == ColW'(ref_col[b][r][t][s])
                && got.shift_x == LaneW'(ref_shift_x[b][r][t][s])
                && got.shift_y == LaneW'(ref_shift_y[b][r][t][s])
                && got.merge_next == 1'(ref_merge[b][r][t][s]),
              $sformatf("table entry b%0d r%0d t%0d s%0d: %p", b, r, t, s, got));
        end else begin
          check(!got.valid, $sformatf("table slot b%0d r%0d t%0d s%0d empty", b, r, t, s));
        end
      end
    end
    check(params.max_beats == BeatCountW'(widest), "params max beats");
  endtask

  // Load one image and compare the verdict with the reference
  task automatic load_and_check(logic [31:0] base, logic [31:0] length, string name);
    int code;
    int index;
    logic [31:0] value;
    int waited = 0;
    ref_check(base, length, code, index);
    code_seen[code]++;
    expect_writes();
    write_errors  = 0;
    write_compare = code == 0;
    write_ok(RegCfgBase, base);
    write_ok(RegCfgLen, length);
    write_ok(RegCtrl, 32'h1);
    if (code != 1) serve_fetch(base, length);
    do begin
      read_ok(RegCfgStatus, value);
      waited++;
    end while (value[1:0] == 2'b00 && waited < Timeout / 4);
    check(value[1:0] != 2'b00, {name, ": load finished"});
    if (code == 0) begin
      check(value == 32'h1, $sformatf("%s: CFG_STATUS 0x%08h, expected done", name, value));
      compare_config();
      check(write_errors == 0 && expected_writes.size() == 0, {name, ": table write stream"});
      write_compare = 0;
    end else begin
      check(value[1:0] == 2'b10 && int'(value[12:8]) == code && int'(value[26:16]) == index,
            $sformatf("%s: CFG_STATUS 0x%08h, expected code %0d index %0d", name, value, code, index
            ));
    end
    read_ok(RegStatus, value);
    check(value[1:0] == 2'(StateIdle) && value[2] == (code == 0), {name, ": idle, CFG_VALID"});
  endtask

  always @(posedge clk) cycle_count++;

  // Seed, drive every input idle and leave reset
  task automatic start_bench(string name, string what);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("%s: seed %0d, %s", name, seed, what);
    checks = 0;
    errors = 0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    img_valid = 0;
    img_data = '0;
    img_err = 0;
    img_last = 0;
    fetch_busy = 0;
    fifo_level = '0;
    backpressure = 0;
    overflow = 0;
    seq_err = 0;
    halted = 0;
    last_valid = '0;
    last_round = '0;
    drained = 0;
    dma_err = 0;
    engine_active = 0;
    round_done = 0;
    result_fire = 0;
    result = '0;
    result_flagged = 1'b0;
    latency_valid = 0;
    latency = '0;
    escalation = 0;
    esc_drop = 0;
    sram_access = '0;
    corr_leg = 0;
    corr_win = 0;
    issue_block = 0;
    engine_busy = 0;
    ecc = '0;
    esc_prod = '0;
    foreach (code_seen[code]) code_seen[code] = 0;
    late_override = 1'b0;
    late_update = 1'b0;
    late_write = 1'b0;
    cycle_count = 0;
    late_cycle = -1;

    // Check the reference CRC against the standard check value
    begin
      logic [31:0] crc;
      crc = crc_bytes(32'hFFFFFFFF, 64'h3837_3635_3433_3231, 8);
      crc = crc_bytes(crc, 64'h39, 1);
      check(~crc == 32'hCBF43926, "reference CRC of 123456789");
    end

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    check(!pready && !irq, "pready and irq low in reset");
    #1 rst_n = 1'b1;
  endtask

  // Print the verdict line and stop
  task automatic finish_bench(string name);
    if (errors == 0) begin
      $display("PASS %s: %0d checks", name, checks);
    end else begin
      $display("FAIL %s: %0d of %0d checks failed", name, errors, checks);
    end
    $finish;
  endtask
