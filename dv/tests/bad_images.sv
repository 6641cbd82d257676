// Rejected images and bus errors during the fetch

task automatic expect_run_refused(string label);
  logic [ApbDataW-1:0] status;
  logic [ApbDataW-1:0] irq_status;
  apb_write(RegBlockBase + RegIrqStatus, '1);
  apb_write(RegBlockBase + RegCtrl, CtrlRun);
  apb_read(RegBlockBase + RegStatus, status);
  apb_read(RegBlockBase + RegIrqStatus, irq_status);
  if (status[1:0] != StateIdle || !irq_status[IrqCmdErr]) begin
    tb_error($sformatf(
             "%s: RUN gives STATUS 0x%08h IRQ_STATUS 0x%08h, expected IDLE and CMD_ERR",
             label,
             status,
             irq_status
             ));
  end
endtask

task automatic test_bad_images();
  string names[$] = '{
      "bad_conflict",
      "bad_size",
      "bad_crc",
      "bad_magic",
      "bad_version",
      "bad_param",
      "bad_cap",
      "bad_beats",
      "bad_column",
      "bad_shift",
      "bad_degree",
      "bad_duplicate",
      "bad_placement",
      "bad_entries",
      "bad_reserved_crc",
      "bad_corr_cap",
      "bad_cap_sum",
      "bad_geometry",
      "bad_partner_x",
      "bad_partner",
      "bad_pairing"
  };
  kao_tb_case good = open_case("bb72_x");
  logic [AxiAddrW-1:0] base;
  if (good == null) return;
  reset_dut();
  load_checked(good.image, random_image_base());

  // Faulty images from the generator
  foreach (names[position]) begin
    kao_tb_case  tcase = open_case(names[position]);
    int unsigned model_index;
    int unsigned model_code;
    if (tcase == null) continue;
    model_code = model.load_image(tcase.image, model_index);
    tb_note($sformatf(
            "%s: generator expects code %0d at word %0d, model finds code %0d at word %0d",
            names[position],
            tcase.info_int(
                "expect_code", -1
            ),
            tcase.info_int(
                "expect_index", -1
            ),
            model_code,
            model_index
            ));
    if (int'(model_code) != tcase.info_int(
            "expect_code", -1
        ) || int'(model_index) != tcase.info_int(
            "expect_index", -1
        )) begin
      tb_error($sformatf("%s: model and generator disagree", names[position]));
    end
    load_checked(tcase.image, random_image_base());
    expect_run_refused(names[position]);
  end

  // Length and alignment
  base = random_image_base();
  load_checked(good.image, base, ImageBytes - 8);
  expect_run_refused("short length");
  load_checked(good.image, base + 4);
  expect_run_refused("unaligned base");

  // Error responses on chosen image words
  base = random_image_base();
  u_mem.read_error[(base>>3)+700] = 2'b10;
  load_checked(good.image, base, ImageBytes, 700);
  expect_run_refused("SLVERR on word 700");
  u_mem.read_error.delete();
  base = random_image_base();
  u_mem.read_error[(base>>3)+3] = 2'b11;
  u_mem.read_error[(base>>3)+900] = 2'b10;
  load_checked(good.image, base, ImageBytes, 3);
  expect_run_refused("DECERR on word 3");
  u_mem.read_error.delete();
  base = random_image_base();
  u_mem.read_error[(base>>3)+ImageWords-1] = 2'b10;
  load_checked(good.image, base, ImageBytes, ImageWords - 1);
  expect_run_refused("SLVERR on the CRC word");
  u_mem.read_error.delete();

  // A good image still loads and runs
  code.parse(good.image);
  load_checked(good.image, random_image_base());
  fw_run();
  end_case();
endtask
