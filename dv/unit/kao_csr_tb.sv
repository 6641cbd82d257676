// Register block and image checker unit test

`include "kao_assert.svh"

module kao_csr_tb;
  import kao_pkg::*;

  localparam int Sections = BasisSectionWords;
  localparam int CrcWord = ImageWords - 1;
  localparam int Trials = 60;
  localparam int Timeout = 20000;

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

  // Control outputs
  logic run;
  logic stop;
  logic running;
  logic debug_mode;
  logic nostall;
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

  // Status and events
  logic [Bases-1:0][FifoLevelW-1:0] fifo_level;
  logic backpressure;
  logic overflow;
  logic seq_err;
  logic halted;
  logic [Bases-1:0] last_valid;
  logic [Bases-1:0][RoundW-1:0] last_round;
  logic drained;
  logic dma_err;
  logic engine_active;
  logic round_done;
  logic result_fire;
  win_result_t result;
  logic latency_valid;
  logic [TimeW-1:0] latency;
  logic escalation;
  logic esc_drop;
  logic [5:0] sram_access;
  logic irq;

  // Table update and the steering that settles on it
  logic table_update;
  logic tables_settled;
  logic steer_settled;
  logic settle_gate;
  bit lane_hold;
  logic late_override;
  logic late_update;
  bit late_write;
  base_table_t [Bases-1:0] late_table;
  base_table_t [Bases-1:0] steer_table;
  logic [Bases-1:0][Cols-1:0][ColW-1:0] inject_col;

  int unsigned seed;
  int unsigned checks;
  int unsigned errors;
  int unsigned code_seen[16];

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
      .debug_o        (debug_mode),
      .nostall_o      (nostall),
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
      .latency_valid_i(latency_valid),
      .latency_i      (latency),
      .escalation_i   (escalation),
      .esc_drop_i     (esc_drop),
      .sram_access_i  (sram_access),
      .irq_o          (irq)
  );

  // Feed the steering from the loaded table, or from a table the testbench writes late
  assign steer_table = late_override ? late_table : base_table;

  kao_sched_steer #(
      .Units(1)
  ) u_steer (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .geom_i       (geom),
      .table_i      (steer_table),
      .window_i     ('0),
      .unit_ctx_i   ('0),
      .unit_layer_i ('0),
      .unit_inject_i('0),
      .unit_row_i   ('0),
      .unit_round_i ('0),
      .unit_beat_i  ('0),
      .unit_slots_o (),
      .unit_cols_o  (),
      .step_i       ('0),
      .layer_cols_o (),
      .inject_col_o (inject_col),
      .update_i     (table_update || late_update),
      .settled_o    (steer_settled)
  );

  // Hold the steering's settled flag low from the testbench in the settle hold cases
  assign tables_settled = steer_settled && settle_gate;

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

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("FAIL %s (time %0t)", what, $time);
    end
  endtask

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
        if (word[31:0] != 32'h4B414F49 || word[39:32] != 8'd1) code = 2;
      end else if (n == 1) begin
        int scale = field(word, 16, 5);
        legs = field(word, 4, 4);
        if (legs < 1 || legs > 8 || field(word, 8, 4) < 1 || field(word, 8, 4) > 8) code = 3;
        if (word[12] == 1'b0 && scale > 7) code = 3;
        if (word[12] == 1'b1 && (scale < 8 || scale > 16)) code = 3;
      end else if (n == 2) begin
        for (int leg = 0; leg < legs; leg++) if (field(word, 6 * leg, 6) == 0) code = 3;
      end else if (n == CrcWord) begin
        if (word[31:0] != ~crc) code = 12;
      end else begin
        int b = (n - 3) / Sections;
        int offset = (n - 3) % Sections;
        if (offset == 0) begin
          int z = field(word, 0, 7);
          size_l[b]   = field(word, 8, 7);
          size_m[b]   = field(word, 16, 7);
          beats[b][0] = field(word, 24, 3);
          beats[b][1] = field(word, 28, 3);
          if (z < 1 || z > 64 || size_l[b] < 1 || size_l[b] > 64 || size_m[b] < 1 || size_m[b] > 64
              || size_l[b] * size_m[b] != z || beats[b][0] > 4 || beats[b][1] > 4)
            code = 4;
        end else if (offset == 1) begin
          for (int j = 0; j < Cols; j++) bank[b][j] = field(word, 3 * j, 3);
        end else if (offset < 34) begin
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
    for (int n = 0; n < ImageWords; n++) begin
      image[n] = {$urandom, $urandom};
      bus_error[n] = 0;
    end
    image[0] = {24'h0, 8'h01, 32'h4B414F49};
    image[1] = 64'($urandom_range(1)) | 64'(legs << 4) | 64'((1 + $urandom_range(7)) << 8) |
        64'(mode << 12) | 64'((mode ? 8 + $urandom_range(8) : $urandom_range(7)) << 16);
    image[2] = '0;
    for (int leg = 0; leg < MaxLegs; leg++) begin
      image[2][leg*6+:6] = 6'(leg < legs ? 1 + $urandom_range(62) : $urandom_range(63));
    end
    for (int b = 0; b < Bases; b++) begin
      int section = 3 + b * Sections;
      int l = 1 + $urandom_range(7);
      int m = 1 + $urandom_range(64 / l - 1);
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
    seal();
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

  // Reference injection order: same-round columns of the first row with beats, then the rest
  function automatic int ref_inject(base_table_t [Bases-1:0] table_in, int b, int index);
    bit first_cols[Cols];
    int row;
    int order[$];
    row = geom[b].row_beats[0] != 0 ? 0 : 1;
    for (int j = 0; j < Cols; j++) first_cols[j] = 1'b0;
    for (int t = 0; t < int'(geom[b].row_beats[row]); t++) begin
      for (int p = 0; p < Slots; p++) begin
        if (table_in[b][row][t][p].valid && !table_in[b][row][t][p].offset) begin
          first_cols[table_in[b][row][t][p].col] = 1'b1;
        end
      end
    end
    for (int j = 0; j < Cols; j++) if (first_cols[j]) order.push_back(j);
    for (int j = 0; j < Cols; j++) if (!first_cols[j]) order.push_back(j);
    return order[index];
  endfunction

  // Check the steering in every cycle in which CFG_DONE is set
  longint cycle_count;
  longint late_cycle;
  longint done_cycle;
  logic done_seen;
  int unsigned done_cycles;

  always @(posedge clk) begin
    cycle_count++;
    if (rst_n && u_dut.cfg_done_q) begin
      bit order_ok;
      order_ok = 1'b1;
      for (int b = 0; b < Bases; b++) begin
        for (int k = 0; k < Cols; k++) begin
          if (int'(inject_col[b][k]) != ref_inject(steer_table, b, k)) order_ok = 1'b0;
        end
      end
      if (!done_seen) done_cycle = cycle_count;
      done_cycles++;
      check(tables_settled === 1'b1, "CFG_DONE with the steering unsettled");
      check(order_ok, "CFG_DONE with an injection order that differs from the table");
    end
    done_seen = rst_n && u_dut.cfg_done_q;
  end

  // Follow a good load through the settle phase
  // The settle phase starts in the cycle after the verdict of the last image word. The
  // finish must come in the cycle after the first settle cycle in which the steering is
  // settled and no lane fill runs, and CFG_DONE, CFG_VALID and IRQ_STATUS.CFG_DONE must
  // rise one cycle later.
  typedef enum int {
    HoldIdle,
    HoldFetch,
    HoldSettle,
    HoldFinish,
    HoldDone
  } hold_state_e;

  hold_state_e hold_state;
  string hold_name;
  longint hold_cycle;
  longint hold_settle_cycle;
  longint hold_finish_cycle;
  longint hold_update_cycle;

  always @(posedge clk) begin
    bit allowed;
    bit reported;
    bit last_verdict;
    hold_cycle++;
    allowed = tables_settled === 1'b1 && !lane_hold;
    reported = u_dut.cfg_done_q || u_dut.cfg_valid_q || u_dut.irq_status_q[IrqCfgDone];
    last_verdict = u_dut.u_loader.verdict_valid && u_dut.u_loader.verdict_last &&
        u_dut.u_loader.verdict_error == CfgOk;
    if (rst_n) begin
      if (hold_state != HoldIdle && u_dut.loader_finish && hold_finish_cycle < 0) begin
        hold_finish_cycle = hold_cycle;
      end
      case (hold_state)
        HoldFetch: begin
          check(!u_dut.loader_finish && !reported,
                {hold_name, ": no finish before the verdict of the last word"});
          if (last_verdict) begin
            hold_state = HoldSettle;
            hold_settle_cycle = hold_cycle + 1;
          end
        end
        HoldSettle: begin
          check(!u_dut.loader_finish && !reported, $sformatf(
                "%s: no finish while held, settle cycle %0d", hold_name,
                hold_cycle - hold_settle_cycle));
          if (allowed) hold_state = HoldFinish;
        end
        HoldFinish: begin
          check(u_dut.loader_finish === 1'b1 && u_dut.loader_error === 1'b0, $sformatf(
                "%s: finish in the cycle after the hold ends, settle cycle %0d", hold_name,
                hold_cycle - 1 - hold_settle_cycle));
          check(!reported, {hold_name, ": CFG_DONE not before the finish"});
          hold_state = HoldDone;
        end
        HoldDone: begin
          check(u_dut.cfg_done_q && u_dut.cfg_valid_q && u_dut.irq_status_q[IrqCfgDone],
                {hold_name, ": CFG_DONE, CFG_VALID and IRQ_STATUS.CFG_DONE after the finish"});
          hold_state = HoldIdle;
        end
        default: ;
      endcase
    end
  end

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
      for (int offset = 34; offset < Sections; offset++) begin
        cfg_write_t write = '0;
        int k;
        write.valid = 1'b1;
        write.basis = basis_e'(b);
        write.data  = image[3+b*Sections+offset];
        if (offset < 130) begin
          k = offset - 34;
          write.table_id = TablePrior;
          write.col = ColW'(k / 8);
          write.word = 4'(k % 8);
          write.last = k % 8 == 7;
        end else if (offset < 322) begin
          k = offset - 130;
          write.table_id = TableObs;
          write.col = ColW'(k / 16);
          write.word = 4'(k % 16);
          write.last = k % 16 == 15;
        end else begin
          k = offset - 322;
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
        check(geom[b].col_bank[j] == image[4+b*Sections][3*j+:3], "geometry bank");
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
      check(value[1:0] == 2'b10 && int'(value[11:8]) == code && int'(value[26:16]) == index,
            $sformatf("%s: CFG_STATUS 0x%08h, expected code %0d index %0d", name, value, code, index
            ));
    end
    read_ok(RegStatus, value);
    check(value[1:0] == 2'(StateIdle) && value[2] == (code == 0), {name, ": idle, CFG_VALID"});
  endtask

  // Change the image in one of several ways
  task automatic mutate(int kind);
    int b = $urandom_range(1);
    int section = 3 + b * Sections;
    int n;
    int half = $urandom_range(1);
    int bit_index;
    case (kind)
      0: begin
        n = $urandom_range(2);
        bit_index = $urandom_range(47);
        image[n][bit_index] = !image[n][bit_index];
      end
      1: begin
        bit_index = $urandom_range(30);
        image[section][bit_index] = !image[section][bit_index];
      end
      2: begin
        n = section + 2 + $urandom_range(31);
        image[n][half*32+:32] = make_entry($urandom_range(1), $urandom_range(15),
                                           $urandom_range(63) % 9, $urandom_range(9));
      end
      3: begin
        int from = section + 2 + $urandom_range(31);
        int from_half = $urandom_range(1);
        n = section + 2 + $urandom_range(31);
        image[n][half*32+:32] = image[from][from_half*32+:32];
      end
      4: begin
        n = section + 2 + $urandom_range(31);
        bit_index = half * 32 + $urandom_range(21);
        image[n][bit_index] = !image[n][bit_index];
      end
      5: bus_error[$urandom_range(CrcWord)] = 1;
      default: begin
        bit_index = $urandom_range(31);
        image[CrcWord][bit_index] = !image[CrcWord][bit_index];
      end
    endcase
    if (kind < 5) seal();
  endtask

  // Registers, commands and counters
  task automatic test_registers();
    logic [31:0] value;
    bit error;
    read_ok(RegId, value);
    check(value == BlockId, "ID");
    read_ok(RegVersion, value);
    check(value == BlockVersion, "VERSION");
    read_ok(RegWatermark, value);
    check(value == 32'd48, "FIFO_WMARK reset");
    read_ok(RegDeadline, value);
    check(value == 32'd3420, "DEADLINE reset");
    read_ok(RegClkCtrl, value);
    check(value == 32'h1 && clk_gate_en && !clk_force, "CLK_CTRL reset");

    // Refuse unmapped addresses, read-only writes and IRQ_TEST reads
    apb_write(RegId, 32'h0, 4'hF, error);
    check(error, "write to ID refused");
    apb_write(12'h01C, 32'h0, 4'hF, error);
    check(error, "write to a hole refused");
    apb_read(12'h0C4, value, error);
    check(error, "read past the counters refused");
    apb_write(12'h0C4, 32'h0, 4'hF, error);
    check(error, "write past the counters refused");
    apb_read(12'h0C0, value, error);
    check(!error && value == 32'h0, "CNT_FORWARDS readable at 0x0C0");
    apb_write(12'h0C0, 32'h0, 4'hF, error);
    check(error, "CNT_FORWARDS write refused");
    apb_read(RegIrqTest, value, error);
    check(error, "IRQ_TEST read refused");
    apb_write(RegCounterBase + 12'h4, 32'h0, 4'hF, error);
    check(error, "counter write refused");
    read_ok(RegId, value);
    check(value == BlockId, "ID unchanged");

    // Honor byte strobes
    write_ok(RegDeadline, 32'h0000_1234);
    apb_write(RegDeadline, 32'h0000_5678, 4'b0010, error);
    read_ok(RegDeadline, value);
    check(value == 32'h5634 && deadline == 16'h5634, "DEADLINE byte strobe");
    write_ok(RegEscBase, 32'h1234_56FF);
    read_ok(RegEscBase, value);
    check(value == 32'h1234_5600 && esc_base == 32'h1234_5600, "ESC_RING_BASE low byte");
    write_ok(RegClkCtrl, 32'h2);
    check(!clk_gate_en && clk_force, "CLK_CTRL outputs");

    // Set, enable, clear interrupts
    write_ok(RegIrqTest, 32'h1FF);
    read_ok(RegIrqStatus, value);
    check(value == 32'h1FF, "IRQ_TEST sets every bit");
    check(!irq, "irq low while disabled");
    write_ok(RegIrqEnable, 32'h080);
    repeat (2) @(posedge clk);
    check(irq, "irq high when enabled");
    write_ok(RegIrqStatus, 32'h0FF);
    read_ok(RegIrqStatus, value);
    check(value == 32'h100, "IRQ_STATUS write one to clear");
    repeat (2) @(posedge clk);
    check(!irq, "irq low after clear");
    write_ok(RegIrqStatus, 32'h1FF);
    write_ok(RegIrqEnable, 32'h0);

    // Status inputs
    fifo_level = {7'd33, 7'd12};
    last_valid = 2'b10;
    last_round = {16'hBEEF, 16'h1234};
    read_ok(RegFifoLevel, value);
    check(value == {9'h0, 7'd33, 9'h0, 7'd12}, "FIFO_LEVEL");
    read_ok(RegLastRound, value);
    check(value == 32'hBEEF_0000, "LAST_ROUND with X not set");
  endtask

  // Access every offset that the register map leaves out
  task automatic test_unlisted_offsets();
    logic [ApbAddrW-1:0] listed[$];
    logic [ApbAddrW-1:0] readable[$];
    logic [ApbAddrW-1:0] probes[$];
    logic [31:0] recorded[$];
    logic [31:0] value;
    int unsigned nonzero;
    bit error;

    // List the registers, then the counters at 0x080 to 0x0C0
    listed = '{RegId, RegVersion, RegCtrl, RegStatus, RegCfgBase, RegCfgLen, RegCfgStatus,
               RegEscBase, RegEscSize, RegEscProd, RegEscCons, RegWatermark, RegDeadline,
               RegIrqStatus, RegIrqEnable, RegIrqTest, RegClkCtrl, RegFifoLevel, RegLastRound};
    for (int offset = 'h080; offset <= 'h0C0; offset += 4) begin
      listed.push_back(ApbAddrW'(offset));
    end

    // Probe the word holes up to 0x0FC, offsets whose counter index field
    // matches a counter, and byte offsets inside the counters
    for (int offset = 0; offset < 'h100; offset += 4) begin
      if (!(ApbAddrW'(offset) inside {listed})) probes.push_back(ApbAddrW'(offset));
    end
    probes = {probes, 12'h100, 12'h104, 12'h140, 12'h17C, 12'h880, 12'hFFC};
    probes = {probes, 12'h081, 12'h082, 12'h083, 12'h0A6, 12'h0C1, 12'h0C3};

    // Record every readable register with the counters of the run
    write_ok(RegIrqStatus, 32'h1FF);
    foreach (listed[index]) begin
      if (listed[index] != RegIrqTest) readable.push_back(listed[index]);
    end
    nonzero = 0;
    foreach (readable[index]) begin
      read_ok(readable[index], value);
      recorded.push_back(value);
      if (readable[index] >= 12'h080 && value != 0) nonzero++;
    end
    check(nonzero >= 5, $sformatf("%0d counters hold a count before the probes", nonzero));

    // Refuse a read and a write of ones at every probe
    $display("kao_csr_tb: %0d unlisted offsets", probes.size());
    foreach (probes[index]) begin
      apb_read(probes[index], value, error);
      check(error, $sformatf("read of unlisted 0x%03h refused", probes[index]));
      apb_write(probes[index], 32'hFFFF_FFFF, 4'hF, error);
      check(error, $sformatf("write of unlisted 0x%03h refused", probes[index]));
    end

    // Check that no register or counter moved
    foreach (readable[index]) begin
      read_ok(readable[index], value);
      check(value == recorded[index], $sformatf("0x%03h reads 0x%08h after the probes, 0x%08h before",
            readable[index], value, recorded[index]));
    end
  endtask

  task automatic expect_cmd_err(bit expected, string what);
    logic [31:0] value;
    read_ok(RegIrqStatus, value);
    check(value[IrqCmdErr] == expected, what);
    write_ok(RegIrqStatus, 32'h1FF);
  endtask

  task automatic test_commands();
    logic [31:0] value;
    int run_pulses = 0;
    int stop_pulses = 0;

    // Refuse RUN without an image, ignore STOP in IDLE
    write_ok(RegIrqStatus, 32'h1FF);
    write_ok(RegCtrl, 32'h2);
    expect_cmd_err(1, "RUN without CFG_VALID refused");
    write_ok(RegCtrl, 32'h4);
    expect_cmd_err(0, "STOP in IDLE ignored quietly");
    read_ok(RegStatus, value);
    check(value[1:0] == 2'(StateIdle), "still IDLE");

    // Load a good image, then refuse LOAD and RUN while LOADING
    build_image();
    load_and_check(32'h0001_0000, 32'(ImageBytes), "good image for commands");
    write_compare = 0;
    fork
      begin
        write_ok(RegCtrl, 32'h1);
        serve_fetch(32'h0001_0000, 32'(ImageBytes));
      end
      begin
        repeat (30) @(posedge clk);
        write_ok(RegCtrl, 32'h1);
        expect_cmd_err(1, "LOAD while LOADING refused");
        write_ok(RegCtrl, 32'h2);
        expect_cmd_err(1, "RUN while LOADING refused");
        write_ok(RegCtrl, 32'h4);
        expect_cmd_err(0, "STOP while LOADING ignored");
      end
    join
    do read_ok(RegCfgStatus, value); while (value[1:0] == 2'b00);
    check(value == 32'h1, "reload done");

    // Run, count, and check counters clear at RUN
    fork
      begin
        write_ok(RegCtrl, 32'h32);
      end
      begin
        for (int cycle = 0; cycle < 20; cycle++) begin
          @(posedge clk);
          run_pulses += run;
          stop_pulses += stop;
        end
      end
    join
    check(run_pulses == 1 && stop_pulses == 0, "one run pulse");
    check(running && debug_mode && nostall, "running with DEBUG and NOSTALL");
    write_ok(RegCtrl, 32'h3);
    expect_cmd_err(1, "LOAD and RUN while RUNNING refused");

    @(negedge clk);
    result = '0;
    result.iterations = 9'd7;
    result.legs = 4'd2;
    result.flags.converged = 1'b1;
    result.flags.deadline_cut = 1'b1;
    result_fire = 1'b1;
    round_done = 1'b1;
    sram_access = 6'd5;
    latency_valid = 1'b1;
    latency = 32'd90;
    @(negedge clk);
    result.flags.converged = 1'b0;
    result.flags.unconverged = 1'b1;
    latency = 32'd40;
    escalation = 1'b1;
    esc_drop = 1'b1;
    @(negedge clk);
    result_fire = 1'b0;
    round_done = 1'b0;
    sram_access = 6'd0;
    latency_valid = 1'b0;
    escalation = 1'b0;
    esc_drop = 1'b0;
    read_ok(RegCounterBase + 4 * CntRounds, value);
    check(value == 2, "CNT_ROUNDS");
    read_ok(RegCounterBase + 4 * CntWindows, value);
    check(value == 2, "CNT_WINDOWS");
    read_ok(RegCounterBase + 4 * CntConverged, value);
    check(value == 1, "CNT_CONVERGED");
    read_ok(RegCounterBase + 4 * CntUnconverged, value);
    check(value == 1, "CNT_UNCONVERGED");
    read_ok(RegCounterBase + 4 * CntIterations, value);
    check(value == 14, "CNT_ITERATIONS");
    read_ok(RegCounterBase + 4 * CntLegs, value);
    check(value == 4, "CNT_LEGS");
    read_ok(RegCounterBase + 4 * CntDeadlineCuts, value);
    check(value == 2, "CNT_DL_CUTS");
    read_ok(RegCounterBase + 4 * CntSramAccess, value);
    check(value == 10, "CNT_SRAM");
    read_ok(RegCounterBase + 4 * CntEscalations, value);
    check(value == 1, "CNT_ESCALATIONS");
    read_ok(RegCounterBase + 4 * CntEscDrops, value);
    check(value == 1, "CNT_ESC_DROPS");
    read_ok(RegCounterBase + 4 * CntMaxLatency, value);
    check(value == 90, "CNT_MAX_LATENCY");
    read_ok(12'h0C0, value);
    check(value == 1, "CNT_FORWARDS after one unconverged window");

    // Count forwards only for unconverged windows that are not final
    $display("kao_csr_tb: forward counter");
    for (int kind = 0; kind < 5; kind++) begin
      @(negedge clk);
      result = '0;
      result.flags.converged = kind == 0;
      result.flags.unconverged = kind inside {1, 3, 4};
      result.flags.skipped = kind == 2;
      result.flags.final_window = kind inside {0, 1, 2};
      result.flags.watermark_cut = kind == 4;
      result_fire = 1'b1;
      @(negedge clk);
      result_fire = 1'b0;
      result = '0;
    end
    repeat (2) @(negedge clk);
    read_ok(12'h0C0, value);
    check(value == 3, $sformatf("CNT_FORWARDS %0d, expected 3", value));
    read_ok(RegCounterBase + 4 * CntWindows, value);
    check(value == 7, "CNT_WINDOWS with the forward cases");
    read_ok(RegCounterBase + 4 * CntUnconverged, value);
    check(value == 4, "CNT_UNCONVERGED with the forward cases");

    // Read a counter while it counts
    @(negedge clk);
    round_done = 1'b1;
    read_ok(RegCounterBase + 4 * CntRounds, value);
    @(negedge clk);
    round_done = 1'b0;
    check(value >= 2, "CNT_ROUNDS counting");

    // Rising-edge interrupts and the sticky DMA error
    write_ok(RegIrqStatus, 32'h1FF);
    @(negedge clk);
    backpressure = 1'b1;
    dma_err = 1'b1;
    @(negedge clk);
    dma_err = 1'b0;
    read_ok(RegIrqStatus, value);
    check(value[IrqBackpressure] && value[IrqDmaErr], "backpressure and DMA error interrupts");
    write_ok(RegIrqStatus, 32'h1FF);
    read_ok(RegIrqStatus, value);
    check(!value[IrqBackpressure], "backpressure level does not re-raise");
    read_ok(RegStatus, value);
    check(value[3] && value[7], "STATUS backpressure and DMA_ERR");
    backpressure = 1'b0;

    // Stop with LOAD and RUN in the same write
    drained = 1'b1;
    stop_pulses = 0;
    fork
      write_ok(RegCtrl, 32'h7);
      for (int cycle = 0; cycle < 12; cycle++) begin
        @(posedge clk);
        stop_pulses += stop;
      end
    join
    check(stop_pulses == 1, "one stop pulse");
    read_ok(RegIrqStatus, value);
    check(value[IrqCmdErr] && value[IrqDrained], "STOP taken, others refused, then DRAINED");
    read_ok(RegStatus, value);
    check(value[1:0] == 2'(StateIdle), "back to IDLE after drain");
    drained = 1'b0;

    // Refuse the offsets that the register map leaves out
    test_unlisted_offsets();

    // Run again and check counters and DMA_ERR clear
    write_ok(RegIrqStatus, 32'h1FF);
    write_ok(RegCtrl, 32'h2);
    read_ok(RegStatus, value);
    check(value[1:0] == 2'(StateRunning) && !value[7], "RUN clears DMA_ERR");
    read_ok(RegCounterBase + 4 * CntWindows, value);
    check(value == 0, "counters clear at RUN");
    read_ok(12'h0C0, value);
    check(value == 0, "CNT_FORWARDS clears at RUN");
    read_ok(RegCounterBase + 4 * CntTotal, value);
    check(value > 0 && value < 10, "CNT_CYCLES counts from RUN");
    write_ok(RegCtrl, 32'h4);
    repeat (5) @(posedge clk);
    read_ok(RegStatus, value);
    check(value[1:0] == 2'(StateDraining), "DRAINING until drained");
    drained = 1'b1;
    repeat (3) @(posedge clk);
    read_ok(RegStatus, value);
    check(value[1:0] == 2'(StateIdle), "IDLE after drained");
    drained = 1'b0;
  endtask

  // Hold the lane fill flag of the parser
  // The flag is forced, because with the image layout the last geometry word comes
  // 514 words before the CRC word, so no real fill runs in the settle phase.
  task automatic hold_lanes(bit busy);
    lane_hold = busy;
    if (busy) begin
      force u_dut.u_loader.u_parser.lanes_busy_o = 1'b1;
    end else begin
      release u_dut.u_loader.u_parser.lanes_busy_o;
    end
  endtask

  // Release the holds and raise an update at settle cycles counted from 0
  task automatic drive_hold(int gate_at, int lane_at, int update_at);
    int waited = 0;
    while (hold_state == HoldFetch && waited < Timeout) begin
      @(negedge clk);
      waited++;
    end
    for (int k = 0; hold_state == HoldSettle && k < 400; k++) begin
      if (k == gate_at) settle_gate = 1'b1;
      if (k == lane_at) hold_lanes(1'b0);
      if (k == update_at) begin
        late_update = 1'b1;
        hold_update_cycle = hold_cycle + 1;
      end
      @(negedge clk);
      late_update = 1'b0;
    end
    settle_gate = 1'b1;
    if (lane_hold) hold_lanes(1'b0);
  endtask

  // Load a good image with the steering, the lane fill and a late update under testbench control
  // An offset of -1 leaves that input alone. The steering is held unsettled and the lane fill
  // busy from LOAD on, as a derivation slower than the image would allow.
  task automatic hold_load(string name, int gate_at, int lane_at, int update_at);
    logic [31:0] value;
    int waited = 0;
    build_image();
    expect_writes();
    write_errors = 0;
    write_compare = 1'b1;
    write_ok(RegIrqStatus, 32'h1FF);
    write_ok(RegCfgBase, 32'h2000);
    write_ok(RegCfgLen, 32'(ImageBytes));
    write_ok(RegCtrl, 32'h1);

    // Start the holds once LOAD has cleared CFG_DONE
    hold_name = name;
    hold_state = HoldFetch;
    hold_finish_cycle = -1;
    hold_update_cycle = -1;
    if (gate_at >= 0) settle_gate = 1'b0;
    if (lane_at >= 0) hold_lanes(1'b1);
    fork
      serve_fetch(32'h2000, 32'(ImageBytes));
      drive_hold(gate_at, lane_at, update_at);
    join

    do begin
      read_ok(RegCfgStatus, value);
      waited++;
    end while (value[1:0] == 2'b00 && waited < 200);
    check(value == 32'h1, $sformatf("%s: CFG_STATUS 0x%08h, expected done", name, value));
    check(hold_state == HoldIdle, {name, ": finish and CFG_DONE seen in the settle phase"});
    compare_config();
    check(write_errors == 0 && expected_writes.size() == 0, {name, ": table write stream"});
    write_compare = 1'b0;
    if (hold_finish_cycle >= 0) begin
      $display("kao_csr_tb: %s, finish after settle cycle %0d", name,
               hold_finish_cycle - 1 - hold_settle_cycle);
    end else begin
      $display("kao_csr_tb: %s, no finish seen", name);
    end
    hold_state = HoldIdle;
  endtask

  // Check that an update in the settle phase costs the full steering walks
  // The steering needs two whole walks of 16 cycles and at most 49 cycles after an update,
  // and the finish comes one cycle after it has settled.
  task automatic check_update_wait(string name);
    longint wait_cycles = hold_finish_cycle - hold_update_cycle;
    check(hold_update_cycle >= 0 && wait_cycles >= 34 && wait_cycles <= 50, $sformatf(
          "%s: finish %0d cycles after the update, expected 34 to 50", name, wait_cycles));
  endtask

  // Show that CFG_DONE and the loader's finish wait for the steering and the lane fill
  task automatic test_settle_hold();
    logic [31:0] value;
    int code;
    int index;
    int waited = 0;

    // Report at once without a hold, with short and long holds of each input
    hold_load("settle without hold", -1, -1, -1);
    check(hold_finish_cycle - 1 == hold_settle_cycle, "settle phase of one cycle without hold");
    hold_load("steering held 1 cycle", 1, -1, -1);
    hold_load("steering held 45 cycles", 45, -1, -1);
    hold_load("lanes held 1 cycle", -1, 1, -1);
    hold_load("lanes held 64 cycles", -1, 64, -1);

    // Release the two holds apart and together
    hold_load("lanes released before the steering", 30, 10, -1);
    hold_load("steering released before the lanes", 10, 30, -1);
    hold_load("both released together", 20, 20, -1);

    // Settle again after an update in the settle phase
    hold_load("update in the first settle cycle", -1, -1, 0);
    check_update_wait("update in the first settle cycle");
    hold_load("update as the steering hold ends", 25, -1, 25);
    check_update_wait("update as the steering hold ends");
    hold_load("update under a short lane hold", -1, 20, 3);
    check_update_wait("update under a short lane hold");
    hold_load("update under a long lane hold", -1, 70, 3);
    hold_load("update while both are held", 15, 15, 5);
    check_update_wait("update while both are held");

    // Draw holds and updates at random
    for (int trial = 0; trial < 8; trial++) begin
      int gate_at = $urandom_range(3) == 0 ? -1 : $urandom_range(60);
      int lane_at = $urandom_range(3) == 0 ? -1 : $urandom_range(70);
      int last_at = gate_at > lane_at ? gate_at : lane_at;
      int update_at = $urandom_range(2) == 0 ? -1 : $urandom_range(last_at < 0 ? 0 : last_at);
      hold_load($sformatf("random hold %0d (steering %0d, lanes %0d, update %0d)", trial, gate_at,
                          lane_at, update_at), gate_at, lane_at, update_at);
    end

    // Report a rejected image at once, with both holds still on
    build_image();
    image[CrcWord][5] = !image[CrcWord][5];
    ref_check(32'h2000, 32'(ImageBytes), code, index);
    check(code == 12, "rejected image for the hold has a CRC fault");
    write_ok(RegIrqStatus, 32'h1FF);
    write_ok(RegCtrl, 32'h1);
    settle_gate = 1'b0;
    hold_lanes(1'b1);
    serve_fetch(32'h2000, 32'(ImageBytes));
    do begin
      read_ok(RegCfgStatus, value);
      waited++;
    end while (value[1:0] == 2'b00 && waited < 200);
    check(value[1:0] == 2'b10 && int'(value[11:8]) == code && int'(value[26:16]) == index &&
          tables_settled === 1'b0 && lane_hold,
          $sformatf("rejected image reported under both holds, CFG_STATUS 0x%08h", value));
    settle_gate = 1'b1;
    hold_lanes(1'b0);
    $display("kao_csr_tb: rejected image reported after %0d status reads under both holds", waited);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("kao_csr_tb: seed %0d, %0d random images", seed, Trials);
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
    latency_valid = 0;
    latency = '0;
    escalation = 0;
    esc_drop = 0;
    sram_access = '0;
    esc_prod = '0;
    foreach (code_seen[code]) code_seen[code] = 0;
    late_override = 1'b0;
    late_update = 1'b0;
    late_write = 1'b0;
    late_table = '0;
    settle_gate = 1'b1;
    lane_hold = 1'b0;
    hold_state = HoldIdle;
    hold_cycle = 0;
    hold_settle_cycle = -1;
    hold_finish_cycle = -1;
    hold_update_cycle = -1;
    cycle_count = 0;
    late_cycle = -1;
    done_cycle = -1;
    done_seen = 1'b0;
    done_cycles = 0;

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

    $display("kao_csr_tb: registers");
    test_registers();
    $display("kao_csr_tb: commands and counters");
    test_commands();

    // Good images, then one change each
    $display("kao_csr_tb: good and faulty images");
    for (int trial = 0; trial < Trials; trial++) begin
      build_image();
      load_and_check(32'h2000, 32'(ImageBytes), $sformatf("image %0d", trial));
      mutate(trial % 7);
      load_and_check(32'h2000, 32'(ImageBytes), $sformatf("image %0d changed", trial));
    end

    // Directed codes
    $display("kao_csr_tb: directed checks");
    build_image();
    load_and_check(32'h2004, 32'(ImageBytes), "unaligned base");
    load_and_check(32'h2000, 32'(ImageBytes) - 8, "short length");
    build_image();
    image[0][39:32] = 8'd2;
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "wrong version");
    build_image();
    image[1][7:4] = 4'd9;
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "leg limit above 8");
    build_image();
    image[1][12] = 1'b1;
    image[1][20:16] = 5'd17;
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "normalized parameter above 16");
    build_image();
    image[1][7:4]   = 4'd8;
    image[2][47:42] = 6'd0;
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "zero cap of leg 7");
    build_image();
    image[3][14:8]  = 7'd3;
    image[3][22:16] = 7'd5;
    image[3][6:0]   = 7'd16;
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "l * m differs from Z");
    build_image();
    build_full_table(BasisZ);
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "too many entries");
    build_image();
    build_full_table(BasisX, 48);
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "exactly 48 entries");
    build_image();
    build_full_table(BasisX, 49);
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "49 entries");
    build_image();
    build_full_table(BasisX);
    for (int n = 5; n < 37; n++) image[n] = '0;
    put_entry(BasisX, 0, 0, 3, make_entry(0, 2, 1, 1));
    put_entry(BasisX, 0, 2, 6, make_entry(0, 2, 1, 1));
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "duplicate two beats apart");
    build_image();
    build_full_table(BasisX);
    for (int n = 5; n < 37; n++) image[n] = '0;
    put_entry(BasisX, 1, 0, 7, make_entry(1, 3, 1, 1));
    put_entry(BasisX, 1, 1, 0, make_entry(0, 4, 1, 1));
    put_entry(BasisX, 1, 1, 1, make_entry(0, 2, 1, 1));
    put_entry(BasisX, 1, 2, 2, make_entry(1, 3, 2, 1));
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "placement across another column");
    build_image();
    build_full_table(BasisX);
    for (int n = 5; n < 37; n++) image[n] = '0;
    put_entry(BasisX, 0, 0, 0, make_entry(0, 5, 1, 1));
    put_entry(BasisX, 0, 1, 1, make_entry(0, 5, 2, 1));
    put_entry(BasisX, 0, 2, 1, make_entry(0, 5, 3, 1));
    put_entry(BasisX, 0, 2, 0, make_entry(1, 6, 3, 1));
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "merge chain over three beats");
    build_image();
    put_entry(BasisZ, 0, 0, 4, make_entry(1, 13, 0, 0));
    put_entry(BasisZ, 0, 0, 5, make_entry(1, 3, 60, 0));
    seal();
    load_and_check(32'h2000, 32'(ImageBytes), "two faults in one word");

    $display("kao_csr_tb: settle hold");
    test_settle_hold();

    // Leave this case last, because the steering keeps the late table afterwards
    $display("kao_csr_tb: steering table written with the last image word");
    build_image();
    begin
      bit only_last;
      bit differs;
      int col;
      only_last = 1'b1;
      differs = 1'b0;

      // Pick a column whose lone same-round entry moves the injection order of X
      for (int t = 0; t < int'(image[3][26:24]); t++) begin
        for (int p = 0; p < Slots; p++) begin
          logic [31:0] entry;
          entry = image[5+t*4+p/2][(p%2)*32+:32];
          if (entry[0] && !entry[1] && int'(entry[7:4]) != Cols - 1) only_last = 1'b0;
        end
      end
      col = only_last ? Cols - 2 : Cols - 1;
      late_table = '0;
      late_table[BasisX][0][0][0] = '{valid: 1'b1, offset: 1'b0, col: ColW'(col), shift_x: '0,
                                      shift_y: '0, merge_next: 1'b0};

      late_write = 1'b1;
      load_and_check(32'h2000, 32'(ImageBytes), "late steering table");
      late_write = 1'b0;

      for (int k = 0; k < Cols; k++) begin
        if (ref_inject(late_table, BasisX, k) != ref_inject(base_table, BasisX, k)) differs = 1'b1;
      end
      check(late_override && differs, "late table moves the injection order");
      $display("kao_csr_tb: late table at cycle %0d, CFG_DONE at cycle %0d", late_cycle,
               done_cycle);
      check(done_cycle - late_cycle > 16, $sformatf(
            "CFG_DONE %0d cycles after the late table write, within one walk",
            done_cycle - late_cycle));
    end
    check(done_cycles > 0, "CFG_DONE seen by the steering check");

    for (int code = 0; code <= 13; code++) begin
      check(code_seen[code] > 0, $sformatf("reference verdict %0d exercised", code));
    end
    $display("kao_csr_tb: verdicts seen %p", code_seen);

    if (errors == 0) begin
      $display("PASS kao_csr_tb: %0d checks", checks);
    end else begin
      $display("FAIL kao_csr_tb: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

  initial begin
    #(64'd200_000_000);
    $display("FAIL kao_csr_tb: timeout");
    $finish;
  end

endmodule
