// Gate-level operating run

`timescale 1ps / 1ps

`ifndef KAO_BLOCKS
`define KAO_BLOCKS 1
`endif

module kao_gate_run_tb;

  localparam integer Blocks = `KAO_BLOCKS;
  localparam integer HalfPeriod = 938;
  localparam integer RoundCycles = 533;
  localparam integer ImageWords = 1226;
  localparam integer ImageBytes = ImageWords * 8;
  localparam [31:0] ImageBase = 32'h1000_0000;
  localparam integer MaxLines = 1024;
  localparam integer MaxBeats = 4096;
  localparam integer MaxErrors = 20;
  localparam integer StopErrors = 1000;

  // Global registers
  localparam [11:0] RegVersion = 12'h004;
  localparam [11:0] RegCtrl = 12'h008;
  localparam [11:0] RegCfgBase = 12'h010;
  localparam [11:0] RegCfgLen = 12'h014;
  localparam [11:0] RegCfgStatus = 12'h018;

  // Block bank registers, from the bank base 0x100 * (b + 1)
  localparam [11:0] BankCtrl = 12'h008;
  localparam [11:0] BankIrqStatus = 12'h038;
  localparam [11:0] BankWindows = 12'h084;
  localparam [11:0] BankCorrLegs = 12'h0cc;
  localparam [11:0] BankCorrWins = 12'h0d0;

  reg clk_i = 1'b0;
  reg rst_ni = 1'b1;

  // APB
  reg psel_i = 1'b0;
  reg penable_i = 1'b0;
  reg pwrite_i = 1'b0;
  reg [11:0] paddr_i = 12'h000;
  reg [31:0] pwdata_i = 32'h0;
  reg [3:0] pstrb_i = 4'h0;

  // Syndrome streams
  reg [Blocks-1:0] syn_tvalid_i = {Blocks{1'b0}};
  reg [128*Blocks-1:0] syn_tdata_i = {128 * Blocks{1'b0}};
  reg [19*Blocks-1:0] syn_tuser_i = {19 * Blocks{1'b0}};
  reg [Blocks-1:0] syn_tlast_i = {Blocks{1'b0}};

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
  wire [Blocks-1:0] frm_tready_i = {Blocks{1'b1}};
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

  // Case of every block
  reg [63:0] image[0:ImageWords-1];
  reg [15:0] line_round[0:Blocks-1][0:MaxLines-1];
  reg line_basis[0:Blocks-1][0:MaxLines-1];
  reg line_final[0:Blocks-1][0:MaxLines-1];
  reg [127:0] line_data[0:Blocks-1][0:MaxLines-1];
  integer lines[0:Blocks-1];
  reg [1:0] expect_kind[0:Blocks-1][0:1][0:MaxBeats-1];
  reg [31:0] expect_value[0:Blocks-1][0:1][0:MaxBeats-1];
  integer expect_count[0:Blocks-1][0:1];
  integer seen_count[0:Blocks-1][0:1];
  integer expect_corr_legs[0:Blocks-1];
  integer expect_corr_wins[0:Blocks-1];

  string run_path;
  integer max_cycles;
  integer debug_mode;
  logic [31:0] mode_bits;

  // Report progress every 2,000 cycles
  integer shown;
  reg [8*160:1] progress;

  always @(negedge clk_i) begin
    if (cycle % 2000 == 0 && cycle != 0) begin
      progress = "";
      for (shown = 0; shown < Blocks; shown = shown + 1) begin
        $sformat(progress, "%0s, block %0d %0d X %0d Z", progress, shown, seen_count[shown][0],
                 seen_count[shown][1]);
      end
      $display("run: cycle %0d%0s frame beats, %0d errors", cycle, progress, errors);
      $fflush;
    end
  end

  function [11:0] bank(input integer block, input [11:0] offset);
    bank = 12'h100 * (block + 1) + offset;
  endfunction

  // Read one block's stream, its model frames and its model counts
  task automatic read_block(input integer block);
    integer fd;
    integer found;
    integer round_value;
    integer basis_value;
    integer final_value;
    integer kind_value;
    integer count_value;
    reg [127:0] data;
    reg [8*256:1] text;
    reg [8*16:1] word;
    string folder;
    begin
      folder = $sformatf("%0s/block%0d", run_path, block);
      lines[block] = 0;
      fd = $fopen({folder, "/rounds.txt"}, "r");
      if (fd == 0) begin
        report_error("cannot open a rounds file");
      end else begin
        while (!$feof(
            fd
        )) begin
          text  = "";
          found = $fgets(text, fd);
          if ($sscanf(text, "%s", word) == 1 && word == "stop")
            report_error("cases ending with STOP are not run");
          if ($sscanf(text, "%d %d %d %h", round_value, basis_value, final_value, data) == 4) begin
            line_round[block][lines[block]] = round_value[15:0];
            line_basis[block][lines[block]] = basis_value[0];
            line_final[block][lines[block]] = final_value[0];
            line_data[block][lines[block]] = data;
            lines[block] = lines[block] + 1;
          end
        end
        $fclose(fd);
      end

      // Take the frame beats of the reference model
      expect_count[block][0] = 0;
      expect_count[block][1] = 0;
      fd = $fopen({folder, "/frames.txt"}, "r");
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
            expect_kind[block][basis_value][expect_count[block][basis_value]] = kind_value[1:0];
            expect_value[block][basis_value][expect_count[block][basis_value]] = data[31:0];
            expect_count[block][basis_value] = expect_count[block][basis_value] + 1;
          end
        end
        $fclose(fd);
      end

      // Take the correlated-mode counts of the model
      expect_corr_legs[block] = -1;
      expect_corr_wins[block] = -1;
      fd = $fopen({folder, "/counts.txt"}, "r");
      if (fd == 0) begin
        report_error("cannot open the model counts");
      end else begin
        while (!$feof(
            fd
        )) begin
          text  = "";
          found = $fgets(text, fd);
          if ($sscanf(text, "%s %d", word, count_value) == 2) begin
            if (word == "corr_legs") expect_corr_legs[block] = count_value;
            if (word == "corr_wins") expect_corr_wins[block] = count_value;
          end
        end
        $fclose(fd);
      end
      if (expect_corr_legs[block] < 0 || expect_corr_wins[block] < 0)
        report_error("model counts incomplete");

      $display("run: block %0d: %0d stream beats, %0d X and %0d Z frame beats expected", block,
               lines[block], expect_count[block][0], expect_count[block][1]);
      $fflush;
      if (lines[block] == 0 || expect_count[block][0] + expect_count[block][1] == 0)
        report_error("empty case");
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

  // Stream state of every block, one round every RoundCycles cycles from its RUN
  reg streaming[0:Blocks-1];
  integer run_cycle[0:Blocks-1];
  integer next_line[0:Blocks-1];

  genvar g;
  generate
    for (g = 0; g < Blocks; g = g + 1) begin : g_block
      reg syn_fire = 1'b0;
      integer line;

      // Drive the syndrome stream of the block
      always @(negedge clk_i) begin
        if (syn_fire) next_line[g] = next_line[g] + 1;
        line = next_line[g];
        syn_tvalid_i[g] = 1'b0;
        if (streaming[g] && line < lines[g] &&
            cycle >= run_cycle[g] + line_round[g][line] * RoundCycles) begin
          syn_tvalid_i[g] = 1'b1;
          syn_tdata_i[128*g+:128] = line_data[g][line];
          syn_tuser_i[19*g+:19] = {
            1'b0, line_final[g][line], line_basis[g][line], line_round[g][line]
          };
          syn_tlast_i[g] = line_final[g][line] || line_basis[g][line];
        end
        #1;
        syn_fire = syn_tvalid_i[g] && syn_tready_o[g] === 1'b1;
      end

      // Check the frame stream of the block against the reference model
      reg frm_fire = 1'b0;
      reg [31:0] frm_data;
      reg [2:0] frm_user;
      reg frm_last;
      reg [8*160:1] text;
      integer basis;
      integer seen;
      reg last_expected;

      always @(negedge clk_i) begin
        if (frm_fire) begin
          basis = frm_user[0];
          seen  = seen_count[g][basis];
          if (seen >= expect_count[g][basis]) begin
            $sformat(text, "block %0d basis %0d: frame beat %08h beyond the %0d expected", g,
                     basis, frm_data, expect_count[g][basis]);
            report_error(text);
          end else if (frm_user[2:1] !== expect_kind[g][basis][seen] ||
                       frm_data !== expect_value[g][basis][seen]) begin
            $sformat(
                text,
                "block %0d basis %0d beat %0d: kind %0d data %08h, expected kind %0d data %08h", g,
                basis, seen, frm_user[2:1], frm_data, expect_kind[g][basis][seen],
                expect_value[g][basis][seen]);
            report_error(text);
          end

          // Expect TLAST ahead of the next status beat of the basis
          last_expected = seen + 1 >= expect_count[g][basis] ||
              expect_kind[g][basis][seen+1] == 2'd0;
          if (seen < expect_count[g][basis] && frm_last !== last_expected) begin
            $sformat(text, "block %0d basis %0d beat %0d: TLAST %b, expected %b", g, basis, seen,
                     frm_last, last_expected);
            report_error(text);
          end
          if (frm_user[2:1] == 2'd0 && frm_data[28:27] != 2'b00)
            report_error(
                "window cut by the watermark or the deadline, which the model does not predict");
          seen_count[g][basis] = seen + 1;
        end
        #1;
        frm_fire = frm_tvalid_o[g] === 1'b1;
        frm_data = frm_tdata_o[32*g+:32];
        frm_user = frm_tuser_o[3*g+:3];
        frm_last = frm_tlast_o[g];
        if (frm_fire && (^frm_data === 1'bx || ^frm_user === 1'bx || frm_last === 1'bx))
          report_error("frame beat unknown");
      end
    end
  endgenerate

  // Control outputs known in every cycle after the release, no escalation write
  reg [8*160:1] text;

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
  integer block;
  integer side;

  initial begin
    for (block = 0; block < Blocks; block = block + 1) begin
      streaming[block] = 1'b0;
      run_cycle[block] = 0;
      next_line[block] = 0;
      seen_count[block][0] = 0;
      seen_count[block][1] = 0;
    end
    if (!$value$plusargs("run=%s", run_path)) begin
      $display("FAIL kao_gate_run_tb: +run= is needed, the folder of the image and the blocks");
      $finish;
    end
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 200000;

    // Keep CTRL.DEBUG in every RUN and STOP write, because a write without it ends debug mode
    if (!$value$plusargs("debug=%d", debug_mode)) debug_mode = 0;
    mode_bits = (debug_mode != 0) ? 32'h10 : 32'h0;
    $display("run: %0d blocks, CTRL.DEBUG %0d", Blocks, mode_bits[4]);

    // Read the image and every block's case
    $readmemh({run_path, "/image.hex"}, image);
    if (^image[ImageWords-1] === 1'bx) report_error("image file is short");
    for (block = 0; block < Blocks; block = block + 1) read_block(block);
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

    // Check the block count of the build
    apb_read(RegVersion, value);
    $display("run: VERSION %08h", value);
    if (value[31:28] != Blocks) report_error("VERSION gives another block count");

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

    // Start every block with its own stream
    for (block = 0; block < Blocks; block = block + 1) begin
      apb_write(bank(block, BankCtrl), 32'h2 | mode_bits);
      run_cycle[block] = cycle;
      streaming[block] = 1'b1;
      $display("run: block %0d running from cycle %0d", block, cycle);
    end

    // Stop each block after its last beat
    for (block = 0; block < Blocks; block = block + 1) begin
      while (next_line[block] < lines[block] && cycle < run_cycle[block] + max_cycles) begin
        @(negedge clk_i);
      end
      $display("run: block %0d: %0d of %0d stream beats sent by cycle %0d", block,
               next_line[block], lines[block], cycle);
      apb_write(bank(block, BankCtrl), 32'h4 | mode_bits);
    end

    // Wait for every block to drain
    for (block = 0; block < Blocks; block = block + 1) begin
      value = 32'h0;
      while (!value[6] && cycle < run_cycle[block] + max_cycles) begin
        repeat (50) @(negedge clk_i);
        apb_read(bank(block, BankIrqStatus), value);
      end
      $display("run: block %0d: IRQ_STATUS %08h at cycle %0d", block, value, cycle);
      if (!value[6]) report_error("not drained within the cycle limit");
    end

    // Compare the counters of each block with its model
    for (block = 0; block < Blocks; block = block + 1) begin
      apb_read(bank(block, BankWindows), value);
      $display("run: block %0d: CNT_WINDOWS %0d", block, value);
      apb_read(bank(block, BankCorrLegs), value);
      $display("run: block %0d: CNT_CORR_LEGS %0d, model %0d", block, value,
               expect_corr_legs[block]);
      if (value !== expect_corr_legs[block]) report_error("CNT_CORR_LEGS differs from the model");
      apb_read(bank(block, BankCorrWins), value);
      $display("run: block %0d: CNT_CORR_WINS %0d, model %0d", block, value,
               expect_corr_wins[block]);
      if (value !== expect_corr_wins[block]) report_error("CNT_CORR_WINS differs from the model");
    end

    // Every expected beat must have left
    for (block = 0; block < Blocks; block = block + 1) begin
      for (side = 0; side < 2; side = side + 1) begin
        $display("run: block %0d basis %0d: %0d of %0d frame beats", block, side,
                 seen_count[block][side], expect_count[block][side]);
        if (seen_count[block][side] != expect_count[block][side])
          report_error("frame beats missing");
      end
    end
    if (errors == 0) $display("PASS kao_gate_run_tb");
    else $display("FAIL kao_gate_run_tb: %0d errors", errors);
    $finish;
  end

endmodule
