// Gate-level operating run

`timescale 1ps / 1ps

module kao_gate_run_tb;

  localparam integer HalfPeriod = 938;
  localparam integer RoundCycles = 533;
  localparam integer ImageWords = 1226;
  localparam integer ImageBytes = ImageWords * 8;
  localparam [31:0] ImageBase = 32'h1000_0000;
  localparam integer MaxLines = 1024;
  localparam integer MaxBeats = 4096;
  localparam integer MaxErrors = 20;
  localparam integer StopErrors = 1000;

  // Registers
  localparam [11:0] RegCtrl = 12'h008;
  localparam [11:0] RegCfgBase = 12'h010;
  localparam [11:0] RegCfgLen = 12'h014;
  localparam [11:0] RegCfgStatus = 12'h018;
  localparam [11:0] RegIrqStatus = 12'h038;
  localparam [11:0] RegCounterBase = 12'h080;
  localparam [11:0] RegCorrLegs = 12'h0cc;
  localparam [11:0] RegCorrWins = 12'h0d0;

  reg clk_i = 1'b0;
  reg rst_ni = 1'b1;

  // APB
  reg psel_i = 1'b0;
  reg penable_i = 1'b0;
  reg pwrite_i = 1'b0;
  reg [11:0] paddr_i = 12'h000;
  reg [31:0] pwdata_i = 32'h0;
  reg [3:0] pstrb_i = 4'h0;

  // Syndrome stream
  reg syn_tvalid_i = 1'b0;
  reg [127:0] syn_tdata_i = 128'h0;
  reg [18:0] syn_tuser_i = 19'h0;
  reg syn_tlast_i = 1'b0;

  // Image reads
  reg [1:0] m_axi_rid_i = 2'h0;
  reg [63:0] m_axi_rdata_i = 64'h0;
  reg [1:0] m_axi_rresp_i = 2'h0;
  reg m_axi_rlast_i = 1'b0;
  reg m_axi_rvalid_i = 1'b0;

  // Tie the other inputs
  // The escalation ring stays disabled, so no write channel is ever ready.
  wire test_en_i = 1'b0;
  wire [2:0] pprot_i = 3'h0;
  wire frm_tready_i = 1'b1;
  wire m_axi_awready_i = 1'b0;
  wire m_axi_wready_i = 1'b0;
  wire [1:0] m_axi_bid_i = 2'h0;
  wire [1:0] m_axi_bresp_i = 2'h0;
  wire m_axi_bvalid_i = 1'b0;
  wire m_axi_arready_i = 1'b1;

  `include "kao_gate_dut.svh"

  always #HalfPeriod clk_i = ~clk_i;

  // Every input is driven at the falling edge and sampled 1 ps later, so a
  // sampled handshake is exactly the one that the next rising edge takes.

  integer errors = 0;
  integer cycle = 0;
  reg checking = 1'b0;

  // Stop a failing run early, because it would otherwise wait out the cycle limit
  task automatic report_error(input [8*160:1] text);
    begin
      errors = errors + 1;
      if (errors <= MaxErrors) $display("ERROR @%0d: %0s", cycle, text);
      if (errors == StopErrors) begin
        $display("FAIL kao_gate_run_tb: stopped at cycle %0d after %0d errors", cycle, errors);
        $finish;
      end
    end
  endtask

  always @(negedge clk_i) cycle <= cycle + 1;

  // Case files
  reg [63:0] image[0:ImageWords-1];
  reg [15:0] line_round[0:MaxLines-1];
  reg line_basis[0:MaxLines-1];
  reg line_final[0:MaxLines-1];
  reg [127:0] line_data[0:MaxLines-1];
  integer lines = 0;
  reg [1:0] expect_kind[0:1][0:MaxBeats-1];
  reg [31:0] expect_value[0:1][0:MaxBeats-1];
  integer expect_count[0:1];
  integer seen_count[0:1];

  // Report progress every 2,000 cycles
  always @(negedge clk_i) begin
    if (cycle % 2000 == 0 && cycle != 0) begin
      $display("run: cycle %0d, %0d X and %0d Z frame beats, %0d errors", cycle, seen_count[0],
               seen_count[1], errors);
      $fflush;
    end
  end

  reg [8*512:1] image_path;
  reg [8*512:1] rounds_path;
  reg [8*512:1] expected_path;
  integer max_cycles;
  integer debug_mode;
  integer expect_corr_legs;
  integer expect_corr_wins;
  logic [31:0] mode_bits;

  task automatic read_case;
    integer fd;
    integer found;
    integer round_value;
    integer basis_value;
    integer final_value;
    integer kind_value;
    reg [127:0] data;
    reg [8*256:1] text;
    reg [8*16:1] word;
    begin
      $readmemh(image_path, image);
      if (^image[ImageWords-1] === 1'bx) report_error("image file is short");

      // Read the stream, one beat per line
      fd = $fopen(rounds_path, "r");
      if (fd == 0) begin
        report_error("cannot open the rounds file");
      end else begin
        while (!$feof(
            fd
        )) begin
          text  = "";
          found = $fgets(text, fd);
          if ($sscanf(text, "%s", word) == 1 && word == "stop")
            report_error("cases ending with STOP are not run");
          if ($sscanf(text, "%d %d %d %h", round_value, basis_value, final_value, data) == 4) begin
            line_round[lines] = round_value[15:0];
            line_basis[lines] = basis_value[0];
            line_final[lines] = final_value[0];
            line_data[lines] = data;
            lines = lines + 1;
          end
        end
        $fclose(fd);
      end

      // Read the frame beats of the reference model
      expect_count[0] = 0;
      expect_count[1] = 0;
      fd = $fopen(expected_path, "r");
      if (fd == 0) begin
        report_error("cannot open the expected frames");
      end else begin
        while (!$feof(
            fd
        )) begin
          text  = "";
          found = $fgets(text, fd);
          if ($sscanf(
                  text, "%s %d %d %h", word, basis_value, kind_value, data
              ) == 4 && word == "beat") begin
            expect_kind[basis_value][expect_count[basis_value]] = kind_value[1:0];
            expect_value[basis_value][expect_count[basis_value]] = data[31:0];
            expect_count[basis_value] = expect_count[basis_value] + 1;
          end
        end
        $fclose(fd);
      end
      $display("run: %0d stream beats, %0d X and %0d Z frame beats expected", lines,
               expect_count[0], expect_count[1]);
      $fflush;
      if (lines == 0 || expect_count[0] + expect_count[1] == 0) report_error("empty case");
    end
  endtask

  // APB access, two cycles or more
  task automatic apb_access(input write, input [11:0] addr, input [31:0] wdata,
                            output [31:0] rdata);
    begin
      @(negedge clk_i);
      psel_i = 1'b1;
      penable_i = 1'b0;
      pwrite_i = write;
      paddr_i = addr;
      pwdata_i = wdata;
      pstrb_i = write ? 4'hf : 4'h0;
      @(negedge clk_i);
      penable_i = 1'b1;
      #1;
      while (pready_o !== 1'b1) begin
        @(negedge clk_i);
        #1;
      end
      rdata = prdata_o;
      if (pslverr_o !== 1'b0) report_error("APB error response");
      if (!write && ^rdata === 1'bx) report_error("APB read data unknown");
      @(negedge clk_i);
      psel_i = 1'b0;
      penable_i = 1'b0;
      pwrite_i = 1'b0;
    end
  endtask

  task automatic apb_write(input [11:0] addr, input [31:0] wdata);
    reg [31:0] unused;
    begin
      apb_access(1'b1, addr, wdata, unused);
    end
  endtask

  task automatic apb_read(input [11:0] addr, output [31:0] rdata);
    begin
      apb_access(1'b0, addr, 32'h0, rdata);
    end
  endtask

  // Image memory, up to 8 read bursts queued
  reg [31:0] burst_addr[0:7];
  reg [7:0] burst_len[0:7];
  reg [1:0] burst_id[0:7];
  reg [2:0] burst_head = 3'd0;
  reg [2:0] burst_tail = 3'd0;
  reg [3:0] burst_count = 4'd0;
  reg [7:0] burst_beat = 8'd0;
  reg ar_fire = 1'b0;
  reg r_fire = 1'b0;
  integer word_index;

  always @(negedge clk_i) begin
    // Take the transfers of the last rising edge
    if (ar_fire) begin
      burst_addr[burst_tail] = m_axi_araddr_o;
      burst_len[burst_tail] = m_axi_arlen_o;
      burst_id[burst_tail] = m_axi_arid_o;
      burst_tail = burst_tail + 3'd1;
      burst_count = burst_count + 4'd1;
    end
    if (r_fire) begin
      if (burst_beat == burst_len[burst_head]) begin
        burst_beat  = 8'd0;
        burst_head  = burst_head + 3'd1;
        burst_count = burst_count - 4'd1;
      end else begin
        burst_beat = burst_beat + 8'd1;
      end
    end

    // Drive the next read beat
    m_axi_rvalid_i = burst_count != 4'd0;
    m_axi_rid_i = burst_id[burst_head];
    m_axi_rlast_i = burst_beat == burst_len[burst_head];
    word_index = (burst_addr[burst_head] - ImageBase) / 8 + burst_beat;
    if (burst_count != 4'd0 && (word_index < 0 || word_index >= ImageWords)) begin
      report_error("image read outside the image");
      m_axi_rdata_i = 64'h0;
      m_axi_rresp_i = 2'b10;
    end else begin
      m_axi_rdata_i = image[word_index];
      m_axi_rresp_i = 2'b00;
    end

    #1;
    ar_fire = m_axi_arvalid_o === 1'b1;
    r_fire  = m_axi_rvalid_i && m_axi_rready_o === 1'b1;
    if (ar_fire && burst_count >= 4'd8) report_error("more than 8 read bursts outstanding");
  end

  // Syndrome stream, one round every RoundCycles cycles from RUN
  reg streaming = 1'b0;
  integer run_cycle = 0;
  integer next_line = 0;
  reg syn_fire = 1'b0;

  always @(negedge clk_i) begin
    if (syn_fire) next_line = next_line + 1;
    syn_tvalid_i = 1'b0;
    if (streaming && next_line < lines &&
        cycle >= run_cycle + line_round[next_line] * RoundCycles) begin
      syn_tvalid_i = 1'b1;
      syn_tdata_i  = line_data[next_line];
      syn_tuser_i  = {1'b0, line_final[next_line], line_basis[next_line], line_round[next_line]};
      syn_tlast_i  = line_final[next_line] || line_basis[next_line];
    end
    #1;
    syn_fire = syn_tvalid_i && syn_tready_o === 1'b1;
  end

  // Frame stream against the reference model
  reg frm_fire = 1'b0;
  reg [31:0] frm_data;
  reg [2:0] frm_user;
  reg [8*160:1] text;
  integer basis;

  always @(negedge clk_i) begin
    if (frm_fire) begin
      basis = frm_user[0];
      if (seen_count[basis] >= expect_count[basis]) begin
        $sformat(text, "basis %0d: frame beat %08h beyond the %0d expected", basis, frm_data,
                 expect_count[basis]);
        report_error(text);
      end else if (frm_user[2:1] !== expect_kind[basis][seen_count[basis]] ||
                   frm_data !== expect_value[basis][seen_count[basis]]) begin
        $sformat(text, "basis %0d beat %0d: kind %0d data %08h, expected kind %0d data %08h",
                 basis, seen_count[basis], frm_user[2:1], frm_data,
                 expect_kind[basis][seen_count[basis]], expect_value[basis][seen_count[basis]]);
        report_error(text);
      end
      if (frm_user[2:1] == 2'd0 && frm_data[28:27] != 2'b00)
        report_error(
            "window cut by the watermark or the deadline, which the model does not predict");
      seen_count[basis] = seen_count[basis] + 1;
    end
    #1;
    frm_fire = frm_tvalid_o === 1'b1;
    frm_data = frm_tdata_o;
    frm_user = frm_tuser_o;
    if (frm_fire && (^frm_data === 1'bx || ^frm_user === 1'bx)) report_error("frame beat unknown");
  end

  // Control outputs known in every cycle after the release, no escalation write
  always @(negedge clk_i) begin
    #1;
    if (checking) begin
      if (^control === 1'bx) begin
        $sformat(text, "control outputs %b", control);
        report_error(text);
      end
      if (m_axi_awvalid_o === 1'b1 || m_axi_wvalid_o === 1'b1)
        report_error("write with the ring disabled");
      if (m_axi_arvalid_o === 1'b1 && (^m_axi_araddr_o === 1'bx || ^m_axi_arlen_o === 1'bx))
        report_error("read address unknown");
    end
  end

  // Firmware
  reg [31:0] value;
  integer waited;
  integer side;

  initial begin
    seen_count[0] = 0;
    seen_count[1] = 0;
    if (!$value$plusargs(
            "image=%s", image_path
        ) || !$value$plusargs(
            "rounds=%s", rounds_path
        ) || !$value$plusargs(
            "expected=%s", expected_path
        ) || !$value$plusargs(
            "corr_legs=%d", expect_corr_legs
        ) || !$value$plusargs(
            "corr_wins=%d", expect_corr_wins
        )) begin
      $display(
          "FAIL kao_gate_run_tb: +image=, +rounds=, +expected=, +corr_legs= and +corr_wins= are needed");
      $finish;
    end
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 200000;

    // Keep CTRL.DEBUG in every RUN and STOP write, because a write without it ends debug mode
    if (!$value$plusargs("debug=%d", debug_mode)) debug_mode = 0;
    mode_bits = (debug_mode != 0) ? 32'h10 : 32'h0;
    $display("run: CTRL.DEBUG %0d", mode_bits[4]);
    read_case;
    $display("run: correlated mode %0d, phase-2 cap %0d", image[1][24], image[1][37:32]);

    // Start from X with the clock running, then pulse the reset
    $display("run: control outputs at time 0: %b", control);
    repeat (2) @(negedge clk_i);
    rst_ni = 1'b0;
    repeat (8) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (3) @(negedge clk_i);
    checking = 1'b1;
    $display("run: reset released at cycle %0d", cycle);

    // Load the image
    apb_write(RegCfgBase, ImageBase);
    apb_write(RegCfgLen, ImageBytes);
    apb_write(RegCtrl, 32'h1);
    value  = 32'h0;
    waited = 0;
    while (value[1:0] == 2'b00 && waited < max_cycles) begin
      apb_read(RegCfgStatus, value);
      waited = waited + 3;
    end
    $display("run: CFG_STATUS %08h at cycle %0d", value, cycle);
    if (value[1:0] != 2'b01) report_error("image not accepted");

    // Run the stream, then stop after the last beat and wait for the drain
    apb_write(RegCtrl, 32'h2 | mode_bits);
    run_cycle = cycle;
    streaming = 1'b1;
    while (next_line < lines && cycle < run_cycle + max_cycles) @(negedge clk_i);
    $display("run: %0d of %0d stream beats sent by cycle %0d", next_line, lines, cycle);
    apb_write(RegCtrl, 32'h4 | mode_bits);
    value = 32'h0;
    while (!value[6] && cycle < run_cycle + max_cycles) begin
      repeat (50) @(negedge clk_i);
      apb_read(RegIrqStatus, value);
    end
    $display("run: IRQ_STATUS %08h at cycle %0d", value, cycle);
    if (!value[6]) report_error("not drained within the cycle limit");
    apb_read(RegCounterBase + 12'h004, value);
    $display("run: CNT_WINDOWS %0d", value);

    // Compare the counters of correlated mode with the model
    apb_read(RegCorrLegs, value);
    $display("run: CNT_CORR_LEGS %0d, model %0d", value, expect_corr_legs);
    if (value !== expect_corr_legs) report_error("CNT_CORR_LEGS differs from the model");
    apb_read(RegCorrWins, value);
    $display("run: CNT_CORR_WINS %0d, model %0d", value, expect_corr_wins);
    if (value !== expect_corr_wins) report_error("CNT_CORR_WINS differs from the model");

    // Every expected beat must have left
    for (side = 0; side < 2; side = side + 1) begin
      $display("run: basis %0d: %0d of %0d frame beats", side, seen_count[side],
               expect_count[side]);
      if (seen_count[side] != expect_count[side]) report_error("frame beats missing");
    end
    if (errors == 0) $display("PASS kao_gate_run_tb");
    else $display("FAIL kao_gate_run_tb: %0d errors", errors);
    $finish;
  end

endmodule
