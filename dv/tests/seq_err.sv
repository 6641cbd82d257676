// Sequence errors of every kind

task automatic seq_err_run(tb_inject_e kind, string label);
  kao_tb_case tcase = open_case("bb72_x");
  logic [ApbDataW-1:0] status;
  logic [ApbDataW-1:0] irq_status;
  if (tcase == null) return;
  tb_note($sformatf("sequence error: %s", label));
  u_source.inject_kind = kind;
  u_source.inject_round = 9 + rng.below(8);
  u_source.pace = 200;
  cfg_debug = 0;
  start_case(tcase);

  // Check the error and the halt
  apb_read(RegBlockBase + RegStatus, status);
  apb_read(RegBlockBase + RegIrqStatus, irq_status);
  if (!u_source.injected_done) tb_error({label, ": no beat was corrupted"});
  if (!status[5] || !status[6] || !irq_status[IrqSeqErr]) begin
    tb_error($sformatf(
             "%s: STATUS 0x%08h IRQ_STATUS 0x%08h, expected SEQ_ERR and HALTED",
             label,
             status,
             irq_status
             ));
  end
  if (u_source.halted_stalls != 0) begin
    tb_error($sformatf("%s: TREADY low for %0d cycles while halted", label, u_source.halted_stalls
             ));
  end
  end_case();
  apb_expect(RegBlockBase + RegStatus, 32'h20, 32'h20, {label, ": SEQ_ERR after the drain"});
  u_source.inject_kind = InjectNone;
endtask

task automatic test_seq_err();
  seq_err_run(InjectWrongRound, "wrong round");
  seq_err_run(InjectWrongBasis, "wrong basis");
  seq_err_run(InjectMissingLast, "Z beat without TLAST");
  seq_err_run(InjectLastOnX, "X beat with TLAST");
  seq_err_run(InjectReadoutWrongBasis, "readout in the wrong basis");
  seq_err_run(InjectReadoutNoLast, "readout without TLAST");
  seq_err_run(InjectLastOnReadout, "last flag on the readout beat");
  seq_err_run(InjectLastMismatch, "last flag differs between the X and Z beats");
  seq_err_run(InjectAfterLast, "syndrome beat after a flagged round");
  seq_err_run(InjectAfterReadout, "beat after the readout");
endtask
