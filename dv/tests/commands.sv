// Registers and commands that meet another operation

// LOAD goes to the global CTRL and is refused there, RUN and STOP to the bank of block 0
task automatic expect_cmd_err(input logic [31:0] command, input bit expected, input string label);
  logic [ApbDataW-1:0] irq_status;
  logic [ApbAddrW-1:0] offset = command[0] ? '0 : RegBlockBase;
  apb_write(offset + RegIrqStatus, 32'(1) << IrqCmdErr);
  apb_write(offset + RegCtrl, command);
  apb_read(offset + RegIrqStatus, irq_status);
  if (irq_status[IrqCmdErr] != expected) begin
    tb_error($sformatf("%s: CMD_ERR %0b, expected %0b", label, irq_status[IrqCmdErr], expected));
  end
endtask

// LOADING shows in the global STATUS only, the other states in the bank of block 0
task automatic expect_state(block_state_e state, string label);
  logic [ApbDataW-1:0] status;
  apb_read(state == StateLoading ? RegStatus : RegBlockBase + RegStatus, status);
  if (status[1:0] != state) begin
    tb_error($sformatf("%s: state %0d, expected %0d", label, status[1:0], state));
  end
endtask

task automatic test_commands();
  kao_tb_case tcase = open_case("short_13");
  logic [ApbDataW-1:0] data;
  logic [ApbDataW-1:0] cfg_status;
  logic [AxiAddrW-1:0] base_a;
  logic [AxiAddrW-1:0] base_b;
  int unsigned polls;
  bit slverr;
  if (tcase == null) return;
  reset_dut();
  code.parse(tcase.image);

  // Register map
  apb_expect(RegId, '1, BlockId, "ID");
  apb_expect(RegVersion, '1, {4'(Blocks), 28'h001_0004}, "VERSION");
  apb_expect(RegClkCtrl, '1, 32'h1, "CLK_CTRL");
  apb_write(RegId, 32'h0, 1);
  apb_expect(RegId, '1, BlockId, "ID after a write");
  apb_write(12'h01C, 32'h0, 1);
  apb_read(12'h01C, data, 1);
  apb_read(counter_reg(Counters), data, 1);
  apb_read(RegIrqTest, data, 1);
  apb_write(RegEscBase, 32'hFFFF_FFFF);
  apb_expect(RegEscBase, '1, 32'hFFFF_FF00, "ESC_RING_BASE low bits");
  apb_write(RegCfgLen, 32'h0);
  apb_access(1'b1, RegCfgLen, 32'h1234_5678, 4'b0101, data, slverr);
  apb_expect(RegCfgLen, '1, 32'h0034_0078, "CFG_LEN with strobes 0101");

  // Interrupt test bits and the level output
  // ESC_DROP is a cause of the block bank and reaches irq_o through the summary bit.
  apb_read(RegBlockBase + RegIrqTest, data, 1);
  apb_write(RegIrqEnable, 32'h1 << IrqBlockLsb);
  apb_write(RegBlockBase + RegIrqEnable, 32'h0);
  apb_write(RegBlockBase + RegIrqTest, 32'h1 << IrqEscDrop);
  apb_expect(RegBlockBase + RegIrqStatus, '1, 32'h1 << IrqEscDrop, "IRQ_TEST");
  apb_expect(RegIrqStatus, 32'h1 << IrqBlockLsb, 32'h0, "summary bit with IRQ_ENABLE clear");
  wait_cycles(2);
  if (irq_o) tb_error("irq_o high with IRQ_ENABLE clear");
  apb_write(RegBlockBase + RegIrqEnable, 32'h1 << IrqEscDrop);
  apb_expect(RegIrqStatus, 32'h1 << IrqBlockLsb, 32'h1 << IrqBlockLsb, "summary bit");
  wait_cycles(2);
  if (!irq_o) tb_error("irq_o low with an enabled bit set");
  apb_write(RegBlockBase + RegIrqStatus, 32'h1 << IrqEscDrop);
  wait_cycles(2);
  if (irq_o) tb_error("irq_o high after the bit was cleared");

  // Commands in IDLE without an image
  expect_cmd_err(CtrlRun, 1, "RUN without an image");
  expect_state(StateIdle, "RUN without an image");
  expect_cmd_err(CtrlStop, 0, "STOP in IDLE");
  expect_state(StateIdle, "STOP in IDLE");

  // Commands during LOADING; CFG_BASE written now applies to the next LOAD
  base_a = random_image_base();
  base_b = base_a + 32'h0010_0000;
  foreach (tcase.image[index]) begin
    u_mem.write_word(base_a + AxiAddrW'(8 * index), tcase.image[index]);
    u_mem.write_word(base_b + AxiAddrW'(8 * index), tcase.image[index]);
  end
  void'(model.load_image(tcase.image, polls));
  u_mem.latency_min = 100;
  u_mem.latency_max = 300;
  u_mem.clear_observations();
  apb_write(RegCfgBase, base_a);
  apb_write(RegCfgLen, ImageBytes);
  apb_write(RegCtrl, CtrlLoad);
  expect_state(StateLoading, "LOAD");
  apb_write(RegCfgBase, base_b);
  expect_cmd_err(CtrlLoad, 1, "LOAD while LOADING");
  expect_cmd_err(CtrlRun, 1, "RUN while LOADING");
  expect_cmd_err(CtrlStop, 0, "STOP while LOADING");
  polls = 0;
  do begin
    wait_cycles(PollCycles);
    apb_read(RegCfgStatus, cfg_status);
    polls++;
  end while (cfg_status[1:0] == 2'b00 && polls < 20000);
  if (cfg_status[1:0] != 2'b01) tb_error($sformatf("LOAD: CFG_STATUS 0x%08h", cfg_status));
  foreach (u_mem.read_words[word]) begin
    if (word < (base_a >> 3) || word >= (base_a >> 3) + ImageWords) begin
      tb_error($sformatf("fetch read 0x%08h outside the image it started with", word << 3));
      break;
    end
  end
  apb_expect(RegCfgBase, '1, base_b, "CFG_BASE written during LOADING");
  u_mem.latency_min = 2;
  u_mem.latency_max = 20;

  // LOAD with the reserved RUN bit of the global CTRL: the LOAD is taken and no block starts
  expect_cmd_err(CtrlLoad | CtrlRun, 0, "LOAD and RUN together");
  expect_state(StateLoading, "LOAD and RUN together");
  expect_state(StateIdle, "RUN bit of the global CTRL");
  polls = 0;
  do begin
    wait_cycles(PollCycles);
    apb_read(RegCfgStatus, cfg_status);
    polls++;
  end while (cfg_status[1:0] == 2'b00 && polls < 20000);
  if (cfg_status[1:0] != 2'b01) tb_error($sformatf("second LOAD: CFG_STATUS 0x%08h", cfg_status));

  // Commands during RUNNING
  fw_run();
  fork
    u_source.play(tcase.lines, 6);
  join_none
  wait_cycles(700);
  expect_cmd_err(CtrlLoad, 1, "LOAD while RUNNING");
  expect_cmd_err(CtrlRun, 1, "RUN while RUNNING");
  expect_state(StateRunning, "commands while RUNNING");
  while (u_source.busy) @(posedge clk_i);
  wait_cycles(200);

  // LOAD with the reserved STOP bit of the global CTRL, then STOP, and STOP again while draining
  expect_cmd_err(CtrlStop | CtrlLoad, 1, "STOP and LOAD together");
  expect_state(StateRunning, "STOP bit of the global CTRL");
  expect_cmd_err(CtrlStop, 0, "STOP while RUNNING");
  sb.stop_command();
  apb_read(RegBlockBase + RegStatus, data);
  if (data[1:0] == StateDraining) begin
    expect_cmd_err(CtrlStop, 0, "STOP while DRAINING");
  end else if (data[1:0] != StateIdle) begin
    tb_error($sformatf("STOP: state %0d", data[1:0]));
  end
  fw_drain();
  wait_cycles(500);
  finish_checks();
endtask
