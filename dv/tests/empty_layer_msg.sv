// Layers without an unmasked edge

// Run a case whose X window 0 has such layers, whose message words the next iteration reads
task automatic test_empty_layer_msg(string name);
  kao_tb_case tcase = open_case(name);
  logic [ApbDataW-1:0] value;
  logic [31:0] status;
  int unsigned legs;
  int unsigned iterations;
  if (tcase == null) return;
  legs = 32'(tcase.image[1][7:4]);
  iterations = leg_cap_sum(tcase, legs);
  tb_note($sformatf("%s: leg limit %0d, %0d iterations in all legs, right after reset", name, legs,
                    iterations));
  cfg_debug = 1;
  run_case(tcase);

  // Check that the image was accepted
  apb_read(RegCfgStatus, value);
  if (value[1:0] != 2'b01) tb_error($sformatf("CFG_STATUS 0x%08h, expected CFG_DONE", value));

  // Check the windows of both bases against the case
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    if (sb.windows[basis].size() != sb.expected_windows(basis)) begin
      tb_error($sformatf("basis %0d: %0d windows left the block, expected %0d", basis,
                         sb.windows[basis].size(), sb.expected_windows(basis)));
    end
  end
  if (sb.windows[0].size() == 0) return;
  status = sb.windows[0][0].beats[0];
  tb_note($sformatf("X window 0: status 0x%08h, %0d iterations, %0d legs", status,
                    status_iterations(status), status_legs(status)));
  if (status[29] || status[25] || status_legs(status) != legs ||
      status_iterations(status) != iterations) begin
    tb_error($sformatf("X window 0: status 0x%08h, expected %0d legs and %0d iterations", status,
                       legs, iterations));
  end
  for (int unsigned k = 0; k < sb.windows[1].size(); k++) begin
    if (!sb.windows[1][k].beats[0][29]) tb_error($sformatf("Z window %0d was decoded", k));
  end

  // Expect no store error anywhere
  if (sb.count_store_err != 0) tb_error($sformatf("%0d windows flagged STORE_ERR", sb.count_store_err));
  if (counters[CntEccCorr] != 0 || counters[CntEccUncorr] != 0) begin
    tb_error($sformatf("CNT_ECC_CORR %0d CNT_ECC_UNCORR %0d, expected 0 and 0",
                       counters[CntEccCorr], counters[CntEccUncorr]));
  end
  apb_read(RegEccLog, value);
  if (value != '0) tb_error($sformatf("ECC_LOG 0x%08h, expected 0", value));
  apb_read(RegIrqStatus, value);
  if (value[IrqStoreErr] || value[IrqEccCorr]) begin
    tb_error($sformatf("IRQ_STATUS 0x%08h: STORE_ERR %0b ECC_CORR %0b, expected both clear", value,
                       value[IrqStoreErr], value[IrqEccCorr]));
  end
  tb_note($sformatf("%s: %0d X and %0d Z windows checked, %0d errors", name, sb.windows[0].size(),
                    sb.windows[1].size(), errors));
endtask
