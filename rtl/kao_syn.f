+incdir+rtl
+define+KAO_ASAP7
rtl/kao_pkg.sv
rtl/kao_sched_pkg.sv
rtl/kao_ram_1rw.sv
rtl/kao_ram_1r1w.sv
rtl/kao_clk_gate.sv
rtl/kao_reset_sync.sv
rtl/kao_parity.sv
rtl/kao_secded_enc.sv
rtl/kao_secded_dec.sv
rtl/kao_shift.sv
rtl/kao_ingress.sv
rtl/kao_window_patch.sv
rtl/kao_window_store.sv
rtl/kao_window.sv
rtl/kao_sched_steer.sv
rtl/kao_sched_board.sv
rtl/kao_sched_corr.sv
rtl/kao_sched_arb.sv
rtl/kao_sched_ctx.sv
rtl/kao_sched.sv
rtl/kao_post_pkg.sv
rtl/kao_post_fifo.sv
rtl/kao_post_fwd.sv
rtl/kao_post_back.sv
rtl/kao_post.sv
rtl/kao_cnu.sv
rtl/kao_msg.sv
rtl/kao_conv.sv
rtl/kao_adder_tree.sv
rtl/kao_relay_check.sv
rtl/kao_relay_table.sv
rtl/kao_relay_pass.sv
rtl/kao_relay_corr.sv
rtl/kao_relay_weight.sv
rtl/kao_relay.sv
rtl/kao_commit_frames.sv
rtl/kao_commit.sv
rtl/kao_csr_parser.sv
rtl/kao_csr_checker.sv
rtl/kao_csr_loader.sv
rtl/kao_csr_block.sv
rtl/kao_csr.sv
rtl/kao_dma_queue.sv
rtl/kao_dma.sv
rtl/kao_top.sv
