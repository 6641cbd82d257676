// Top-level testbench

`timescale 1ps / 1ps

module kao_tb_top;

  import kao_pkg::*;
  import kao_model_pkg::*;
  import kao_tb_pkg::*;
  import kao_tb_source_pkg::*;
  import kao_tb_sink_pkg::*;

  localparam int unsigned HalfPeriodPs = 938;
  localparam int unsigned PollCycles = 16;
  localparam int unsigned ApbTimeout = 64;
  localparam logic [31:0] CtrlLoad = 32'h1;
  localparam logic [31:0] CtrlRun = 32'h2;
  localparam logic [31:0] CtrlStop = 32'h4;
  localparam logic [31:0] CtrlDebug = 32'h10;
  localparam logic [31:0] CtrlNostall = 32'h20;
  localparam logic [IrqW-1:0] IrqAll = '1;
  localparam logic [31:0] IrqSummaries = 32'((1 << Blocks) - 1) << IrqBlockLsb;

  // Register of block b's bank at the offset it has in the global map
  function automatic logic [ApbAddrW-1:0] block_reg(int unsigned block,
                                                    logic [ApbAddrW-1:0] offset);
    return ApbAddrW'(RegBlockBase * (block + 1)) + offset;
  endfunction

  // Counter slots sit one word apart from CNT_ROUNDS, in counter_e order, in a block's
  // bank and in the global map
  function automatic logic [ApbAddrW-1:0] counter_reg(int unsigned index, int unsigned block = 0);
    return block_reg(block, ApbAddrW'(RegCounterBase + 4 * index));
  endfunction

  function automatic logic [ApbAddrW-1:0] global_counter_reg(int unsigned index);
    return ApbAddrW'(RegCounterBase + 4 * index);
  endfunction

  // Clock and reset
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  logic test_en_i = 1'b0;

  always #(HalfPeriodPs) clk_i = ~clk_i;

  // APB
  logic psel_i = 1'b0;
  logic penable_i = 1'b0;
  logic pwrite_i = 1'b0;
  logic [ApbAddrW-1:0] paddr_i = '0;
  logic [ApbDataW-1:0] pwdata_i = '0;
  logic [ApbDataW/8-1:0] pstrb_i = '0;
  logic [2:0] pprot_i = '0;
  logic [ApbDataW-1:0] prdata_o;
  logic pready_o;
  logic pslverr_o;

  // Streams of every block
  logic [Blocks-1:0] syn_tvalid;
  logic [Blocks-1:0] syn_tready;
  logic [Blocks-1:0][SynDataW-1:0] syn_tdata;
  logic [Blocks-1:0][SynUserW-1:0] syn_tuser;
  logic [Blocks-1:0] syn_tlast;
  logic [Blocks-1:0] frm_tvalid;
  logic [Blocks-1:0] frm_tready;
  logic [Blocks-1:0][FrmDataW-1:0] frm_tdata;
  logic [Blocks-1:0][FrmUserW-1:0] frm_tuser;
  logic [Blocks-1:0] frm_tlast;

  // Block 0's streams under the port names of the one-block top
  logic syn_tvalid_i;
  logic syn_tready_o;
  logic [SynDataW-1:0] syn_tdata_i;
  logic [SynUserW-1:0] syn_tuser_i;
  logic syn_tlast_i;
  logic frm_tvalid_o;
  logic frm_tready_i;
  logic [FrmDataW-1:0] frm_tdata_o;
  logic [FrmUserW-1:0] frm_tuser_o;
  logic frm_tlast_o;

  assign syn_tvalid_i = syn_tvalid[0];
  assign syn_tready_o = syn_tready[0];
  assign syn_tdata_i = syn_tdata[0];
  assign syn_tuser_i = syn_tuser[0];
  assign syn_tlast_i = syn_tlast[0];
  assign frm_tvalid_o = frm_tvalid[0];
  assign frm_tready_i = frm_tready[0];
  assign frm_tdata_o = frm_tdata[0];
  assign frm_tuser_o = frm_tuser[0];
  assign frm_tlast_o = frm_tlast[0];

  // AXI
  logic [AxiIdW-1:0] m_axi_awid_o;
  logic [AxiAddrW-1:0] m_axi_awaddr_o;
  logic [AxiLenW-1:0] m_axi_awlen_o;
  logic [2:0] m_axi_awsize_o;
  logic [1:0] m_axi_awburst_o;
  logic [3:0] m_axi_awcache_o;
  logic [2:0] m_axi_awprot_o;
  logic m_axi_awvalid_o;
  logic m_axi_awready_i;
  logic [AxiDataW-1:0] m_axi_wdata_o;
  logic [AxiDataW/8-1:0] m_axi_wstrb_o;
  logic m_axi_wlast_o;
  logic m_axi_wvalid_o;
  logic m_axi_wready_i;
  logic [AxiIdW-1:0] m_axi_bid_i;
  logic [1:0] m_axi_bresp_i;
  logic m_axi_bvalid_i;
  logic m_axi_bready_o;
  logic [AxiIdW-1:0] m_axi_arid_o;
  logic [AxiAddrW-1:0] m_axi_araddr_o;
  logic [AxiLenW-1:0] m_axi_arlen_o;
  logic [2:0] m_axi_arsize_o;
  logic [1:0] m_axi_arburst_o;
  logic [3:0] m_axi_arcache_o;
  logic [2:0] m_axi_arprot_o;
  logic m_axi_arvalid_o;
  logic m_axi_arready_i;
  logic [AxiIdW-1:0] m_axi_rid_i;
  logic [AxiDataW-1:0] m_axi_rdata_i;
  logic [1:0] m_axi_rresp_i;
  logic m_axi_rlast_i;
  logic m_axi_rvalid_i;
  logic m_axi_rready_o;
  logic irq_o;

  kao_top u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .test_en_i      (test_en_i),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .syn_tvalid_i   (syn_tvalid),
      .syn_tready_o   (syn_tready),
      .syn_tdata_i    (syn_tdata),
      .syn_tuser_i    (syn_tuser),
      .syn_tlast_i    (syn_tlast),
      .frm_tvalid_o   (frm_tvalid),
      .frm_tready_i   (frm_tready),
      .frm_tdata_o    (frm_tdata),
      .frm_tuser_o    (frm_tuser),
      .frm_tlast_o    (frm_tlast),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .irq_o          (irq_o)
  );

  // Hold the models in reset until the block's first reset, before which its state is random
  bit reset_seen = 1'b0;
  logic model_rst_n;
  always @(negedge rst_ni) reset_seen <= 1'b1;
  assign model_rst_n = rst_ni & reset_seen;

  kao_tb_mem u_mem (
      .clk_i    (clk_i),
      .rst_ni   (model_rst_n),
      .awid_i   (m_axi_awid_o),
      .awaddr_i (m_axi_awaddr_o),
      .awlen_i  (m_axi_awlen_o),
      .awsize_i (m_axi_awsize_o),
      .awburst_i(m_axi_awburst_o),
      .awcache_i(m_axi_awcache_o),
      .awprot_i (m_axi_awprot_o),
      .awvalid_i(m_axi_awvalid_o),
      .awready_o(m_axi_awready_i),
      .wdata_i  (m_axi_wdata_o),
      .wstrb_i  (m_axi_wstrb_o),
      .wlast_i  (m_axi_wlast_o),
      .wvalid_i (m_axi_wvalid_o),
      .wready_o (m_axi_wready_i),
      .bid_o    (m_axi_bid_i),
      .bresp_o  (m_axi_bresp_i),
      .bvalid_o (m_axi_bvalid_i),
      .bready_i (m_axi_bready_o),
      .arid_i   (m_axi_arid_o),
      .araddr_i (m_axi_araddr_o),
      .arlen_i  (m_axi_arlen_o),
      .arsize_i (m_axi_arsize_o),
      .arburst_i(m_axi_arburst_o),
      .arcache_i(m_axi_arcache_o),
      .arprot_i (m_axi_arprot_o),
      .arvalid_i(m_axi_arvalid_o),
      .arready_o(m_axi_arready_i),
      .rid_o    (m_axi_rid_i),
      .rdata_o  (m_axi_rdata_i),
      .rresp_o  (m_axi_rresp_i),
      .rlast_o  (m_axi_rlast_i),
      .rvalid_o (m_axi_rvalid_i),
      .rready_i (m_axi_rready_o)
  );

  // Environment
  // Block 0's objects keep the names of the one-block testbench. The stream drivers of
  // block 0 are made at their declaration, so that a test may wait on them from time 0.
  kao_model model;
  kao_tb_code code;
  kao_tb_source u_source = new(0);
  kao_tb_sink u_sink = new(0);
  kao_model block_model[Blocks];
  kao_tb_source block_source[Blocks];
  kao_tb_sink block_sink[Blocks];
  kao_tb_case block_case[Blocks];
  kao_tb_rng rng;
  int unsigned seed = 1;
  longint unsigned max_cycles = 3_000_000;
  string case_root = "dv/tests/cases";
  string extra_root = "build/test/cases";
  string last_text;

  // Run settings, set by the test before run_case
  bit cfg_debug;
  bit cfg_nostall;
  int unsigned cfg_watermark = WatermarkReset;
  int unsigned cfg_deadline = DeadlineReset;
  int unsigned cfg_ring_size = 16;
  logic [AxiAddrW-1:0] cfg_ring_base = 32'h8000_0000;
  bit cfg_ring_consume = 1;
  bit cfg_level_check;
  int unsigned cfg_max_rounds = 32'hFFFF_FFFF;

  // Run observations
  // The counters array holds block 0's bank with the engine-active and store-error
  // counts of the global map, as one block's registers read in release 1.3.
  logic [CounterW-1:0] counters[Counters];
  logic [CounterW-1:0] block_counters[Blocks][Counters];
  logic [CounterW-1:0] global_counters[Counters];
  longint unsigned run_cycle;
  longint unsigned idle_cycle;
  longint unsigned block_run_cycle[Blocks];
  longint unsigned block_idle_cycle[Blocks];
  bit block_running[Blocks];
  int unsigned block_share_max[Blocks];
  longint unsigned engine_block_cycles[Blocks];
  longint unsigned engine_issue_cycles;
  tb_level_t level_log[$];
  bit ring_consumer_on;
  bit level_checker_on;
  bit apb_busy;
  int unsigned post_reset_edges;
  bit dut_assertions_off;

  // Requests of multi-block tests, served per block so that each body is expanded once
  typedef enum int unsigned {
    BlockOpNone,
    BlockOpStart,
    BlockOpStop,
    BlockOpDrain,
    BlockOpCheck
  } block_op_e;

  block_op_e block_op[Blocks];
  bit block_op_debug[Blocks];
  bit block_op_nostall[Blocks];

  // Ports and drivers of every block
  for (genvar b = 0; b < Blocks; b++) begin : g_port
    kao_tb_block_if u_if (
        .clk_i (clk_i),
        .rst_ni(model_rst_n)
    );

    assign syn_tvalid[b] = u_if.syn_tvalid;
    assign syn_tdata[b] = u_if.syn_tdata;
    assign syn_tuser[b] = u_if.syn_tuser;
    assign syn_tlast[b] = u_if.syn_tlast;
    assign u_if.syn_tready = syn_tready[b];
    assign u_if.frm_tvalid = frm_tvalid[b];
    assign u_if.frm_tdata = frm_tdata[b];
    assign u_if.frm_tuser = frm_tuser[b];
    assign u_if.frm_tlast = frm_tlast[b];
    assign frm_tready[b] = u_if.frm_tready;

    initial begin
      if (b == 0) begin
        block_source[b] = u_source;
        block_sink[b]   = u_sink;
      end else begin
        block_source[b] = new(b);
        block_sink[b]   = new(b);
      end
      block_source[b].vif = u_if;
      block_sink[b].vif = u_if;
      fork
        block_source[b].drive();
        block_sink[b].drive();
      join_none

      // Serve the multi-block requests of this block
      forever begin
        wait (block_op[b] != BlockOpNone);
        block_serve(b);
        block_op[b] = BlockOpNone;
      end
    end
  end

  // Cycle count and watchdog
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      $display("FAIL %s: watchdog, %0d cycles reached", test_name, max_cycles);
      $fatal(1, "watchdog");
    end
  end

  // Issued engine beats, taken from the issue point that the microarchitecture chapter names
  // A gate-level netlist has no u_sched, so KAO_GATE builds without the probe.
`ifndef KAO_GATE
  `define KAO_TB_ISSUED u_dut.u_sched.beat_o
`endif

  // Per-block units of block 0, as the store and path tests reach them
  `define KAO_TB_INGRESS u_dut.g_block[0].u_ingress
  `define KAO_TB_WINDOW u_dut.g_block[0].u_window
  `define KAO_TB_FIFO u_dut.g_block[0].u_ingress.u_fifo

  bit issue_log_on;
  tb_issue_t issued[$];
  int unsigned issue_restarts[Contexts];
  int unsigned issue_iterations[Contexts];
  int unsigned issue_leg0[Contexts];
  longint unsigned issue_pass_cycle[Contexts];
  bit issue_solved[Contexts];

`ifdef KAO_TB_ISSUED
  // Count the issue cycles of each block, which CNT_ENGINE_BLOCK must equal
  always @(posedge clk_i) begin
    if (rst_ni && `KAO_TB_ISSUED.valid) begin
      engine_issue_cycles++;
      engine_block_cycles[ctx_block(`KAO_TB_ISSUED.ctx)]++;
    end
  end

  always @(posedge clk_i) begin
    if (issue_log_on && rst_ni && `KAO_TB_ISSUED.valid) begin
      tb_issue_t event_now;
      event_now.cycle = cycle;
      event_now.ctx = `KAO_TB_ISSUED.ctx;
      event_now.kind = `KAO_TB_ISSUED.kind;
      event_now.beat = `KAO_TB_ISSUED.beat;
      event_now.first = `KAO_TB_ISSUED.first;
      event_now.last = `KAO_TB_ISSUED.last;
      event_now.iter_first = `KAO_TB_ISSUED.iter_first;
      event_now.restart = `KAO_TB_ISSUED.restart;
      issued.push_back(event_now);

      // Keep the tallies that adaptive stimulus waits on
      if (event_now.kind != BeatLayer) issue_pass_cycle[event_now.ctx] = cycle;
      if (event_now.first && event_now.kind == BeatInject) begin
        if (event_now.restart) begin
          issue_restarts[event_now.ctx]++;
        end else begin
          issue_leg0[event_now.ctx]++;
          issue_solved[event_now.ctx] = 0;
        end
      end
      if (event_now.first && event_now.kind == BeatSolve) issue_solved[event_now.ctx] = 1;
      if (event_now.first && event_now.iter_first && event_now.kind == BeatLayer) begin
        issue_iterations[event_now.ctx]++;
      end
    end
  end
`endif

  function automatic void issue_log_start();
`ifndef KAO_TB_ISSUED
    // Stop the test at once, because its checks would see no beat at all
    tb_error({
             "the issued-beat probe u_dut.u_sched.beat_o is not in this build (KAO_GATE), ",
             "and this test needs it"
             });
    $display("FAIL %s: %s", test_name, first_error);
    $fatal(1, "issued-beat probe missing");
`endif
    issued.delete();
    issue_log_on = 1;
    for (int unsigned ctx = 0; ctx < Contexts; ctx++) begin
      issue_restarts[ctx] = 0;
      issue_iterations[ctx] = 0;
      issue_leg0[ctx] = 0;
      issue_pass_cycle[ctx] = 0;
      issue_solved[ctx] = 0;
    end
  endfunction

  // No AXI request while the test expects the manager to be idle
  bit axi_quiet;

  always @(posedge clk_i) begin
    if (axi_quiet && rst_ni && (m_axi_arvalid_o || m_axi_awvalid_o || m_axi_wvalid_o)) begin
      tb_error($sformatf("AXI request while idle: ar %0b aw %0b w %0b", m_axi_arvalid_o,
                         m_axi_awvalid_o, m_axi_wvalid_o));
    end
  end

  // No syndrome beat taken while the test expects the block out of RUNNING
  bit stream_closed;

  always @(posedge clk_i) begin
    if (stream_closed && rst_ni && syn_tready_o) tb_error("TREADY high outside RUNNING");
  end

  // Outputs stay quiet in reset and in the two synchronizer cycles after it
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_reset_edges <= 0;
    end else if (post_reset_edges < 3) begin
      post_reset_edges <= post_reset_edges + 1;
    end
  end

  // Check only from the first reset on, before which the state is random
  always @(posedge clk_i) begin
    if (reset_seen && (!rst_ni || post_reset_edges < 2)) begin
      if (|syn_tready || |frm_tvalid || m_axi_awvalid_o || m_axi_wvalid_o ||
          m_axi_bready_o || m_axi_arvalid_o || m_axi_rready_o || pready_o || irq_o) begin
        tb_error($sformatf(
                 "output active %0s reset release: tready 0x%0h frm_tvalid 0x%0h aw %0b w %0b b %0b ar %0b r %0b pready %0b irq %0b",
                 rst_ni ? "right after" : "during",
                 syn_tready,
                 frm_tvalid,
                 m_axi_awvalid_o,
                 m_axi_wvalid_o,
                 m_axi_bready_o,
                 m_axi_arvalid_o,
                 m_axi_rready_o,
                 pready_o,
                 irq_o
                 ));
      end
    end
  end

  // APB requests, served by one process so the access code is expanded once
  bit apb_request;
  bit apb_request_write;
  logic [ApbAddrW-1:0] apb_request_addr;
  logic [ApbDataW-1:0] apb_request_wdata;
  logic [ApbDataW/8-1:0] apb_request_strb;
  logic [ApbDataW-1:0] apb_response_data;
  bit apb_response_error;

  // Handshakes between processes go through this clocked block, because a
  // process woken by a variable change can see the current clock edge again.
  // The bus is sampled in the preponed region and driven on the falling edge, and only
  // in a cycle that changes it, so that a test may drive it itself while it holds apb_busy.
  clocking apb_cb @(posedge clk_i);
    default input #1step;
    input prdata_o, pready_o, pslverr_o;
  endclocking

  bit apb_drive;
  logic apb_sel_next;
  logic apb_enable_next;
  logic apb_write_next;
  logic [ApbAddrW-1:0] apb_addr_next;
  logic [ApbDataW-1:0] apb_wdata_next;
  logic [ApbDataW/8-1:0] apb_strb_next;
  logic [2:0] apb_prot_next;

  always @(negedge clk_i) begin
    if (apb_drive) begin
      psel_i <= apb_sel_next;
      penable_i <= apb_enable_next;
      pwrite_i <= apb_write_next;
      paddr_i <= apb_addr_next;
      pwdata_i <= apb_wdata_next;
      pstrb_i <= apb_strb_next;
      pprot_i <= apb_prot_next;
      apb_drive = 0;
    end
  end

  typedef enum int unsigned {
    ApbIdle,
    ApbSetup,
    ApbAccess
  } apb_phase_e;

  apb_phase_e  apb_phase = ApbIdle;
  int unsigned apb_waited;

  // Note when a written STOP takes effect, which sets the last rounds still unknown
  function automatic void note_stop(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] data);
    for (int unsigned block = 0; block < Blocks; block++) begin
      if (addr == block_reg(block, RegCtrl) && data[2] && block_sb[block] != null) begin
        block_sb[block].stop_cycle = cycle;
      end
    end
  endfunction

  always @(apb_cb) begin
    case (apb_phase)
      ApbIdle: begin
        if (apb_request) begin
          apb_sel_next = 1'b1;
          apb_enable_next = 1'b0;
          apb_write_next = apb_request_write;
          apb_addr_next = apb_request_addr;
          apb_wdata_next = apb_request_write ? apb_request_wdata : ApbDataW'(rng.next());
          apb_strb_next = apb_request_write ? apb_request_strb : '0;
          apb_prot_next = 3'(rng.next());
          apb_drive = 1;
          apb_phase = ApbSetup;
        end
      end
      ApbSetup: begin
        apb_enable_next = 1'b1;
        apb_drive = 1;
        apb_waited = 0;
        apb_phase  = ApbAccess;
      end
      default: begin
        apb_waited++;
        if (!apb_cb.pready_o && apb_waited == 1) begin
          tb_error($sformatf("APB: PREADY low in the access phase of 0x%03h", apb_request_addr));
        end
        if (apb_cb.pready_o || apb_waited > ApbTimeout) begin
          if (!apb_cb.pready_o) tb_error($sformatf("APB: no PREADY for 0x%03h", apb_request_addr));
          apb_response_data  = apb_cb.prdata_o;
          apb_response_error = apb_cb.pslverr_o;

          if (apb_cb.pready_o && apb_request_write) note_stop(apb_request_addr, apb_request_wdata);
          apb_sel_next = 1'b0;
          apb_enable_next = 1'b0;
          apb_drive = 1;
          apb_request = 0;
          apb_phase   = ApbIdle;
        end
      end
    endcase
  end

  // The producer index of the ring clears at an accepted LOAD, which a test may also write
  // on its own, so follow every LOAD written while no block runs
  always @(apb_cb) begin
    if (psel_i && penable_i && apb_cb.pready_o && pwrite_i && paddr_i == RegCtrl && pwdata_i[0] &&
        !(block_running.or())) begin
      ring_records.delete();
    end
  end

  task automatic apb_access(input bit write, input logic [ApbAddrW-1:0] addr,
                            input logic [ApbDataW-1:0] wdata, input logic [ApbDataW/8-1:0] strb,
                            output logic [ApbDataW-1:0] rdata, output bit slverr);
    while (apb_busy) @(posedge clk_i);
    apb_busy = 1;
    apb_request_write = write;
    apb_request_addr = addr;
    apb_request_wdata = wdata;
    apb_request_strb = strb;
    apb_request = 1;
    wait (!apb_request);
    rdata = apb_response_data;
    slverr = apb_response_error;
    apb_busy = 0;
  endtask

  task automatic apb_write(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data,
                           input bit expect_error = 0);
    logic [ApbDataW-1:0] unused;
    bit slverr;
    apb_access(1'b1, addr, data, '1, unused, slverr);
    if (slverr != expect_error) begin
      tb_error($sformatf("APB write 0x%03h: PSLVERR %0b, expected %0b", addr, slverr, expect_error
               ));
    end
  endtask

  task automatic apb_read(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data,
                          input bit expect_error = 0);
    bit slverr;
    apb_access(1'b0, addr, '0, '0, data, slverr);
    if (slverr != expect_error) begin
      tb_error($sformatf("APB read 0x%03h: PSLVERR %0b, expected %0b", addr, slverr, expect_error));
    end
  endtask

  task automatic apb_expect(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] mask,
                            input logic [ApbDataW-1:0] expected, input string what);
    logic [ApbDataW-1:0] data;
    apb_read(addr, data);
    if ((data & mask) != (expected & mask)) begin
      tb_error($sformatf(
               "%s: register 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h",
               what,
               addr,
               data,
               expected,
               mask
               ));
    end
  endtask

  // Hand the APB pins to the bus driver, which puts them on the bus at the next falling edge
  task automatic apb_pins(input bit sel, input bit enable, input bit write = 1'b0,
                          input logic [ApbAddrW-1:0] addr = '0, input logic [ApbDataW-1:0] data = '0);
    apb_sel_next = sel;
    apb_enable_next = enable;
    apb_write_next = write;
    apb_addr_next = addr;
    apb_wdata_next = data;
    apb_strb_next = write ? '1 : '0;
    apb_prot_next = '0;
    apb_drive = 1;
  endtask

  // Write, then read in the access right after it. The shared APB process idles for a cycle
  // after every access, so this drives the bus itself. It gives the cycle of the edge that
  // ends the write's access phase and of the edge at which the read's setup phase is sampled.
  task automatic apb_write_read(input logic [ApbAddrW-1:0] write_addr,
                                input logic [ApbDataW-1:0] write_data,
                                input logic [ApbAddrW-1:0] read_addr,
                                output logic [ApbDataW-1:0] read_data,
                                output longint unsigned write_end,
                                output longint unsigned read_setup);
    int unsigned waited = 0;
    while (apb_busy) @(posedge clk_i);
    apb_busy = 1;

    // Write
    @(apb_cb);
    apb_pins(1'b1, 1'b0, 1'b1, write_addr, write_data);
    @(apb_cb);
    apb_pins(1'b1, 1'b1, 1'b1, write_addr, write_data);
    @(apb_cb);
    while (!apb_cb.pready_o && waited < ApbTimeout) begin
      @(apb_cb);
      waited++;
    end
    write_end = cycle;
    if (!apb_cb.pready_o || apb_cb.pslverr_o) begin
      tb_error($sformatf("APB write 0x%03h: PREADY %0b PSLVERR %0b", write_addr, apb_cb.pready_o,
                         apb_cb.pslverr_o));
    end
    note_stop(write_addr, write_data);

    // Read, with its setup phase in the next cycle
    apb_pins(1'b1, 1'b0, 1'b0, read_addr);
    @(apb_cb);
    read_setup = cycle;
    if (!psel_i || penable_i || pwrite_i || paddr_i != read_addr) begin
      tb_error($sformatf("APB read 0x%03h: no setup phase in the cycle after the write", read_addr));
    end
    apb_pins(1'b1, 1'b1, 1'b0, read_addr);
    waited = 0;
    @(apb_cb);
    while (!apb_cb.pready_o && waited < ApbTimeout) begin
      @(apb_cb);
      waited++;
    end
    read_data = apb_cb.prdata_o;
    if (!apb_cb.pready_o || apb_cb.pslverr_o) begin
      tb_error($sformatf("APB read 0x%03h: PREADY %0b PSLVERR %0b", read_addr, apb_cb.pready_o,
                         apb_cb.pslverr_o));
    end
    apb_pins(1'b0, 1'b0);
    @(apb_cb);
    apb_busy = 0;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk_i);
  endtask

  // Reset of the block and of the host memory
  task automatic reset_dut(int unsigned low_cycles = 0);
    if (low_cycles == 0) low_cycles = rng.between(3, 24);

    // Assert reset on the falling edge, away from the edge the block samples
    @(negedge clk_i);
    rst_ni <= 1'b0;
    psel_i <= 1'b0;
    penable_i <= 1'b0;
    apb_busy = 0;
    ring_records.delete();
    foreach (block_running[block]) block_running[block] = 0;
    wait_cycles(low_cycles);
    #(rng.between(50, 1500));
    rst_ni = 1'b1;
    tb_note($sformatf("reset released after %0d cycles", low_cycles));
    wait_cycles(3);
  endtask

  // Firmware: fetch and check an image
  task automatic fw_load(input logic [ImageWordW-1:0] words[$], input logic [AxiAddrW-1:0] base,
                         input int unsigned length, output logic [ApbDataW-1:0] cfg_status);
    int unsigned polls = 0;
    foreach (words[index]) u_mem.write_word(base + AxiAddrW'(8 * index), words[index]);
    u_mem.clear_observations();
    apb_write(RegCfgBase, base);
    apb_write(RegCfgLen, length);
    apb_write(RegIrqStatus, '1);
    apb_write(RegCtrl, CtrlLoad);
    do begin
      wait_cycles(PollCycles);
      apb_read(RegCfgStatus, cfg_status);
      polls++;
    end while (cfg_status[1:0] == 2'b00 && polls < 20000);
    tb_note($sformatf(
            "image at 0x%08h: CFG_STATUS 0x%08h, %0d words read in %0d bursts, at most %0d outstanding",
            base,
            cfg_status,
            u_mem.read_beats,
            u_mem.read_bursts,
            u_mem.reads_outstanding_max
            ));
  endtask

  // Firmware: load an image and compare the outcome with the model
  task automatic load_checked_body(
      input logic [ImageWordW-1:0] words[$], input logic [AxiAddrW-1:0] base,
      input int unsigned length = ImageBytes, input int bus_error_index = -1);
    logic [ApbDataW-1:0] cfg_status;
    logic [ApbDataW-1:0] status;
    logic [ApbDataW-1:0] irq_status;
    int unsigned expected_index;
    int unsigned other_index;
    int unsigned expected_code = model.load_image(words, expected_index);

    // Give every block's model the one image
    for (int unsigned block = 1; block < Blocks; block++) begin
      void'(block_model[block].load_image(words, other_index));
    end
    if (length != ImageBytes || base[2:0] != 3'd0) begin
      expected_code  = CfgErrLength;
      expected_index = 0;
    end else if (bus_error_index >= 0 &&
               (expected_code == CfgOk || expected_index > unsigned'(bus_error_index))) begin
      expected_code  = CfgErrBus;
      expected_index = bus_error_index;
    end
    fw_load(words, base, length, cfg_status);
    apb_read(RegStatus, status);
    apb_read(RegIrqStatus, irq_status);
    if (expected_code == CfgOk) begin
      if (cfg_status[1:0] != 2'b01 || !status[2] || !irq_status[IrqCfgDone]) begin
        tb_error($sformatf(
                 "good image: CFG_STATUS 0x%08h STATUS 0x%08h IRQ_STATUS 0x%08h",
                 cfg_status,
                 status,
                 irq_status
                 ));
      end
      if (u_mem.read_words.num() != ImageWords) begin
        tb_error(
            $sformatf(
            "image fetch read %0d distinct words, expected %0d", u_mem.read_words.num(), ImageWords
            ));
      end
      foreach (u_mem.read_words[word]) begin
        if (word < (base >> 3) || word >= (base >> 3) + ImageWords || u_mem.read_words[word] != 1) begin
          tb_error($sformatf(
                   "image fetch read word 0x%08h %0d times", word << 3, u_mem.read_words[word]));
          break;
        end
      end
    end else begin
      if (cfg_status[1:0] != 2'b10 || cfg_status[11:8] != expected_code[3:0] ||
          cfg_status[26:16] != expected_index[10:0] || status[2] || !irq_status[IrqCfgErr]) begin
        tb_error($sformatf(
                 "bad image: CFG_STATUS 0x%08h STATUS 0x%08h IRQ_STATUS 0x%08h, expected code %0d index %0d",
                 cfg_status,
                 status,
                 irq_status,
                 expected_code,
                 expected_index
                 ));
      end
      if (expected_code == CfgErrLength && u_mem.read_bursts != 0) begin
        tb_error($sformatf("LENGTH error, but %0d read bursts were issued", u_mem.read_bursts));
      end
    end
    if (status[1:0] != StateIdle)
      tb_error($sformatf("state %0d after the image check", status[1:0]));
  endtask

  // Firmware: global settings of a run, the ring emptied
  task automatic fw_setup_globals();
    logic [ApbDataW-1:0] producer;
    apb_write(RegEscBase, cfg_ring_base);
    apb_write(RegEscSize, cfg_ring_size);
    apb_read(RegEscProd, producer);
    apb_write(RegEscCons, producer & 32'hFFFF);
    apb_write(RegWatermark, cfg_watermark);
    apb_write(RegDeadline, cfg_deadline);
    apb_write(RegIrqEnable, 32'(GlobalIrqs) | IrqSummaries);
    apb_write(RegIrqStatus, '1);
  endtask

  // Firmware: start one block
  task automatic block_run_body(int unsigned block, bit debug, bit nostall);
    logic [ApbDataW-1:0] status;
    kao_tb_source source = block_source[block];
    int unsigned running = 0;
    apb_write(block_reg(block, RegIrqEnable), 32'(BlockIrqs));
    apb_write(block_reg(block, RegIrqStatus), '1);
    block_sb[block].start_run(debug, cfg_ring_size != 0);
    source.stall_cycles  = 0;
    source.halted_stalls = 0;

    // Count stream stalls from the first cycle in RUNNING, as CNT_BACKPRESSURE does
    source.count_from = '1;
    apb_write(block_reg(block, RegCtrl), CtrlRun | (debug ? CtrlDebug : 0) | (nostall ? CtrlNostall : 0));
    source.count_from = cycle;
    block_run_cycle[block] = cycle;
    engine_block_cycles[block] = 0;
    if (block == 0) run_cycle = cycle;

    // Note the most blocks running together for the deadline share of each
    block_running[block] = 1;
    block_share_max[block] = 0;
    foreach (block_running[other]) running += block_running[other];
    foreach (block_running[other]) begin
      if (block_running[other] && running - 1 > block_share_max[other]) begin
        block_share_max[other] = running - 1;
      end
    end
    apb_read(block_reg(block, RegStatus), status);
    if (status[1:0] != StateRunning) begin
      tb_error($sformatf("block %0d RUN: state %0d, expected RUNNING", block, status[1:0]));
    end
  endtask

  // Firmware: start a run of block 0
  task automatic fw_run_body();
    fw_setup_globals();
    block_run_body(0, cfg_debug, cfg_nostall);
  endtask

  // Firmware: stop the run
  task automatic fw_stop(bit tell_model = 1, int unsigned block = 0);
    bit debug = (block == 0) ? cfg_debug : block_op_debug[block];
    bit nostall = (block == 0) ? cfg_nostall : block_op_nostall[block];
    apb_write(block_reg(block, RegCtrl), CtrlStop | (debug ? CtrlDebug : 0) | (nostall ? CtrlNostall : 0));
    if (tell_model) block_sb[block].stop_command();
  endtask

  // Firmware: wait for a block's drain and read its counters
  task automatic block_drain_body(int unsigned block);
    logic [ApbDataW-1:0] irq_status;
    logic [ApbDataW-1:0] summary;
    logic [ApbDataW-1:0] block_enable;
    logic [ApbDataW-1:0] global_enable;
    int unsigned polls = 0;
    do begin
      wait_cycles(PollCycles);
      apb_read(block_reg(block, RegIrqStatus), irq_status);
      polls++;
    end while (!irq_status[IrqDrained] && polls < 50000);
    block_idle_cycle[block] = cycle;
    if (block == 0) idle_cycle = cycle;
    if (!irq_status[IrqDrained]) tb_error($sformatf("block %0d STOP: no DRAINED interrupt", block));

    // Allow the one registered cycle between IRQ_STATUS and irq_o
    wait_cycles(2);
    // Expect the summary bit and irq_o only where the test left the enables set
    apb_read(block_reg(block, RegIrqEnable), block_enable);
    apb_read(RegIrqEnable, global_enable);
    apb_read(RegIrqStatus, summary);
    if (irq_status[IrqDrained] && block_enable[IrqDrained] && !summary[IrqBlockLsb+block]) begin
      tb_error($sformatf("block %0d DRAINED is set and enabled, but global IRQ_STATUS 0x%08h lacks its bit",
                         block, summary));
    end
    if (block_enable[IrqDrained] && global_enable[IrqBlockLsb+block] && !irq_o) begin
      tb_error($sformatf("block %0d DRAINED is set and enabled, but irq_o is low", block));
    end
    apb_write(block_reg(block, RegIrqStatus), 32'(1) << IrqDrained);
    wait_cycles(4);
    block_running[block] = 0;
    read_counters(block);
  endtask

  task automatic fw_drain_body();
    block_drain_body(0);
  endtask

  // Read a block's STATUS, or the global one for block -1
  task automatic read_status(output logic [ApbDataW-1:0] status, input int block = 0);
    apb_read(block < 0 ? RegStatus : block_reg(block, RegStatus), status);
  endtask

  // Read a block's bank of counters and the global ones
  task automatic read_counters(int unsigned block = 0);
    for (int unsigned index = 0; index < Counters; index++) begin
      if (BlockCounters[index]) apb_read(counter_reg(index, block), block_counters[block][index]);
      if (GlobalCounters[index]) apb_read(global_counter_reg(index), global_counters[index]);
    end
    if (block == 0) begin
      counters = block_counters[0];
      counters[CntEngineActive] = global_counters[CntEngineActive];
      counters[CntEccCorr] = global_counters[CntEccCorr];
      counters[CntEccUncorr] = global_counters[CntEccUncorr];
    end
  endtask

  // Firmware: free every written ring slot now and then
  task automatic ring_consumer();
    logic [ApbDataW-1:0] producer;
    while (ring_consumer_on) begin
      wait_cycles(400);
      if (!ring_consumer_on) break;
      apb_read(RegEscProd, producer);
      apb_write(RegEscCons, producer & 32'hFFFF);
    end
  endtask

  // FIFO level in the middle of every round period, judged by the test once the run is over
  task automatic level_checker();
    longint unsigned seen = 0;
    tb_level_t sample;
    while (level_checker_on) begin
      @(posedge clk_i);
      if (u_source.round_done_cycle == seen || u_source.sent_rounds < 2) continue;
      seen = u_source.round_done_cycle;
      wait_cycles(u_source.pace / 2);
      if (!level_checker_on) break;

      // Keep the cycles on either side of the read, which may wait for another APB access
      sample.round_index = u_source.sent_rounds - 1;
      sample.first_cycle = cycle;
      apb_read(block_reg(0, RegFifoLevel), sample.level);
      sample.last_cycle = cycle;
      sample.ready_cycles = u_sink.ready_cycles;
      level_log.push_back(sample);
    end
  endtask

  // Counters against the status beats and the stream
  task automatic check_block_counters(int unsigned block);
    int unsigned written;
    int unsigned failed;
    logic [ApbDataW-1:0] value;
    logic [CounterW-1:0] values[Counters] = block_counters[block];
    kao_tb_sb board = block_sb[block];
    kao_model predictor = block_model[block];
    longint unsigned run_length = block_idle_cycle[block] - block_run_cycle[block];
    board.check_records(written, failed);
    if (values[CntRounds] != board.accepted_rounds) begin
      tb_error($sformatf(
               "CNT_ROUNDS %0d, %0d rounds accepted", values[CntRounds], board.accepted_rounds));
    end
    if (values[CntWindows] != board.count_windows) begin
      tb_error($sformatf("CNT_WINDOWS %0d, %0d windows left", values[CntWindows], board.count_windows
               ));
    end
    if (values[CntConverged] != board.count_converged) begin
      tb_error(
          $sformatf(
          "CNT_CONVERGED %0d, status beats give %0d", values[CntConverged], board.count_converged));
    end
    if (values[CntUnconverged] != board.count_unconverged) begin
      tb_error($sformatf(
               "CNT_UNCONVERGED %0d, status beats give %0d",
               values[CntUnconverged],
               board.count_unconverged
               ));
    end
    if (values[CntSkipped] != board.count_skipped) begin
      tb_error($sformatf(
               "CNT_SKIPPED %0d, status beats give %0d", values[CntSkipped], board.count_skipped));
    end
    if (values[CntIterations] != board.count_iterations) begin
      tb_error(
          $sformatf(
          "CNT_ITERATIONS %0d, status beats give %0d", values[CntIterations], board.count_iterations
          ));
    end
    if (values[CntLegs] != board.count_legs) begin
      tb_error($sformatf("CNT_LEGS %0d, status beats give %0d", values[CntLegs], board.count_legs));
    end
    if (values[CntWatermarkCuts] != board.count_wm_cuts) begin
      tb_error(
          $sformatf(
          "CNT_WM_CUTS %0d, status beats give %0d", values[CntWatermarkCuts], board.count_wm_cuts));
    end
    if (values[CntDeadlineCuts] != board.count_dl_cuts) begin
      tb_error($sformatf(
               "CNT_DL_CUTS %0d, status beats give %0d", values[CntDeadlineCuts], board.count_dl_cuts
               ));
    end
    if (values[CntBackpressure] != block_source[block].stall_cycles) begin
      tb_error($sformatf(
               "CNT_BACKPRESSURE %0d, the stream waited %0d cycles",
               values[CntBackpressure],
               block_source[block].stall_cycles
               ));
    end
    if (values[CntEscalations] != written) begin
      tb_error(
          $sformatf(
          "CNT_ESCALATIONS %0d, %0d records published", values[CntEscalations], written));
    end
    if (board.count_escalated != values[CntEscDrops] + written + failed) begin
      tb_error($sformatf(
               "%0d windows escalated, but %0d written, %0d failed and %0d dropped",
               board.count_escalated,
               written,
               failed,
               values[CntEscDrops]
               ));
    end
    if (values[CntCorrWins] != board.count_correlated || predictor.corr_wins != board.count_correlated) begin
      tb_error($sformatf(
               "CNT_CORR_WINS %0d, status beats give %0d, the model %0d",
               values[CntCorrWins],
               board.count_correlated,
               predictor.corr_wins
               ));
    end

    // Flagged windows may have started a phase 2 that the model cannot see
    if (values[CntCorrLegs] < predictor.corr_legs ||
        values[CntCorrLegs] > predictor.corr_legs + predictor.adopted_decoded) begin
      tb_error($sformatf(
               "CNT_CORR_LEGS %0d, the model starts %0d phase-2 legs and follows %0d flagged windows",
               values[CntCorrLegs],
               predictor.corr_legs,
               predictor.adopted_decoded
               ));
    end
    if (values[CntForwards] != predictor.forward_count()) begin
      tb_error($sformatf(
               "CNT_FORWARDS %0d, the model forwards %0d residuals",
               values[CntForwards],
               predictor.forward_count()
               ));
    end
    if (longint'(values[CntMaxLatency]) > board.latency_bound()) begin
      tb_error($sformatf(
               "CNT_MAX_LATENCY %0d, but no window took more than %0d cycles to its last frame beat",
               values[CntMaxLatency],
               board.latency_bound()
               ));
    end
    if (values[CntTotal] == 0 || values[CntTotal] > run_length + 2) begin
      tb_error(
          $sformatf(
          "CNT_CYCLES %0d outside the run of %0d cycles", values[CntTotal], run_length
          ));
    end
`ifdef KAO_TB_ISSUED
    if (values[CntEngineActive] != engine_block_cycles[block]) begin
      tb_error($sformatf("CNT_ENGINE_BLOCK %0d, %0d cycles issued a beat of the block",
                         values[CntEngineActive], engine_block_cycles[block]));
    end
`endif
    for (int unsigned basis = 0; basis < Bases; basis++) begin
      if (board.last_round[basis] >= 0) begin
        apb_read(block_reg(block, RegLastRound), value);
        if (value[16*basis+:16] != board.last_round[basis][15:0]) begin
          tb_error(
              $sformatf(
              "LAST_ROUND 0x%08h, basis %0d ended at round %0d", value, basis, board.last_round[basis]
              ));
        end
      end
    end
    tb_note($sformatf(
            "block %0d counters: rounds %0d windows %0d converged %0d unconverged %0d skipped %0d iterations %0d legs %0d",
            block,
            values[CntRounds],
            values[CntWindows],
            values[CntConverged],
            values[CntUnconverged],
            values[CntSkipped],
            values[CntIterations],
            values[CntLegs]
            ));
    tb_note($sformatf(
            "block %0d counters: wm cuts %0d dl cuts %0d backpressure %0d engine %0d cycles %0d sram %0d escalations %0d drops %0d max latency %0d forwards %0d",
            block,
            values[CntWatermarkCuts],
            values[CntDeadlineCuts],
            values[CntBackpressure],
            values[CntEngineActive],
            values[CntTotal],
            values[CntSramAccess],
            values[CntEscalations],
            values[CntEscDrops],
            values[CntMaxLatency],
            values[CntForwards]
            ));
  endtask

  // Escalation ring over every block: slots in order and ESC_PROD
  task automatic check_ring_global();
    int unsigned written;
    int unsigned failed;
    int unsigned ignored;
    check_ring(cfg_ring_base, cfg_ring_size, written, failed, ignored);
    if (cfg_ring_size != 0) begin
      apb_expect(RegEscProd, 32'hFFFF, written % cfg_ring_size, "ESC_PROD");
    end
    tb_note($sformatf("ring: %0d records published, %0d with an error response, %0d ignored",
                      written, failed, ignored));
  endtask

  task automatic check_counters();
    check_block_counters(0);
    check_ring_global();
  endtask

  // Open a case folder
  function automatic kao_tb_case open_case(string name, bit extra = 0);
    kao_tb_case tcase = new({extra ? extra_root : case_root, "/", name});
    if (!tcase.load() || tcase.image.size() != ImageWords) begin
      tb_error($sformatf("case %s cannot be used", name));
      return null;
    end
    return tcase;
  endfunction

  function automatic logic [AxiAddrW-1:0] random_image_base();
    return AxiAddrW'(32'h1000_0000 + (rng.below(32'h10_0000) << 3));
  endfunction

  // Reset, image, RUN and the whole stream
  task automatic start_case_body(kao_tb_case tcase, bit do_reset = 1);
    if (tcase == null) return;
    if (do_reset) reset_dut();
    code.parse(tcase.image);
    load_checked_body(tcase.image, random_image_base(), ImageBytes, -1);
    fw_run_body();
    ring_consumer_on = cfg_ring_consume && cfg_ring_size != 0;
    level_checker_on = cfg_level_check;
    level_log.delete();
    fork
      if (ring_consumer_on) ring_consumer();
      if (level_checker_on) level_checker();
    join_none
    u_source.play(tcase.lines, cfg_max_rounds);
    tb_note(
        $sformatf(
        "stream done: %0d beats sent, %0d rounds accepted", u_source.sent_beats, sb.accepted_rounds
        ));
    wait_cycles(u_source.pace);
    level_checker_on = 0;
  endtask

  // STOP, drain and every end-of-run check
  task automatic end_case_body();
    fw_stop();
    fw_drain_body();
    ring_consumer_on = 0;
    wait_cycles(500);
    finish_checks_body();
  endtask

  // Long firmware sequences, served by one process so each is expanded once
  typedef enum int unsigned {
    OpNone,
    OpLoad,
    OpRun,
    OpDrain,
    OpStartCase,
    OpEndCase,
    OpFinish
  } op_e;

  op_e op_request = OpNone;
  kao_tb_case op_case;
  bit op_reset;
  logic [ImageWordW-1:0] op_words[$];
  logic [AxiAddrW-1:0] op_base;
  int unsigned op_length;
  int op_bus_index;

  initial begin
    forever begin
      wait (op_request != OpNone);
      case (op_request)
        OpLoad: load_checked_body(op_words, op_base, op_length, op_bus_index);
        OpRun: fw_run_body();
        OpDrain: fw_drain_body();
        OpStartCase: start_case_body(op_case, op_reset);
        OpEndCase: end_case_body();
        OpFinish: finish_checks_body();
        default: ;
      endcase
      op_request = OpNone;
    end
  end

  task automatic serve(op_e op);
    op_request = op;
    wait (op_request == OpNone);
  endtask

  task automatic load_checked(
      input logic [ImageWordW-1:0] words[$], input logic [AxiAddrW-1:0] base,
      input int unsigned length = ImageBytes, input int bus_error_index = -1);
    op_words = words;
    op_base = base;
    op_length = length;
    op_bus_index = bus_error_index;
    serve(OpLoad);
  endtask

  task automatic fw_run();
    serve(OpRun);
  endtask

  task automatic fw_drain();
    serve(OpDrain);
  endtask

  task automatic start_case(kao_tb_case tcase, bit do_reset = 1);
    op_case  = tcase;
    op_reset = do_reset;
    serve(OpStartCase);
  endtask

  task automatic end_case();
    serve(OpEndCase);
  endtask

  task automatic finish_checks();
    serve(OpFinish);
  endtask

  task automatic run_case(kao_tb_case tcase);
    if (tcase == null) return;
    start_case(tcase);
    end_case();
  endtask

  task automatic finish_checks_body();
    logic [ApbDataW-1:0] status;
    sb.check_rounds();
    sb.check_corrections();
    sb.check_forwards();
    sb.check_deadline_cuts(cfg_deadline, ShareAllowance * block_share_max[0]);
    check_counters();
    apb_read(block_reg(0, RegStatus), status);
    if (status[1:0] != StateIdle) begin
      tb_error($sformatf("block 0 STATUS 0x%08h after the drain, expected IDLE", status));
    end
    apb_read(RegStatus, status);
    if (status[1:0] != StateIdle || status[8]) begin
      tb_error($sformatf(
               "STATUS 0x%08h after the drain, expected IDLE and no engine activity", status));
    end
    tb_note($sformatf(
            "run done: X %0d windows, Z %0d windows, %0d model mismatches",
            sb.windows[0].size(),
            sb.windows[1].size(),
            sb.mismatches
            ));
  endtask

  `include "kao_tb_blocks.svh"

  // Tests
  `include "smoke_bb72_x.sv"
  `include "decode_cases.sv"
  `include "short_rounds.sv"
  `include "stop_after_4k3.sv"
  `include "backpressure.sv"
  `include "nostall_overflow.sv"
  `include "seq_err.sv"
  `include "bad_images.sv"
  `include "dma_errors.sv"
  `include "reset_mid_traffic.sv"
  `include "long_run.sv"
  `include "commands.sv"
  `include "review_cases.sv"
  `include "engine_rate.sv"
  `include "watermark_leg.sv"
  `include "targets.sv"
  `include "cascade_stream.sv"
  `include "review_forward.sv"
  `include "review_paths.sv"
  `include "cfg_settle.sv"
  `include "debug_mode.sv"
  `include "debug_clear_deadline.sv"
  `include "review_beats.sv"
  `include "two_cuts.sv"
  `include "readout_late.sv"
  `include "debug_share.sv"
  `include "stop_timing.sv"
  `include "store_errors.sv"
  `include "esc_queue.sv"
  `include "correlated.sv"
  `include "corr_timing.sv"
  `include "corr_stores.sv"
  `include "corr_cuts.sv"
  `include "blocks.sv"
  `include "empty_layer_msg.sv"

  task automatic run_test();
    case (test_name)
      "smoke_bb72_x": test_smoke_bb72_x();
      "tb_blocks": test_tb_blocks();
      "bb72_x_op", "bb72_z_op", "bb108_op", "hgp_op":
      test_decode_case_op(test_name.substr(0, test_name.len() - 4));
      "full_size_op": test_full_size(0);
      "full_size", "full_size_rate": test_full_size_rate(test_name == "full_size");
      "mixed_beats_z": test_mixed_beats_z();
      "watermark_leg": test_watermark_leg();
      "round0_before_run": test_round0_before_run();
      "bb72_z", "bb108", "hgp", "mixed_beats", "min1_eq_min2", "saturated", "flip_after_converge",
          "hgp_cascade", "fifo_last_window": begin
        // Leave the last-round flag clear in bb72_z, so the other basis waits for the readout beat
        if (test_name == "bb72_z") u_source.last_mode = LastClear;
        test_decode_case(test_name);
      end
      "all_zero": test_all_zero();
      "last_windows_deadline": test_last_windows_deadline();
      "stop_flush_deadline": test_stop_flush_deadline();
      "round_wrap": test_round_wrap();
      "short_rounds": test_short_rounds();
      "stop_after_4k3": test_stop_after_4k3();
      "backpressure": test_backpressure();
      "nostall_overflow": test_nostall_overflow();
      "seq_err": test_seq_err();
      "bad_images": test_bad_images();
      "dma_errors": test_dma_errors();
      "reset_mid_traffic": test_reset_mid_traffic();
      "long_run": test_long_run();
      "long_run_debug": test_long_run_debug();
      "cascade_stream": test_cascade_stream();
      "commands": test_commands();
      "targets": test_targets();
      "residual_first", "residual_first_op": test_residual_first(test_name == "residual_first");
      "converged_patch", "converged_patch_op": test_converged_patch(test_name == "converged_patch");
      "last_window_late", "last_window_late_op":
      test_last_window_late(test_name == "last_window_late");
      "wm_negative", "wm_negative_op": test_wm_negative(test_name == "wm_negative");
      "restart_cut_fallback": test_restart_cut_fallback();
      "row_mask_forward": test_row_mask_forward();
      "stop_after_last_flag": test_stop_after_last_flag();
      "cfg_settle_late": test_cfg_settle_late();
      "cfg_settle_reload": test_cfg_settle_reload();
      "debug_pair": test_debug_pair();
      "debug_last_deadline": test_debug_last_deadline();
      "debug_back_to_back": test_debug_back_to_back();
      "debug_held_toggle": test_debug_held_toggle();
      "debug_stall": test_debug_stall();
      "debug_clear_deadline": test_debug_clear_deadline();
      "short_rounds_clear": test_short_rounds_clear();
      "mixed_beats_overlap": test_mixed_beats_overlap();
      "flip_in_flight": test_flip_in_flight();
      "two_cuts", "two_cuts_leg": test_two_cuts(test_name == "two_cuts_leg");
      "readout_late": test_readout_late();
      "debug_share": test_debug_share();
      "empty_layer_msg", "empty_layer_msg_cap6", "empty_row_msg": test_empty_layer_msg(test_name);
      "stop_latency_sweep": test_stop_latency_sweep();
      "stop_last_round_read": test_stop_last_round_read();
      "corr_bb72", "corr_bb72_quiet", "corr_bb72_z", "corr_hgp", "corr_hgp_z":
      test_correlated(test_name, 1);
      "corr_bb72_op": test_correlated("corr_bb72", 0);
      "corr_deadline", "corr_watermark": test_correlated_cuts(test_name == "corr_watermark");
      "corr_late_readout": test_corr_late_readout();
      "corr_copy_cut": test_corr_copy_cut();
      "corr_wait_deadline", "corr_wait_watermark":
      test_corr_wait_cut(test_name == "corr_wait_watermark");
      "corr_phase2_deadline", "corr_phase2_watermark":
      test_corr_phase2_cut(test_name == "corr_phase2_watermark");
      "corr_deadline_share": test_corr_deadline_share();
      "corr_stop_copy_wait", "corr_stop_partner_wait":
      test_corr_stop_wait(test_name == "corr_stop_partner_wait");
      "corr_reset_copy": test_corr_reset_copy();
      "corr_load_mode": test_corr_load_mode();
      "corr_full_rate": test_corr_full_rate();
      "corr_zero_token_cut": test_corr_zero_token_cut();
      "corr_lower", "corr_kept", "corr_rescue", "corr_cap", "corr_skip_zero_partner",
          "corr_skip_no_paired", "corr_skip_readout", "corr_skip_unequal", "corr_skip_round0":
      test_corr_outcome(test_name);
      "corr_long_bb72", "corr_long_hgp": test_corr_long(test_name, 0);
      "corr_long_bb72_debug", "corr_long_hgp_debug": test_corr_long(test_name, 1);
`ifndef KAO_GATE
      "ecc_fifo", "ecc_check_bit", "ecc_fifo_twice", "ecc_prior", "ecc_strength", "ecc_obs",
          "ecc_solution", "store_err_best", "store_err_post", "store_err_msg", "store_err_fifo",
          "store_err_fifo_data", "store_err_obs", "store_err_obs_ring_off", "store_err_last",
          "store_err_prior", "store_err_strength", "store_err_line_post", "store_err_line_msg",
          "store_err_msg_abandoned":
      test_store_error(test_name);
      "corr_err_phase1", "corr_err_copy", "corr_ecc_cond", "corr_err_cond", "corr_ecc_prior",
          "corr_err_prior":
      test_corr_store(test_name);
      "corr_cut_no_phase2", "corr_wmark_no_phase2":
      test_corr_cut_no_phase2(test_name == "corr_wmark_no_phase2");
      "esc_queue_ecc", "esc_queue_uncorr": test_esc_queue_ecc(test_name == "esc_queue_uncorr");
      "esc_queue_fill": test_esc_queue_fill();
`endif
      default: begin
        bit known;
        run_blocks_test(test_name, known);
        if (!known) tb_error($sformatf("unknown test %s", test_name));
      end
    endcase
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("cases=%s", case_root));
    void'($value$plusargs("extra_cases=%s", extra_root));
    if ($value$plusargs("syn_last=%s", last_text)) begin
      case (last_text)
        "readout": u_source.last_mode = LastAtReadout;
        "clear": u_source.last_mode = LastClear;
        "end": u_source.last_mode = LastAtEnd;
        default: tb_error($sformatf("+syn_last=%s: expected readout, clear or end", last_text));
      endcase
    end
    rng = new(seed, 1);
    u_source.seed = seed;
    u_mem.reseed(seed);
    u_sink.reseed(seed);

    // Wait for the drivers of the other blocks, made at time 0, and seed them
    #0;
    for (int unsigned block = 1; block < Blocks; block++) begin
      wait (block_source[block] != null && block_sink[block] != null);
      block_source[block].seed = seed + 7919 * block;
      block_sink[block].reseed(seed + 7919 * block);
    end
    model = new();
    code = new();
    sb = new(model, code);
    block_model[0] = model;
    block_sb[0] = sb;
    for (int unsigned block = 1; block < Blocks; block++) begin
      block_model[block] = new();
      block_sb[block] = new(block_model[block], code, block);
    end
    tb_note($sformatf("test %s, seed %0d, watchdog %0d cycles", test_name, seed, max_cycles));

    // Diagnostic runs of the testbench past a failing block assertion never pass
    if ($test$plusargs("dut_assertions_off")) begin
      dut_assertions_off = 1;
      $assertoff(0, u_dut);
      tb_note("block assertions off, diagnostic run");
    end

    // Start from random state with reset high for three edges, so that the synchronized
    // reset rises and its fall is an edge that reaches every flop asynchronously, the
    // gated engine domain included. Block assertions wait for that fall.
    if (!dut_assertions_off) $assertoff(0, u_dut);
    repeat (3) @(posedge clk_i);
    #(HalfPeriodPs / 2);
    rst_ni = 1'b0;
    #1;
    if (!dut_assertions_off) $asserton(0, u_dut);
    run_test();
    if (dut_assertions_off) begin
      $display("DIAGNOSTIC %s: %0d errors, first: %s", test_name, errors, first_error);
      $fatal(1, "diagnostic run");
    end else if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %s", test_name, first_error);
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
