// CFG_DONE settle hold unit test

`include "kao_assert.svh"

module kao_csr_settle_tb;
  import kao_pkg::*;

  `include "kao_csr_env.svh"

  // Steering and the holds on its inputs
  logic steer_settled;
  logic settle_gate;
  bit lane_hold;
  base_table_t [Bases-1:0] late_table;
  base_table_t [Bases-1:0] steer_table;
  logic [Bases-1:0][Cols-1:0][ColW-1:0] inject_col;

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
  longint done_cycle;
  logic done_seen;
  int unsigned done_cycles;

  always @(posedge clk) begin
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

  // Hold the lane fill flag of the parser
  // The flag is forced, because with the image layout the last geometry word comes
  // 611 words before the CRC word, so no real fill runs in the settle phase.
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
    write_ok(RegIrqStatus, IrqAll);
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
      $display("kao_csr_settle_tb: %s, finish after settle cycle %0d", name,
               hold_finish_cycle - 1 - hold_settle_cycle);
    end else begin
      $display("kao_csr_settle_tb: %s, no finish seen", name);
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
    write_ok(RegIrqStatus, IrqAll);
    write_ok(RegCtrl, 32'h1);
    settle_gate = 1'b0;
    hold_lanes(1'b1);
    serve_fetch(32'h2000, 32'(ImageBytes));
    do begin
      read_ok(RegCfgStatus, value);
      waited++;
    end while (value[1:0] == 2'b00 && waited < 200);
    check(value[1:0] == 2'b10 && int'(value[12:8]) == code && int'(value[26:16]) == index &&
          tables_settled === 1'b0 && lane_hold,
          $sformatf("rejected image reported under both holds, CFG_STATUS 0x%08h", value));
    settle_gate = 1'b1;
    hold_lanes(1'b0);
    $display("kao_csr_settle_tb: rejected image reported after %0d status reads under both holds",
             waited);
  endtask

  initial begin
    start_bench("kao_csr_settle_tb", "settle hold and late steering table");
    late_table = '0;
    settle_gate = 1'b1;
    lane_hold = 1'b0;
    hold_state = HoldIdle;
    hold_cycle = 0;
    hold_settle_cycle = -1;
    hold_finish_cycle = -1;
    hold_update_cycle = -1;
    done_cycle = -1;
    done_seen = 1'b0;
    done_cycles = 0;

    $display("kao_csr_settle_tb: settle hold");
    test_settle_hold();

    // Leave this case last, because the steering keeps the late table afterwards
    $display("kao_csr_settle_tb: steering table written with the last image word");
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
      $display("kao_csr_settle_tb: late table at cycle %0d, CFG_DONE at cycle %0d", late_cycle,
               done_cycle);
      check(done_cycle - late_cycle > 16, $sformatf(
            "CFG_DONE %0d cycles after the late table write, within one walk",
            done_cycle - late_cycle));
    end
    check(done_cycles > 0, "CFG_DONE seen by the steering check");

    finish_bench("kao_csr_settle_tb");
  end

  initial begin
    #(64'd200_000_000);
    $display("FAIL kao_csr_settle_tb: timeout");
    $finish;
  end

endmodule
