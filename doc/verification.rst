Verification
============

The block is verified against one bit-exact transaction-level reference model written in SystemVerilog classes from the decoding and interface chapters without reference to the RTL. The testbench runs under Verilator with every assertion enabled. Expected values come from the model, from NumPy tools that build the codes, images and stimulus, or from checks that need no model (the round-order invariant, and the syndrome invariant apart from the forwarded residual).

Environment
-----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Component
     - Function
   * - Control system
     - Sends measurement rounds from a case file at 533-cycle pacing with random jitter and pauses, sets the last-round flag on both beats of the round before the readout beat, ends with the readout beat or a STOP, and injects sequence errors on request. ``+syn_last=clear`` leaves the flag clear, and ``+syn_last=end`` also sets it on the last round of a stream that ends with STOP
   * - Host memory
     - AXI4 subordinate with random latency and random ready on every channel, SLVERR or DECERR on chosen read beats and write responses, and AXI rule checks
   * - Firmware
     - APB tasks for image load, ring, watermark and deadline set-up, RUN, STOP and drain, and counter reads
   * - Frame consumer
     - Random TREADY, windows collected per basis
   * - Scoreboard
     - Compares every window with the model, checks the invariants below, and runs the end-of-run checks below. A test that changes CTRL.DEBUG during a run tells the scoreboard the mode of each window it affects, and the correction checks then skip the rounds of windows sent without corrections
   * - Watchdog
     - Ends every test with a failure after its cycle limit

Every event that a test times (an accepted syndrome beat, a frame beat at the ports or an escalation record) is stamped with the testbench's cycle counter, which changes only at the rising clock edge by a nonblocking assignment. A stamp must never be copied from one clocked process into another, because Verilator is free to run the clocked processes of the testbench in any order, and the coverage build orders them differently from the plain build.

The three invariants of the block are checked as follows:

* Each round enters and leaves exactly once, in order, per basis. The scoreboard checks that the round tags of each basis run from 0 to ``L`` without gap or repeat.
* The correction of every converged window reproduces the syndrome it decoded. In debug mode the scoreboard recomputes the syndrome from the correction beats and the code. The residual forwarded into the first round of the window is taken from the model.
* A window buffer is never written while it decodes. Assertions in kao_window_store check it, and so does the k-induction proof of kao_window in ``formal/kao_window.sby`` (at 2 lanes).

At the end of every run the scoreboard also checks the following:

* The counters against the status beats, the stream and the escalation records. CNT_ENGINE and CNT_SRAM have no reference and are only reported. CNT_FORWARDS must equal the number of residuals that the model forwards, and CNT_MAX_LATENCY must not exceed the largest latency of any window to its last frame beat by more than 2 cycles. LAST_ROUND must hold the last round of each basis.
* Every window with the deadline flag must end no more than 2 cycles before its deadline, as given in the decoding chapter. The check takes the earliest reference that the block can use, the final number of later windows and the record allowance of the mode in which the window ahead ended, so it is a lower bound only. Tests that change DEADLINE during a run are checked against the lower of the two values.
* In debug mode, every unconverged window that is not the last of its basis must forward the residual that its correction beats, its detectors and the code give. The scoreboard compares it with the residual that the model adds to the next window. The detectors of the window's own first round are taken from the model, because they hold the patch and forward of the window before it.

The NumPy tools in ``dv/py`` build bivariate-bicycle codes ([[72,12,6]] and [[108,8,10]]) and a hypergraph-product code from cyclic shifts, the space-time phenomenological detector error model, a full-size synthetic quasi-cyclic model (Z = 64, 2 rows of 24 entries per round), images with their CRC and deliberately faulty images, and the stimulus from fixed seeds. ``dv/py/gen_cases.py`` regenerates every case in ``dv/tests/cases``.

Test plan
---------

``make test`` runs every test below with a fixed named seed. Unit tests cover the shifter, the RAM wrappers (behavioral and macro models), kao_cnu (against an independent model), kao_msg (behavioral and macro models, against a word model), kao_ingress, kao_window, kao_csr, kao_dma, kao_commit, kao_conv, kao_post, kao_sched and kao_relay. The unit test ``model_check`` compares the reference model with a second decoder in NumPy (see Results).

The kao_csr test also shows the settle hold of CFG_DONE. It holds ``tables_settled`` low and forces the parser's lane fill flag busy from LOAD into the settle phase, releases each at fixed and random settle cycles, and raises a table update in the settle phase. The settle phase starts in the cycle after the verdict of the last image word. The loader must finish in the cycle after the first settle cycle in which the steering is settled and no lane fill runs, never earlier, and CFG_DONE, CFG_VALID and IRQ_STATUS.CFG_DONE must rise one cycle later. With no hold the settle phase must last one cycle. After an update in the settle phase the finish must come 34 to 50 cycles later, because the steering needs two whole walks and at most 49 cycles. A rejected image must be reported while both holds are still on.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Purpose
   * - ``smoke_bb72_x``
     - [[72,12,6]] code, memory basis X, many windows on both bases, readout round
   * - ``bb72_z``, ``bb108``, ``hgp``
     - Memory basis Z, the [[108,8,10]] code and a hypergraph-product code. ``bb72_z`` leaves the last-round flag clear, so X learns its last round from the readout beat
   * - ``full_size``
     - Synthetic Z = 64 image with 3-beat layers in debug mode at 533-cycle pacing. Asserts the two figures of ``full_size_rate`` from the same issue log and counters, 96 cycles between iteration starts in steady state and at most 106 engine-active cycles per iteration over both windows
   * - ``bb72_x_op``, ``bb72_z_op``, ``bb108_op``, ``hgp_op``, ``full_size_op``
     - The code cases above in the operating mode (CTRL.DEBUG clear, round beats only), checked against the model
   * - ``full_size_rate``
     - ``full_size`` at 533-cycle pacing in the operating mode. Iteration starts of a context at the issue point must be 96 cycles apart while both contexts run full 16-layer iterations, and CNT_ENGINE per iteration over both windows (from CNT_ITERATIONS) must be at most 106
   * - ``mixed_beats``
     - Rows of 4 and 2 beats with restart legs, so passes and layers of both contexts interleave
   * - ``mixed_beats_z``
     - The bases of ``mixed_beats`` swapped, so X has 1-beat layers and Z has 4-beat and 2-beat layers, with windows in which a later leg finds a strictly lighter solution that changes a committed round. The deadline is set to its largest value so that every window runs to its natural end
   * - ``watermark_leg``
     - ``full_size`` with FIFO_WMARK at 4 and no deadline. The stream holds the round that would lift the FIFO level above the watermark until a restart leg runs (in X, and in Z after a solution), then sends it. The leg must issue no iteration and no leg after the crossing, and the window must commit with the watermark flag as the model predicts
   * - ``short_rounds``
     - Experiments of 1 to 13 rounds with each memory basis
   * - ``all_zero``
     - Windows skipped as all-zero
   * - ``stop_after_4k3``
     - STOP right after a round ``4k + 3``, no readout
   * - ``min1_eq_min2``, ``saturated``
     - Check-node ties and saturated posteriors at the top level
   * - ``backpressure``
     - Frame consumer ready 20 % of cycles
   * - ``backpressure_1004``
     - ``backpressure`` with testbench seed 1004 on a ``bb72_120`` stream made with generator seed 1004, every X and Z window compared with the model to the end of the run. At the former DEADLINE reset of 3,500, X window 4 converges in leg 0 and both cuts keep its restart leg from starting, so its status beat (``0x1a202004``) carries both cut flags. At the reset of 3,420 no window of this stream carries both
   * - ``nostall_overflow``
     - No-stall mode with a full FIFO
   * - ``seq_err``
     - Ten runs, each with one injected sequence error: a wrong round, a wrong basis, a Z beat without TLAST, an X beat with TLAST, a readout beat in the wrong basis or without TLAST, the last-round flag on the readout beat, the flag set on only one beat of a round, a syndrome beat after a flagged round, and a beat after the readout. Each must set SEQ_ERR and HALTED and keep TREADY high while halted
   * - ``bad_images``
     - Each image error code, a read error response during the fetch, RUN refused afterwards
   * - ``dma_errors``
     - Write error responses, a full ring, long host latency, records compared with the model
   * - ``reset_mid_traffic``
     - Reset during an image fetch with read bursts in flight, and during decoding with an escalation write in flight, a frame beat waiting and a syndrome beat offered. Both resets fall inside the access phase of an APB write, which must have no effect. After each release an APB write whose access phase ends on the fourth edge must take effect, the registers must read their reset values and no AXI request or stream activity may follow. A normal run follows
   * - ``round0_before_run``
     - Round 0 offered from the first edge after a reset release. TREADY must stay low through the image load, and the beat, taken after RUN, must open a normal run as round 0
   * - ``long_run``
     - Several hundred rounds at low noise and no backpressure. FIFO_LEVEL is read in the middle of every round period and must lie within the bounds given below
   * - ``long_run_debug``
     - The case of ``long_run`` in debug mode, with 24 correction beats per round beat checked at the build's lane count. ``make gate`` can run it on a reduced-lane build
   * - ``commands``
     - The register map (reset values, the PSLVERR cases with 0x0CC as the first address past CNT_ECC_UNCORR, write strobes), IRQ_TEST and ``irq_o``, and LOAD, RUN and STOP in each state and together in one write
   * - ``flip_after_converge``
     - A window in which the model flips a hard decision in the iteration after convergence
   * - ``hgp_cascade``
     - A window that fails in the hypergraph-product code, so the windows after it decode its boundary patch and residual forward
   * - ``stop_flush_deadline``
     - Rounds 0 to 9, STOP 20 rounds later. Windows 1 and 2 must not be cut by their deadline after one iteration
   * - ``last_windows_deadline``
     - Readout round ``4K + 3`` with hard last windows. Every window must commit within 4,264 cycles of its last round
   * - ``fifo_last_window``
     - ``L = 11`` with a slow window 0, so rounds 8 to 11 must wait in the FIFO for window 2
   * - ``round_wrap``
     - 65,600 all-zero rounds at fast pacing, so round numbers wrap
   * - ``residual_first``, ``residual_first_op``
     - [[72,12,6]] with faults placed by hand and a leg-0 cap of 1. DEADLINE is held at 0 until window 0 of both bases has committed and is then raised to 65,535, so window 0 ends unconverged after one iteration. Window 0 must carry the deadline flag and an escalation record that matches the model, and window 1 must converge. In debug mode the test forms the forward of window 0 from its correction beats and requires the model's round-0 syndrome of window 1 and the correction of window 1 to agree with it. The forward must be nonzero in at least one basis
   * - ``converged_patch``, ``converged_patch_op``
     - A converged window 0 whose correction patches round 4. DEADLINE is 65,535 until window 0 of both bases has committed and 0 afterwards, so window 1 ends unconverged and is escalated. In debug mode the round-0 syndrome in the escalation record of window 1 must equal the detectors of round 4 XOR the patch from the correction beats, with no forward
   * - ``last_window_late``, ``last_window_late_op``
     - Readout round 16, hard windows 2 and 3 in both bases, a one-round last window in the memory basis, and 4,000 cycles between the last syndrome round and the readout beat. Both beats of round 15, and no other beat, must carry the last flag. Every window's TLAST must come within 4,264 cycles of the arrival of its last round, measured at the ports, and the largest of these must lie at most 32 cycles above CNT_MAX_LATENCY (234 in debug mode, because the window's record of up to 101 beats can leave behind one of the other basis)
   * - ``wm_negative``, ``wm_negative_op``
     - Full size with priors near 12, strength set 0 at -4 and a leg-0 cap of 1, FIFO_WMARK 0. The stream holds round ``4k + 8`` until leg 1 of window ``k`` issues its first iteration, once per context. The window must end unconverged with the watermark flag after two iterations and two legs, match the model, and in debug mode commit fault bits on at most 5 % of its column lanes, where the injection of the cut leg sets a quarter or more
   * - ``restart_cut_fallback``
     - The ``wm_negative`` case at the reset watermark. DEADLINE is written to 0 when a restart injection pass that keeps the fallback issues, once in each context, and back to 65,535 once the window has left. The leg must run no iteration (the window's iteration count equals the caps of its earlier legs) and the window must carry the deadline flag. After its full injection pass the issued beats must show no layer and no capture pass, and the committed fallback must match the model
   * - ``row_mask_forward``
     - ``mixed_beats``, whose memory basis X has a 4-beat row cleared by the first-round row mask, with DEADLINE held at 0 until window 0 of both bases has committed. Window 0 must end unconverged, with that row zero in round 0 of its escalation record and raw bits in it on the stream. The forward formed from its correction beats leaves out the cleared row's round-0 layer, which would change a detector in this case, and it must equal the round-0 syndrome of window 1 in the model and in its escalation record
   * - ``stop_after_last_flag``
     - ``short_13`` and ``short_z_10`` with the last-round flag on the last syndrome round, a pause of 6,000 cycles and STOP in place of the readout beat. Before STOP the block must be RUNNING, LAST_ROUND must hold the last round of the other basis, and every window of that basis must have left. The windows of the memory basis that need the last round must leave after STOP
   * - ``cascade_stream``
     - A generated 2,500-round [[72,12,6]] stream at p = 0.3 % in memory basis X, in the operating mode. Besides the model check, no basis may have more than 3 unconverged windows in a row
   * - ``cfg_settle_late``, ``cfg_settle_reload``
     - Images whose base tables fill the top positions of every beat, with a 4-beat row 1 in Z, so the last table write is word 647. The host memory holds that word for 400 cycles and then serves one beat per cycle. ``cfg_settle_late`` polls CFG_STATUS back to back after a reset and writes RUN in the next access. ``cfg_settle_reload`` then loads ``late_geometry`` (Z of 5 x 7 in place of 8 x 8) without a reset, with RUN written every third cycle until the block enters RUNNING, and loads ``late_tables`` again. RUNNING must not start before the CRC word is taken, and every frame beat must match the model
   * - ``debug_pair``
     - The [[72,12,6]] image of ``all_zero`` with its X section copied over Z, and a stream with the same measurement words in both bases and single faults on the columns of the code's entries from round 8 on. Window 0 is skipped in both bases, so every later window holding 8 rounds decodes alike in both and the two commit within a few cycles. The status beats of the two bases must be equal, the last beats issued for a window in the two contexts at most 16 cycles apart (issue probe), and their TLAST beats at most two debug windows apart. The case runs once in debug mode and once with DEBUG toggled before the last round of each window is sent, every beat compared with the model in the mode of its window
   * - ``debug_last_deadline``
     - ``last_window_late`` in debug mode with the last-round flag clear and the readout round at the normal pace. Both last windows of the other basis must carry the deadline flag, and CNT_MAX_LATENCY and the TLAST latency of every window at the ports must be at most 4,264 cycles
   * - ``debug_back_to_back``
     - Three debug runs of ``bb72_x`` without a reset, the consumer ready in 30 % of cycles. After STOP only DRAINED drives ``irq_o``, and RUN is written back to back until TREADY rises. No frame beat may follow ``irq_o``, no window may be open when RUN is taken, RUN must be taken within 8 cycles of ``irq_o``, and the rounds, beats and TLAST of each run are checked against the model. The counters are checked after the last run only, because the RUN clears them
   * - ``debug_held_toggle``
     - ``bb72_x`` sent window by window with the consumer held while two windows end, which the issue probe shows as 1,000 cycles without an issued beat after their last round. The first ends in debug mode and fills its basis's record, so CNT_WINDOWS must count it and not the second, which waits at commit. DEBUG is then written and the consumer released. Windows 1 and 2 end with DEBUG set and are followed by a clear, and windows 3 and 4 end with DEBUG set and clear and are followed by a set. Every window must leave in the mode it had when it ended
   * - ``debug_stall``
     - ``bb72_x`` in debug mode with the consumer held for 8,528 cycles (four windows) once window 1 of both bases has left. During the hold CNT_WINDOWS, read every 256 cycles, may lead the windows that have left by at most 3 (a record per basis and the tail of one window in the output FIFO), and its lead must reach 2. Every beat is compared with the model. A window clear of the hold must leave within 4,264 cycles of its last round, and a window behind it within 4,264 cycles of the later of its last round and the end of the hold
   * - ``debug_clear_deadline``
     - The full-size case ``debug_clear_deadline`` (readout round 16, dense faults in rounds 12 to 16), sent in debug mode without the last-round flag at the reset DEADLINE, which must read 3,420. The readout beat is taken exactly 533 cycles after round 15, so windows 2 and 3 of both bases run until their deadlines and the last window of Z sends a four-round record. DEBUG is written only after the readout beat, when Z window 1 has ended in debug mode, so the deadline of Z window 2 is 2,234 cycles after the readout beat and that of Z window 3 is 3,420 cycles after it. The case runs 11 times: with DEBUG set throughout, with DEBUG cleared halfway between these two deadlines, 8 times with DEBUG cleared halfway to the deadline of Z window 2 and set again at points 12 cycles apart from 92 to 8 cycles before it, and with DEBUG cleared behind a consumer held from before the window ahead commits until after the last windows have ended. Both last windows of Z must carry the deadline flag, Z window 2 must still decode when DEBUG is set again, and every beat must match the model in the mode of its window. No window cut at its deadline may issue its last beat more than 32 cycles before that deadline, with the record allowance of the mode in which the window before it ended. With TREADY high, the TLAST latency of every window at the ports and CNT_MAX_LATENCY must be at most 4,264 cycles. While the consumer is held, CNT_WINDOWS must show the last window of each basis waiting at commit
   * - ``short_rounds_clear``
     - The experiments of ``short_rounds`` with the last-round flag clear, so the other basis learns ``L`` from the readout beat. From the issue probe, no window of fewer than 8 rounds may issue its leg-0 injection before ``L`` is known, and at least one window of 8 rounds that ends at ``L`` must have started before the readout beat
   * - ``mixed_beats_overlap``
     - ``mixed_beats`` with the issue probe. At least one shorter layer must issue in the cycle after the last beat of a 4-beat layer, and at least one restart injection beat right after a layer beat of the other context, whose next beat continues the same iteration
   * - ``flip_in_flight``
     - ``flip_after_converge`` with the issue probe. Before the solution pass of the window and leg that the case names, the context must have issued part of the iteration after convergence, whose posterior writes the block must drop
   * - ``ecc_fifo``, ``ecc_check_bit``
     - ``bb72_x`` in the operating mode with one bit flipped in the detector FIFO word of X round 1 (a data bit) or X round 2 (a check bit), right after the word is written. Rounds 0 to 3 are loaded once, so CNT_ECC_CORR must be 1. Every beat must match the model's run without the flip, CNT_ECC_UNCORR must stay 0, and the error log must hold the corrected error until it is cleared
   * - ``ecc_fifo_twice``
     - ``bb72_x`` in the operating mode with data bit 3 (row 0, lane 3, a detector that X decodes) flipped in the FIFO word of X round 9 right after the write. Windows 1 and 2 both load the round. A corrected word is not written back and counts again at every read (see Store errors in the interface chapter), so CNT_ECC_CORR must be 2, CNT_ECC_UNCORR 0, and every beat must match the model's run without the flip
   * - ``ecc_prior``
     - ``bb72_x`` in the operating mode with one prior bit flipped in the X prior word of a used column (one with a base entry) from the second beat of the leg-0 injection pass of X window 2 until the commit read of that window starts. Every pass of the window reads the word once, so CNT_ECC_CORR must equal the number of passes, which must be one injection pass per leg and one solution pass per solution of the model's run. The bit is chosen when the injection order is known. Columns are tried from the end of the order down to its third column, and the first column, lane and bit for which the model, decoding the window with the flipped prior, gives a different beat of that window are taken. The beats must match the model's run without the flip
   * - ``ecc_strength``
     - The same for the sign bit of lane 0 in the Z strength word of a used column, in the set of the second restart injection pass of Z, read once by that pass
   * - ``ecc_obs``
     - ``bb72_x`` in the operating mode with one mask bit flipped in the mask word of X over the commit read of one window only. A model run before the stream gives the window (the first from window 2 on) and the lane, column and round of a committed 1 in a used column after column 0. After the run the model's commit of that window must still have a 1 under the flipped mask, so an uncorrected read would change the frame. CNT_ECC_CORR must be 1
   * - ``ecc_solution``
     - ``bb72_x`` in the operating mode with one bit flipped in each solution store of Z over the commit read of Z window 3, in the word of the highest used column of Z that has a non-zero observable mask. The flip in the best word is in round 2 of the first lane with a non-zero mask, so an uncorrected read would change the frame of that round. Z window 3 must commit round 2 and not be skipped in the model's run. The commit reads the best word once and never reads the candidate word, so CNT_ECC_CORR must be 1 and the log must name BEST
   * - ``store_err_fifo``
     - ``bb72_x`` in debug mode with two check bits of one segment of the FIFO word of X round 9 flipped right after the write. Both windows that hold the round (X windows 1 and 2) must be flagged STORE_ERR and unconverged, CNT_ECC_UNCORR must be 2 (one load each), and no other window may be flagged
   * - ``store_err_fifo_data``
     - The same with data bits 3 and 10 of segment 0 (row 0, lanes 3 and 10) in place of the check bits. The word is passed on as read, so the scoreboard gives the model the flipped detectors of round 9 for the flagged windows. Their escalation records, the forward of window 2 and the decode of window 3 must match a model that decodes round 9 as read
   * - ``store_err_obs``, ``store_err_obs_ring_off``
     - ``full_size`` in debug mode with bits 3 and 9 of one lane's mask flipped in a column-11 mask word over the commit read of one window, with the escalation ring on and off. The commit read takes the 12 columns in order, so column 11 is read last. ``bb72_x`` leaves column 11 unused, which is why the test takes ``full_size``. A model run before the stream gives the first window from window 1 on, X before Z and not the last of its basis, that commits a 1 in column 11, and the lane of that 1. In ``full_size`` this is Z window 1, because X commits a fault in column 11 only in its last window. That window must be flagged, with the escalated flag only when the ring is on, and the window after it must not. Each round beat in which the window commits a 1 in that lane must carry the frame of the masks as read, which must differ from the frame of the masks as loaded. The model adopts the window and must follow the stream from there on
   * - ``store_err_last``
     - ``bb72_x`` with the same error in lane 2 of the column-11 mask word of Z over the commit read of the final Z window (window 9, which is skipped and commits nothing), which must be flagged and forward nothing. CNT_FORWARDS must equal the model's count
   * - ``store_err_best``
     - ``bb72_x`` in debug mode with lanes 4 and 9 of round 1 flipped in the best word of X over the commit read of window 5, in the highest used column of X in which the two lanes change the forwarded residual. The forward folds the committed rounds into one, so a column with two entries of equal shift at offsets 0 and 1 (column 2 of ``bb72_x``) would leave it unchanged. The window commits them as read and must be flagged, and the model takes its committed bits from the correction beats. The residual that the window forwards into window 6 must be non-zero, so that window 6 matches the model only if the forward was applied
   * - ``store_err_post``
     - ``bb72_x`` in debug mode with the sign of one posterior of round 1 flipped in its bank when the first solution pass of an X window starts, after convergence. A model run before the stream gives the window, the first from window 2 on that has a solution, has a window after it and commits a 1 in round 1 whose loss changes the forwarded residual (X window 3 in ``bb72_x``), and the column lanes of round 1 where it commits such a 1. Of these the test takes the one whose column comes last in the injection order. The flip turns the committed 1 into a 0, so the false solution is lighter than the true one and stays the best when a restart leg finds the true one. The window must be flagged and unconverged, and CNT_ECC_UNCORR must count the solution-pass read and, when a restart leg follows, the read of its injection pass. The residual that the window forwards into the next window must be non-zero, and the next window must match the model
   * - ``store_err_msg``
     - ``bb72_x`` in debug mode with a data bit of lane 2 flipped in the message word of the first layer of an X window, as the second iteration of leg 0 reads it. A model run before the stream gives the window, the first from window 1 on whose leg 0 runs at least two iterations, so the read feeds the window. The test counts windows by their leg-0 injection passes, so no X window up to the flipped one may be skipped. The read counts once in CNT_ECC_UNCORR. The window must be flagged and no other window may be
   * - ``store_err_msg_abandoned``
     - The same flip at the read of the iteration that follows the converging iteration of leg 0, which issues ahead of the converged verdict and is abandoned. A model run before the stream gives the X windows, from window 1 on, whose leg 0 converges. The flip is made in the first of them in which that iteration issues before the solution pass. The next leg and the next window start with zero messages and write the word before any other read. CNT_ECC_UNCORR must be 1 and ECC_LOG and IRQ_STATUS.STORE_ERR must show the error. No window may be flagged, the window must be converged with the leg-0 iteration count of the model, and every beat must match the model
   * - ``store_err_prior``
     - ``bb72_x`` in debug mode with two check bits of one segment of the X prior word of the last column in injection order flipped over the leg-0 injection pass of X window 2, and restored 8 cycles after the pass. The pass reads the word once, so CNT_ECC_UNCORR must be 1. X window 2 must be flagged and no other window may be
   * - ``store_err_strength``
     - The same in the Z strength word of the set of the second restart injection pass of Z, read once by that pass. The window of that pass, counted from the leg-0 injection passes of Z, must be flagged and no other window may be
   * - ``store_err_line_post``, ``store_err_line_msg``
     - ``bb72_x`` in debug mode with the parity bit of segment 0 flipped in all 32 words of the ``P_old`` or the ``R_old`` line store, 4 cycles after the first layer beat of an iteration of X window 2, and flipped back 16 cycles later in every word that no beat wrote in between. The beats in flight at the flip read their own words after it, so CNT_ECC_UNCORR must be at least 1, and the error log must name a word read in that interval. The window that each context decodes at the flip may be flagged, and no other window may be
   * - ``two_cuts``, ``two_cuts_leg``
     - Runs in the operating mode with FIFO_WMARK at 0 and DEADLINE at 65,535. After the last round of a window the stream holds the next round. Once the window's leg-0 injection has issued, a second model replays the windows that have left with their status beats and gives the window's natural legs. ``two_cuts`` takes a window whose leg 0 converges before its natural end, in X of ``mixed_beats`` and in Z of ``mixed_beats_z``, and raises both cuts 20 cycles into the iteration in which leg 0 converges. ``two_cuts_leg`` takes a window with a restart leg in each context of ``full_size`` and raises both cuts 20 cycles into the first iteration of leg 1. The test writes DEADLINE 0 and sends the held round, which stays in the FIFO, and writes 65,535 again once the window has left. The window must carry both cut flags with the planned legs and iterations (1 and the iterations of leg 0, or 2 and one more), no leg may start after both cuts, CNT_WM_CUTS and CNT_DL_CUTS together must count every window with both flags twice, and every beat and escalation record must match the model
   * - ``readout_late``
     - The case of ``debug_clear_deadline`` without the last-round flag, at the reset DEADLINE, which must read 3,420. The readout beat is taken 613 cycles after the first beat of the last syndrome round, the latest that the interface chapter allows, so both last windows of Z run to their deadlines. The case runs in debug mode and in the operating mode. Every window's TLAST must come within 4,264 cycles of the arrival of its last round at the ports, and CNT_MAX_LATENCY must be at most 4,264 and agree with the largest TLAST latency from the deadline reference (at most 2 cycles above it, and at most 32 cycles below it, 234 in debug mode)
   * - ``debug_share``
     - The case of ``debug_clear_deadline`` without the last-round flag, at the reset DEADLINE, started in the operating mode with the consumer always ready. DEBUG is set 200 cycles after the readout beat, while windows 2 of both bases decode, and cleared halfway between the deadlines of the window ahead of the last window of Z and of the last window. Windows 2 and 3 of X and window 2 of Z therefore end in debug mode and the last windows in the operating mode. Both last windows of Z must carry the deadline flag. For every window cut at its deadline, the last beat it issued must come no more than 32 cycles before its deadline as the decoding chapter gives it, from the later of the arrival of its last round and the readout beat, with the record allowance of the mode in which the window ahead ended. A deadline shortened by the present CTRL.DEBUG then shows. CNT_MAX_LATENCY and every TLAST latency at the ports must be at most 4,264 cycles
   * - ``corr_bb72``, ``corr_bb72_quiet``, ``corr_bb72_z``, ``corr_hgp``, ``corr_hgp_z``, ``corr_bb72_op``
     - The correlated cases of ``gen_cases.py`` (Y-correlated noise, a phase-2 cap of 10) in debug mode, and ``corr_bb72`` in the operating mode. For every window that no cut touched, in either basis, the end of correlated mode that the model read from the beats must be the one that the NumPy decoder wrote into the case notes (``phase2_x`` and ``phase2_z``). Between them the cases give a lower weight, a rescue after a phase 1 without a solution, a phase 2 that reaches its cap, one without a lower weight, and tokens from an all-zero partner, from a D1 with no set paired column and from paired bits outside the shared rounds, and a window without a partner
   * - ``corr_deadline``, ``corr_watermark``
     - ``corr_bb72`` at a DEADLINE of 600 cycles, and at a FIFO_WMARK of 0. At least one cut of that kind must end a phase 2 or keep one from starting, in the window itself or in its partner
   * - ``corr_late_readout``
     - ``corr_late`` (50 syndrome rounds, memory basis X) at the reset DEADLINE without the last-round flag, in the operating mode and in debug mode. The readout beat is taken 613 cycles after the first beat of the last syndrome round. The last window of Z must be all-zero, and its partner, the last window of X, runs to its deadline. Every window of both bases must leave the frame stream, each TLAST must come within 4,264 cycles of the arrival of its window's last round, and CNT_MAX_LATENCY must agree with the ports as in ``readout_late``
   * - ``corr_copy_cut``
     - Runs of ``corr_hard_z`` at FIFO_WMARK values from 0 to 7, alternating the two modes, then ``corr_bb72`` and ``corr_hgp`` at 0, until one run holds a window whose cut came while it waited to deliver its copy. Such a window carries a cut flag, its partner runs no phase 2, and either the model gives the partner the reason ``NoPhase2PartnerCut``, or the window has the legs and iterations of its natural phase 1 and the window ahead of the partner left the frame stream more than 110 cycles after it. A window cut inside phase 1 still delivers unless a cut ends its copy wait, so the first rule also counts it. The test fails when no run holds one
   * - ``corr_wait_deadline``, ``corr_wait_watermark``
     - The same kind of sweep for a cut while the window waits for its partner's copy, by the deadline (``corr_bb72`` at DEADLINE 600 to 2,000, then ``corr_hard_z`` and ``corr_hgp``) and by the watermark (``corr_hard_z`` at FIFO_WMARK 0 to 3, then ``corr_bb72``, ``corr_hgp`` and ``corr_late``). The window carries the flag with the counts of its natural phase 1, and its partner ran phase 2 on its copy
   * - ``corr_phase2_deadline``, ``corr_phase2_watermark``
     - The same kind of sweep for a phase 2 that the deadline or the watermark cut (the model's ``Phase2Cut`` with that flag), over ``corr_bb72``, ``corr_hgp``, ``corr_hgp_z``, ``corr_hard_z`` and ``corr_late``
   * - ``corr_deadline_share``
     - ``corr_late`` and ``corr_hard_z`` at the reset DEADLINE with the last-round flag set, each in the operating mode and in debug mode. At least one phase 2 must start in each run, every window must leave, each TLAST must come within 4,264 cycles of its last round, and CNT_MAX_LATENCY must agree with the ports. A deadline cut must come no earlier than the window's deadline with the shares of the decoding chapter
   * - ``corr_zero_token_cut``
     - ``corr_late`` with DEADLINE at 65,535, in the operating mode and in debug mode. The last window of Z (window 12) is all-zero and waits to deliver its token while the receiving slot of X still holds the token for X window 11, whose natural phase 1 runs 8 legs. The wait is taken from the frame stream and ``beat_o`` of kao_sched: Z window 11 has left, X has started its twelfth phase 1 and issued within 48 cycles, and this has held for 100 cycles. The test then writes DEADLINE 0, and writes 65,535 again once Z window 12 has left. That window must be skipped with zero legs and iterations and carry the deadline flag, its partner window must exist, CNT_DL_CUTS must count it, and every beat must match the model. The cover point ``u_cov_corr.SkipAllZeroCut`` counts the case
   * - ``corr_stop_copy_wait``, ``corr_stop_partner_wait``
     - ``corr_hard_z`` in the operating mode with CTRL.STOP written while an X window waits, with no beat on the stream. The wait is taken from ``beat_o`` of kao_sched and the frame stream: X has issued nothing for 100 cycles since the phase 1 of window ``k`` started, no phase 2 has started, X window ``k`` has not left, Z has issued within 48 cycles, and Z still decodes window ``k - 1`` (copy wait) or window ``k`` (partner wait). The test fails when no such wait comes before the stream ends. The run then drains and is checked against the model
   * - ``corr_reset_copy``
     - ``corr_hard_z`` in debug mode with the escalation ring not consumed, so that no APB access is in flight. Reset is asserted 24 cycles after the last beat of the phase-1 solution pass of an X window from window 2 on, once the Z window ahead of its partner has left. The delivery is requested after the solution pass answers and takes 16 cycles, so the reset is taken to fall inside the copy, which the ports do not show. The next syndrome beat is offered from the first edge after the release, and the checks of ``reset_mid_traffic`` follow (first APB write on the fourth edge, registers at reset, no stream activity for 300 cycles, RUN refused). The whole case then runs again against the model, and a phase 2 must start
   * - ``corr_load_mode``
     - ``corr_bb72`` in debug mode three times without a reset in between: with correlated mode set, then after a LOAD of the same image with image word 1 bit 24 clear and the CRC sealed again, then after a LOAD of the original image. Every run is checked against the model. With the mode clear, CNT_CORR_LEGS and CNT_CORR_WINS must be 0 and every window must have the reason ``NoPhase2ModeClear``, and with it set a phase 2 must start
   * - ``corr_full_rate``
     - ``corr_full`` (full size, six data columns paired) in the operating mode at 533-cycle pacing. Phase 2 must run in at least one window of each basis, iteration starts must be 96 cycles apart in steady state, and the engine-active cycles per iteration over both windows must be at most 106, as in ``full_size_rate``
   * - ``corr_lower``, ``corr_kept``, ``corr_rescue``, ``corr_cap``
     - One end of phase 2 per test, on the correlated case that holds it: a lower weight (``corr_bb72``, CORRELATED and converged set, ``W2 < W1'``), a weight that is not lower (``corr_hgp_z`` in the operating mode, CORRELATED clear), a phase 2 after a phase 1 without a solution (``corr_hgp``, CORRELATED set) and a phase 2 that runs ``corr_cap`` iterations (``corr_bb72``, CORRELATED clear). At least one window must show the end in the model's run and in its status beat, and its word in the case notes must agree
   * - ``corr_skip_zero_partner``, ``corr_skip_no_paired``, ``corr_skip_readout``, ``corr_skip_unequal``, ``corr_skip_round0``
     - One reason for no phase 2 per test, in debug mode: a token from an all-zero partner (``corr_bb72_quiet``), a token from a D1 that sets no paired column in any round (``corr_hgp``), the readout window of the memory basis, which has no partner (``corr_bb72_z``), a token from a final window of another length whose paired bits lie only in the rounds that one window lacks (``corr_bb72_z``), and a token from window 0 whose paired bits lie only in round 0 (``corr_round0``). The model's reason and the partner's D1 must show the case in at least one window
   * - ``corr_err_phase1``
     - ``corr_bb72`` in debug mode with two check bits of segment 0 flipped in the X prior word of the first used column over the leg-0 injection pass of the first X window from window 1 on whose partner runs phase 2 in the run without the error, and restored 8 cycles after the pass. CNT_ECC_UNCORR must be 1, that X window must be the only one flagged, and its partner must run no phase 2 and match the model
   * - ``corr_err_copy``
     - ``corr_hgp`` in debug mode with two check bits of round 1 flipped in the best word of the sender's first paired column when the copy of that X window is requested, and restored after ``xchg_done``. The copy must end as a token, CNT_ECC_UNCORR must be 1 with BEST in the log, the sender must be the only window flagged, and its partner must run no phase 2 and match the model
   * - ``corr_ecc_cond``, ``corr_err_cond``
     - ``corr_hgp`` with one set conditioning bit (operating mode), or that bit and the next lane of its round (debug mode), flipped in the conditioning word of a paired column from the phase-2 injection pass of the last window that runs a converged phase 2 on it, and restored at its commit read. The detected case takes a window whose partner runs no phase 2. The corrected error must be counted once by the injection pass and once by the solution pass, with every beat as the model predicts it. The detected error must be counted once or twice and flag only that window
   * - ``corr_ecc_prior``, ``corr_err_prior``
     - The prior tests with the mode set on ``corr_hgp``: one bit, or two bits of one segment, of the Lambda1 of a conditioned lane flipped in the prior word of a paired column over the phase-2 injection pass of the window chosen as in ``corr_ecc_cond``. The pass reads the word once, so the corrected or the uncorrectable count must be 1. The corrected error leaves every beat as the model predicts it, and the detected error flags only that window
   * - ``corr_long_bb72``, ``corr_long_bb72_debug``, ``corr_long_hgp``, ``corr_long_hgp_debug``
     - A 240-round stream with the mode set and Y-correlated noise at p = 0.6 %, made at test time by ``kao_stim.py --correlated 10`` on bb72 (memory basis Z) and hgp (memory basis X), in the operating and the debug mode. Every window must match the model to the end of the run, and CNT_CORR_LEGS and CNT_CORR_WINS must be above 0. Each run takes about 9 s, against 8 s for ``long_run``

The 18 unit tests of ``dv/tests.mk`` are listed below. Each builds its own testbench and runs with ``SEED`` (1 by default). The 123 top-level entries above (122 tests, and ``backpressure_1004``, which runs ``backpressure`` on a stream of its own) share one testbench build, and each has a fixed seed of its own in ``TOP_SEEDS``.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Test
     - Testbench
     - Units
   * - ``model_selftest``
     - kao_model_selftest
     - The reference model's own directed checks (``dv/model/kao_model_selftest.sv``)
   * - ``shift``
     - kao_shift_tb
     - kao_shift
   * - ``ram``
     - kao_ram_tb
     - kao_ram_1rw and kao_ram_1r1w, behavioral, with flips through the ``flip`` backdoor that later reads must return
   * - ``ram_asap7``
     - kao_ram_tb
     - kao_ram_1rw and kao_ram_1r1w on the macro models (``KAO_ASAP7``), which have no backdoor
   * - ``secded``
     - kao_secded_tb
     - kao_secded_enc and kao_secded_dec at every store width from 2 to 1,024 bits (check bits against the position rule, every single flip, random and, up to 80 code bits, all double flips), and kao_parity on the posterior, line and message store shapes (every single flip)
   * - ``cnu``
     - kao_cnu_tb
     - kao_cnu
   * - ``msg``
     - kao_msg_tb
     - kao_msg with a behavioral store, with message words flipped through the ``flip`` backdoor after 5,000 clean cycles
   * - ``msg_asap7``
     - kao_msg_tb
     - kao_msg on register-file tiles with buffered control copies (``KAO_ASAP7``), clean, because the macro models have no backdoor
   * - ``ingress``
     - kao_ingress_tb
     - kao_ingress, with single and double flips in FIFO words checked against the read data, ``fifo_rd_err_o`` and ``ecc_o``
   * - ``window``
     - kao_window_tb
     - kao_window with kao_window_patch, kao_window_store, kao_ingress and kao_shift, with FIFO flips and the ``store_err`` flag of every window
   * - ``csr``
     - kao_csr_tb
     - kao_csr with kao_csr_parser, kao_csr_checker and kao_csr_loader, with a model of the steering's settled report. Random version-2 images, with and without correlated mode, are loaded whole and with one change each, and every verdict, the parameters, the geometry with its partner tables, the base table and the table write stream are compared with a reference check written in the test from the image chapter. Directed images reach every code from 1 to 16, including the phase-2 cap, the iteration sum of 511 and 512, PARTNER in both sections ahead of PAIRING and of a later GEOMETRY fault, four kinds of pairs that are not mutual, and partner and geometry faults that pass with the mode clear. The store error counters, ECC_LOG and the interrupts ECC_CORR and STORE_ERR are checked against the rules of the register map, computed in the test, for directed and random reports of all five units in IDLE, LOADING and RUNNING. CNT_CORR_LEGS and CNT_CORR_WINS are checked against the pulses and results that the test drives
   * - ``csr_settle``
     - kao_csr_settle_tb
     - The settle phase of kao_csr_loader against kao_sched_steer, with the steering and the lane fill held from the testbench
   * - ``dma``
     - kao_dma_tb
     - kao_dma
   * - ``commit``
     - kao_commit_tb
     - kao_commit with kao_secded_enc and kao_secded_dec
   * - ``conv``
     - kao_conv_tb
     - kao_conv
   * - ``post``
     - kao_post_tb
     - kao_post with kao_post_fifo, kao_post_fwd, kao_post_back, kao_shift and kao_msg, with bank and line-store words flipped in configurations 1, 3 and 5. Every configuration ends with a phase-2 injection (``corr`` set) against random conditioning bits and Lambda1 words, which the other injections receive too and must ignore
   * - ``sched``
     - kao_sched_tb
     - kao_sched with kao_sched_steer and kao_sched_board
   * - ``relay``
     - kao_relay_tb
     - kao_relay with kao_relay_weight, kao_adder_tree, kao_secded_enc and kao_secded_dec, with single and double flips in every store and in both halves (Lambda and Lambda1) of the prior word

Store errors
~~~~~~~~~~~~

The store tests flip bits of a RAM word with the ``flip_bit`` backdoor of the RAM models, by hierarchical path below ``u_dut``, at a falling clock edge. Every flip goes through one testbench process that holds the only call of each backdoor, and the caller waits for it in the same time step, so the generated model has one copy of each backdoor. A flip must reach a known number of reads, because CNT_ECC_CORR and CNT_ECC_UNCORR count every read of a failing word. The tests therefore time each flip from events the testbench can see without the unit bodies: the accepted syndrome beat and the write port of the FIFO wrapper that follows it, the passes on ``beat_o`` of kao_sched, the reads of the solution-store wrappers, which only the commit read makes (column 0 starts a window's commit read and column 11 ends it), and the order of the table writes at LOAD, which gives the word of each column, set and basis. A word flipped over a pass, a window's passes or a commit read is flipped back afterwards, before anything writes it. A flipped message word is left to the next leg or window, which starts with zero messages and writes the word before it reads it again.

A corrected error must leave every beat equal to the model's run without the flip. For a window flagged STORE_ERR the model takes the committed bits from the correction beats and the iteration and leg counts from the status beat, so detected errors are tested in debug mode. It checks that the flags are those of a flagged window (unconverged and not converged, skipped only with an all-zero syndrome, escalated exactly when the ring is on), that the committed bits lie on existing columns and lanes, and that each frame update follows from the committed bits and the observable masks, either as loaded or with the flip. The window then forwards its residual like any unconverged window that is not final, so the next window's patched syndrome, its decode and its escalation record are compared with a model that has taken the adopted bits. A test declares which windows read the failing word. A flag on any other window, or a missing flag on a window that must carry it, fails the test. A double error made of two check bits of one segment leaves the data as written, so the windows decode the syndrome that the model expects.

Every store test also checks the error log and its clear, IRQ_STATUS.ECC_CORR and STORE_ERR with their enables and the level output, and the count of flagged windows.

Correlated mode
~~~~~~~~~~~~~~~

Window ``k`` of one basis needs the first decision (D1) of window ``k`` of the other basis for its phase 2. When the partner's status beat has not arrived yet, the model runs the partner's phase 1 ahead from the partner's predicted window ``k - 1``, and checks later that the partner's own beats give the same copy. In correlated mode the scoreboard therefore holds a window whose partner cannot be resolved yet (its rounds are not in, or its window ``k - 1`` is not predicted) and compares it as soon as it can. A window still held at the end of the run fails the test.

The model reads from each status beat whether phase 2 ran, in the order below:

* Legs one above the natural count of phase 1 mean that phase 2 started. A phase 2 is accepted only when the rules of the decoding chapter allow it, and a cut flag then needs an iteration count inside the natural run of phase 2.
* A cut flag with exactly the natural counts of phase 1 is a cut in the wait after phase 1. Only a window whose partner window exists waits, so any other window with such a flag fails.
* A cut flag on a window skipped as all-zero is a cut in the wait to deliver its token. The model accepts it in correlated mode and fails the test on it with the mode clear.
* Any other cut flag is a cut inside phase 1, checked as with the mode clear. A watermark flag on a deadline cut inside leg 0 is accepted in a window that waits, because the check in the wait can add it.
* A window that received a copy but ran no phase 2 and carries no cut must have a partner with a cut flag and no phase 2 of its own. The check waits for the partner when needed, and one still open at the end of the run fails the test.

Every window gets one reason for no phase 2 or one end of phase 2. You can read them with ``no_phase2_reason`` and ``phase2_outcome`` of the model, and the cover points count them:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Value
     - Meaning
   * - ``Phase2Lower``
     - Phase 2 converged below W1' and its decision was committed (CORRELATED)
   * - ``Phase2NotLower``
     - Phase 2 converged without a lower weight, and D1 was committed
   * - ``Phase2Rescue``
     - Phase 1 found no solution and phase 2 converged (CORRELATED)
   * - ``Phase2Cap``
     - Phase 2 ran ``corr_cap`` iterations without converging
   * - ``Phase2Cut``
     - A cut ended phase 2
   * - ``NoPhase2ModeClear``, ``NoPhase2AllZero``, ``NoPhase2StoreErr``
     - Mode clear, the window was all-zero, or the window was flagged STORE_ERR
   * - ``NoPhase2TokenAllZero``, ``NoPhase2TokenNoPaired``, ``NoPhase2TokenStoreErr``
     - A token came from an all-zero partner, from a D1 with no set paired column in a shared round, or from a partner flagged STORE_ERR
   * - ``NoPhase2NoPartner``
     - Window ``k`` of the other basis does not exist
   * - ``NoPhase2Watermark``, ``NoPhase2Deadline``, ``NoPhase2BothCuts``, ``NoPhase2PartnerCut``
     - A copy came, but a cut of the window itself or of its partner kept phase 2 from starting

CNT_CORR_WINS must equal the count of CORRELATED status beats and the model's count. CNT_CORR_LEGS must lie between the model's count of phase-2 legs and that count plus the number of decoded windows flagged STORE_ERR, because the model cannot tell whether a flagged window started phase 2. The natural counts that ``model_check`` prints include a phase 2 that the rules allow, and a natural phase 2 that converged counts as one more solution, as in the NumPy decoder.

``model_check`` passes on all 78 cases, the five correlated ones included, and ``model_selftest`` checks the exchange and phase 2 on a one-lane code worked by hand. The correlated cases ``corr_late``, ``corr_hard_z`` and ``corr_full`` came later. ``check_model.py`` passed on each of them alone, and the whole folder of 81 cases has not been compared since. The case runner prints the end of correlated mode of every window, so you can compare a case with the ``phase2_x`` and ``phase2_z`` lines of its notes. Two faults were planted in a scratch copy of the model to see what catches them. With ``W2 <= W1'`` in place of ``W2 < W1'``, ``model_check`` fails on all five correlated cases at the first status beat. With round 0 taken as shared, all five cases still pass and only the self-test check ``corr_round0_not_shared`` fails, because no case sets a paired bit in round 0.

With version-2 images and the mode clear, ``make -f dv/tests.mk top JOBS=2`` on commit cf61f8c, which holds the image parser of version 2 but not the RTL of correlated mode, passes all 82 entries that existed before correlated mode, and the eight ``corr_`` tests fail as listed in the Known issues. The coverage build (``make -f dv/coverage/coverage.mk coverage-build``) compiles with ``u_cov_corr``, and ``smoke_bb72_x`` run on it counts ``SkipModeClear`` once for each of its 21 windows. ``make -f dv/tests.mk unit JOBS=2`` on the same commit passed 18 of 19 unit tests. ``relay`` failed there because that commit lacked the relay testbench of image version 2, and it passes with it (all 19 unit tests and ``model_check`` pass on the merge of these branches, commit 55821f8). Two faults were planted in a scratch copy of the model to see what catches them. With ``W2 <= W1'`` in place of ``W2 < W1'``, ``model_check`` fails on all five correlated cases at the first status beat. With round 0 taken as shared, all five cases still pass and only the self-test check ``corr_round0_not_shared`` fails, because no case sets a paired bit in round 0.

Store parity in the unit tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``post`` and ``msg`` flip stored words through the ``flip`` backdoor and predict every ``ecc_o`` report and ``store_err_o`` pulse from their own model of the word layout and the read schedule (see Parity of the engine stores in the microarchitecture chapter). ``post`` runs configurations 0, 2, 4 and 6 clean and fails on any report there. In configurations 1, 3 and 5 it flips one or two of the bank words that the next job reads, either a parity bit, a data bit in a lane below Z, or a data bit together with the parity bit of its segment, which parity cannot see. It also flips one bit of the line-store words of a beat after their write, a parity bit or a data bit of a slot without a valid entry, and checks that these flips flag no context when the beat's write-back is dropped. A data flip enters the reference posteriors, so the existing checks show that the data path takes the word as read. ``msg`` runs 5,000 clean cycles and then flips one to three bits of a random word, or a data bit with the parity bit of its lane, about every 40 cycles, also across its reset. It drives a random ``iter_tag`` on every beat and checks the tag that goes with each ``store_err_o`` pulse. At both of its resets it leaves a word with a failing parity bit in the store's read register and fails on any report before the first read after the release. ``msg_asap7`` runs clean on the macro models and checks that the store has 67 tiles and 5 control copies. ``sched`` (its test 13) pulses ``msg_store_err_i`` 3 cycles after the first beat of every layer of one planned iteration, with that beat's ``iter_tag``, and drives ``drop_i`` as kao_conv does. It expects the window flag exactly when that iteration ran and is not abandoned in its own plan, where every iteration after the converged one of a leg is abandoned. It covers every iteration of a leg 0 that converges in its third iteration, in each context, a restart leg and a leg that ends unconverged, and it fails unless some pulses waited for the verdict ahead of them and some abandoned pulses came before and after the converged verdict.

FIFO level in long_run
~~~~~~~~~~~~~~~~~~~~~~

A round may wait in the detector FIFO while a window decodes. Round ``r`` from 8 on also loads into the buffer that window ``floor(r / 4) - 2`` of its basis holds until its release, so it cannot leave before that window has committed. ``long_run`` keeps every FIFO_LEVEL sample with its cycles and judges it once the run is over, per basis, against two bounds:

* The level must count at least every round held back in this way. A window is taken to hold its buffer when its status beat left more than 32 consumer-ready cycles after the sample, because a beat already in the 16-beat output FIFO leaves within fewer.
* The level must not exceed the rounds taken less those whose buffer has been free for 128 cycles, and never 64. A buffer counts as free from the last frame beat of its window, or from the write of the window's escalation record when that comes later.

After the drain FIFO_LEVEL must read 0, and STATUS.OVERFLOW, SEQ_ERR and HALTED must be clear. The 128 cycles are a limit of the testbench, because the specification gives no time for loading a round into a free buffer.

On commit 2b89cfb ``long_run`` passes at full size (300 samples, every level 0), and in the ``KAO_GATE`` build of the RTL on ``lanes2`` at 2 lanes and on ``lanes8`` at 8 lanes (``make gate GATE_STAGES=rtl``). On ``lanes2`` the Z FIFO holds 1 round after round 20 and 2 rounds after round 21, while Z window 3 decodes, and both levels equal the lower bound. The 64-lane build gives the same log on ``lanes2``. The check was then run against faults planted in a scratch copy of the test, which is not part of the repository:

.. list-table::
   :header-rows: 1
   :widths: 40 14 46

   * - Planted fault
     - Case
     - Result
   * - Z level read 1 lower wherever it is not 0 (a lost round)
     - ``lanes2``
     - Fails, level 0 after round 20 where 1 is expected, and 1 after round 21 where 2 is expected
   * - X level read 1 higher from round 8 on (a round that never leaves)
     - ``lanes2``
     - Fails at every sample from round 8, level 1 where 0 is expected
   * - Frame beats taken as 1,500 cycles earlier
     - ``lanes2``
     - Fails after rounds 20 and 21, where 0 is expected
   * - Consumer held for 50,000 cycles from round 20, level unchanged
     - full size
     - Levels reach 64 in both bases, within the bounds at every sample. Fails only because 281 of 300 samples were taken
   * - The same hold, with a level of 64 read as 65
     - full size
     - Fails after rounds 91, 99 and 111, where at most 64 is expected, and on the sample count
   * - The same hold in no-stall mode (overflow)
     - full size
     - Fails with 426 errors. The Z FIFO must hold 69 rounds after round 96 by the lower bound, and the model mismatches from window 22

Time-sliced code blocks
~~~~~~~~~~~~~~~~~~~~~~~

The top-level testbench builds with ``TB_BLOCKS`` blocks (4 by default, passed to the RTL as ``KAO_BLOCKS``). Each block has its own stream source, frame consumer, scoreboard, reference model and control-system model, and the existing tests run on block 0 alone with the other blocks idle. ``block_check`` compares every beat of a block with its own model and its counters with the testbench's counts over that block's run, and ``blocks_check_global`` checks the shared ring, the global counters, VERSION, the absent banks and the interrupt summary bits. ``dv/py/kao_stim.py --blocks N --seed S`` draws one stream per block from the seed sequence ``(S, b)`` and writes every block's seed beside its case. Every stimulus, including the host memory's responses and the frame TREADY, changes on the falling edge of the clock. Clocking-block outputs are not used, because Verilator 5.052 drops the second of two drives of one signal made through them in consecutive cycles.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Purpose
   * - ``blocks_streams``, ``blocks_streams_debug``, ``blocks_streams_corr``
     - Four blocks streaming independent samples of bb72 at once, in the operating mode, in debug mode, and with correlated mode set on Y-correlated noise
   * - ``blocks_same_stream``
     - Block 0's stream in every block, started together. Every window that no cut ended gives the same beats in every block
   * - ``blocks_staggered``
     - Block 2 starts while blocks 0 and 1 run, and block 1 stops in mid-traffic, drains and starts again. Every block's counters, its cycle count included, equal the testbench's counts over its own run
   * - ``blocks_seq_err``, ``blocks_overflow``
     - A sequence error and a no-stall overflow above the watermark in block 3. Only block 3 halts, and the other blocks show no watermark cut and match their models
   * - ``blocks_consumer_stall``
     - Block 1's frame consumer stalled for 20 rounds with debug mode in block 0. The other blocks never back-pressure, match their models, commit every window within 4,264 cycles and raise DRAINED at STOP
   * - ``blocks_watermark``
     - A burst of hard windows meant to drive block 2 above a watermark of 24, after which its fill must fall back while the other blocks keep their restart legs
   * - ``blocks_latency``
     - Every block busy on the full-size image with random syndromes. Every window of every block commits within 4,264 cycles of its last round, measured to its last frame beat
   * - ``blocks_rate``
     - Every context busy on the full-size image. Iteration starts of a context are 48 cycles per busy context apart, and the engine takes at most 53 engine-active cycles per window iteration
   * - ``blocks_escalation``
     - Windows of every context that do not converge, with a host that answers writes after 200 to 900 cycles and a ring of 256 slots. No record may be dropped, and every record reaches the ring in order per context with its block index
   * - ``blocks_load_refused``
     - LOAD while block 3 runs sets the global CMD_ERR, leaves CFG_STATUS unchanged and reads nothing, and the registers that moved to the banks answer PSLVERR in the global map
   * - ``blocks_store_err``
     - A double error in block 3's FIFO flags only block 3's window, and ECC_LOG gives store FIFO and context 6
   * - ``blocks_reset``
     - A reset in the middle of an APB write with every block decoding, every bank at its reset value afterwards, and a full run after it
   * - ``smoke_bb72_x_block3``
     - ``smoke_bb72_x`` on block 3 alone

The unit tests ``sched_blocks4``, ``post_blocks4``, ``msg_blocks4``, ``msg_asap7_blocks4``, ``conv_blocks4``, ``cnu_blocks4``, ``relay_blocks4``, ``commit_blocks4``, ``dma_blocks4``, ``csr_blocks4``, ``csr_settle_blocks4``, ``window_blocks4`` and ``ingress_blocks4`` build their benches at four blocks. Beyond the cases of one block, they check the grant order over 4, 6 and 8 busy contexts, the fairness bound, iteration starts 192, 288 and 384 cycles apart on the full-size table, the watermark priority, a RUN or DEBUG of one block leaving the others unchanged, the store regions of interleaved contexts, the SRAM access count of each block, ``ecc_o.ctx``, a stalled frame consumer of one block, the slot-free gate of the commit read, eight escalation records from eight contexts with a slow host, drops counted per block, a corrected queue error, the register banks, LOAD refused while a block runs or the engine is busy, the summary bits and the deadline budget of 160 cycles less per further running block.

Cover points
------------

The following are collected with Verilator's coverage (``make coverage``) and read from the coverage database:

* every layer length (1 to 4 beats) and every pass kind issued, for both contexts,
* X/Z layer alternation with both contexts ready,
* a scoreboard stall,
* a merge of a repeated column,
* min1 equal to min2 in a lane, and ``|Q|`` clipped and saturated,
* converged, unconverged, skipped, watermark cut and deadline cut windows, a restart leg, a second solution that wins and one that loses a tie,
* the watermark crossing during a restart leg,
* a window without a solution that commits its fallback after a later leg that completed without beating it, and one that commits it after a cut restart leg,
* a window without a solution that commits the capture of a last leg that beat the fallback, and one that commits the capture of its final posterior because leg 0 was cut,
* a forwarding window in each basis, a forward out of a first window whose round 0 has no detectors, and a forward walk into the final window of the basis,
* the other basis taking its last round from the last-round flag, and a stream without the flag whose readout beat or STOP sets that last round,
* a window ending at the last round, of each length from 1 to 8 rounds (the final window holds 1 to 4, the one before it 5 to 8),
* FIFO full, overflow, a beat after the readout, the sequence errors of the round, basis, TLAST and ``final`` rules and the three rules of the last-round flag, every image error code,
* an escalation record written, dropped for a full queue and for a full ring, and a write error,
* every end of phase 2 and every reason for no phase 2 in correlated mode, and an all-zero window cut in its token wait, as the model reads them from the beats (``u_cov_corr``, bound in kao_top and fed from the scoreboard),
* a corrected read in each SECDED store (detector FIFO, solution stores, prior, strength and observable-mask tables) and a detected error in every protected store, the posterior banks, the two line stores and the message store included. A solution-store report always names the best store, so the candidate store has no cover point of its own.

The store checks are read from the ``ecc_report`` wire of kao_top, one ``ecc_report_t`` per reporting unit. A cycle counts as a detected error of a store when a unit reports an uncorrectable read with that store, and as a corrected one when it reports a corrected read and no uncorrectable one.

The commit choice of a window without a solution is read from the passes on ``beat_o`` of kao_sched (an injection pass with ``fallback`` set, a capture pass) and from the counts of the window result. Every leg of such a window but the last ran to its cap, so the last leg completed exactly when the iteration count equals the sum of ``leg_cap`` over the legs started.

Port checks
-----------

kao_top carries concurrent assertions on its ports, on ``clk_i``. The reset checks are always enabled, and the others are disabled while the synchronized reset is low. Every top-level test runs with them.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Port
     - Checks
   * - Reset
     - ``ClosedInReset``: no TREADY, frame TVALID, AXI valid or ready, or PREADY while the internal reset is low. ``IrqLowInReset``
   * - APB4
     - ``ApbReadyInAccess``, ``ApbErrorOnlyInAccess``, ``ApbErrorAsListed`` (PSLVERR for an unlisted address, a write to a read-only register and a read of IRQ_TEST, decoded from the register table), ``ApbResponseKnown``
   * - Syndrome stream
     - ``SynReadyOnlyRunning``, ``SynReadyNoStall``, ``SynReadyHalted``, ``SynReadyKnown``. ``SynValidHeld`` and ``SynPayloadHeld`` check the source side
   * - Frame stream
     - ``FrmValidHeld``, ``FrmPayloadHeld``: TVALID and the payload stay stable until TREADY. ``FrmValidKnown``, ``FrmPayloadKnown``
   * - AXI4 write
     - ``AwHeld``, ``WHeld``: every field stable until ready. ``AwRecordBurst`` (INCR, 8-byte beats, AWLEN 16), ``AwAttributes``, ``AwWithinPage`` (no 4 KB crossing), ``WAllStrobes``, ``WLastOnLastBeat``, ``WNotPastAnnounced`` (a burst counts as announced from its AWVALID, because write data may lead its address)
   * - AXI4 read
     - ``ArHeld``, ``ArImageBurst`` (INCR, 8-byte beats), ``ArAttributes``, ``ArWithinPage``, ``ReadsOutstanding`` (at most 4), ``AxiHandshakeKnown``

Tying WLAST low in a scratch copy of the RTL made ``dma_errors`` fail on ``WLastOnLastBeat``. The other port checks were not tried against a planted fault.

Results
-------

The figures of the table below were measured on commit 98fbe62 with ``make -f dv/tests.mk test JOBS=2`` and the named tests, on a machine that other jobs shared. The subsections name the commits of their own figures. The verdicts are those of ``bash .ci/run`` on commit 635d314. Both commits have the RTL of this release and its testbench without ``debug_clear_deadline``, which was added later and has its own result below.

Apart from ``backpressure_1004``, which was added after these runs, every test of the plan passes, with all block assertions on, in the coverage build that ``make ci`` uses, and the ten tests named below pass in ``make test`` as well. The unit tests of the shifter, the RAM wrappers (behavioral and macro models), kao_cnu (against its independent model), kao_msg (behavioral and macro models), kao_ingress, kao_window, kao_sched, kao_post, kao_relay, kao_conv, kao_commit, kao_csr and kao_dma pass as well. The reference model has its own self-test (``dv/model/kao_model_selftest.sv``), which runs in ``make test-unit`` as the unit test ``model_selftest``.

The unit test ``model_check`` builds the model's case runner (``dv/model/kao_model_run.sv``) and runs ``dv/py/check_model.py``, which compares the model with a second bit-exact decoder in NumPy on every case of ``dv/tests/cases``, the committed decisions and forwarded residuals included, and checks the model's verdict on each faulty image against the one the generator expects. The test passes only if the script ends without error and its last line counts every case folder as passed, so a missing NumPy, a crash, an output that cannot be read or a case left out fails it. It runs in ``make test-unit`` and therefore in CI, and ``make model-check`` runs it alone. It passed all 67 cases (52 decoded streams and 15 faulty images) on commit 85e4729 in both targets, and again in ``make model-check`` after the model began to accept both cut flags (65 s for the comparison). The streams that ``dv/tests.mk`` generates at test time (``long_run``, ``cascade_stream`` and the 120-round stream) are not in ``dv/tests/cases``, so the second decoder does not see them.

Every case was regenerated for image version 2 with correlated mode clear. On all 52 decoded streams ``kao_decode.py`` then gave the same beats, records and forwards as on the version-1 images. The folder now holds 78 cases, 57 decoded streams (5 of them in correlated mode: ``corr_bb72``, ``corr_bb72_quiet``, ``corr_bb72_z``, ``corr_hgp`` and ``corr_hgp_z``) and 21 faulty images. Each correlated case lists in its ``case.txt`` how every window ended its phase 2 and which windows committed a phase-2 decision, and the generator fails when a case lacks a kind of window it is meant to hold. ``make model-check`` on commit eb783a2 compared them with the reference model of image version 1, which rejects every version-2 image with LENGTH, so all 78 cases failed.

.. list-table:: Figures measured by ``make test`` (commit 98fbe62)
   :header-rows: 1
   :widths: 25 45 30

   * - Test
     - Figure
     - Specified
   * - ``full_size_rate``
     - 104.3 engine-active cycles per iteration over both windows in the operating mode (242 iterations, 12,625 engine cycles), and 96 cycles between iteration starts on all 32 steady-state intervals checked
     - At most 106, and 96 in steady state
   * - ``full_size``
     - 103.0 engine-active cycles per iteration over both windows in debug mode (243 iterations, 12,517 engine cycles), and 96 cycles between iteration starts on all 30 steady-state intervals checked
     - At most 106, and 96 in steady state
   * - ``long_run`` (300 rounds, p = 0.1 %, [[72,12,6]])
     - 479 SRAM accesses per round, engine active 11.1 % of cycles, no backpressure, largest commit latency 409 cycles
     - Below 2,000 per round, at most 25 %
   * - ``last_windows_deadline``
     - Largest commit latency 3,667 cycles after a window's last round
     - At most 4,264 cycles
   * - ``last_window_late_op``
     - Largest commit latency 3,576 cycles at the ports after the last round of its basis, CNT_MAX_LATENCY 3,568
     - At most 4,264 cycles
   * - ``last_window_late`` (debug mode)
     - Largest commit latency 3,756 cycles at the ports after the last round of its basis, CNT_MAX_LATENCY 3,573
     - At most 4,264 cycles
   * - ``cascade_stream`` (2,500 rounds, p = 0.3 %, [[72,12,6]])
     - Longest run of unconverged windows 1 in each basis (1 of 626 windows in X, 2 of 625 in Z). The block before the residual forward gave runs of 26 in X and 363 in Z on the same stream
     - At most 3
   * - ``debug_pair``
     - Last beats of each decoded window issued 6 to 12 cycles apart in the two bases
     - At most 16 cycles (limit of the test)
   * - ``debug_last_deadline``
     - Largest commit latency 4,166 cycles at the ports, CNT_MAX_LATENCY 3,558
     - At most 4,264 cycles
   * - ``debug_back_to_back``
     - RUN taken (TREADY high) 2 and 1 cycles after ``irq_o`` showed DRAINED
     - Within 8 cycles (limit of the test)

``debug_held_toggle`` and ``debug_stall`` were not run again on commit 98fbe62, and they pass in ``bash .ci/run`` on commit 635d314.

``debug_clear_deadline`` passes on commit 89bcb4a, whose RTL is that of this release, in ``make -f dv/tests.mk test TESTS="debug_clear_deadline debug_share readout_late debug_last_deadline" JOBS=4`` (63 s of simulation), and the other three tests pass in the same run. Over its 10 runs with TREADY high, the largest latency at the ports was 4,179 cycles, 85 below the limit, with DEBUG set throughout and in every run that set DEBUG again, and 4,083 cycles with DEBUG cleared after the window ahead. CNT_MAX_LATENCY was 3,542 in each of these runs. Z window 2 issued its last beat 2,283 cycles after the readout beat in every run, 49 cycles after its deadline, and in the runs with TREADY high it left 127 cycles later. Z window 3 issued its last beat 3,519 cycles after the readout beat, 99 cycles after its deadline. Because the DEBUG writes no longer move a deadline, the 8 runs that set DEBUG again differ only in the time of that write and give the same window timing. With the consumer held, CNT_WINDOWS read 7 of 9 before the release, so both last windows waited at commit, and CNT_MAX_LATENCY was 4,121.

``short_rounds_clear``, ``mixed_beats_overlap`` and ``flip_in_flight`` were added after commit 635d314. They passed in ``make -f dv/tests.mk test`` with ``JOBS=1`` on commit 9ec71cc and in the coverage build of every later ``bash .ci/run`` listed under CI run time. In ``short_rounds_clear`` the four windows of 8 rounds that end at ``L`` in the other basis (experiments of 9 and 13 rounds) started 494 to 547 cycles before the readout beat set ``L``, and no shorter window started before it. In ``mixed_beats_overlap`` 170 layers issued in the cycle after a 4-beat layer (169 of 1 beat and one of 2 beats), and 7 restart injection beats issued right after a layer beat of the other context in mid-iteration. In ``flip_in_flight`` the flip window issued 3 of the 8 layers (9 beats) of the iteration after convergence before its solution pass.

``two_cuts``, ``two_cuts_leg``, ``readout_late`` and ``debug_share`` were added with the rules for two cuts at one boundary, the latest readout beat and the record allowance of the window ahead. They pass, together with ``backpressure_1004``, ``backpressure`` and ``watermark_leg``, in ``make -f dv/tests.mk test JOBS=2`` on the RTL with the DEADLINE reset of 3,420 and the allowance taken from the DEBUG sample of the window ahead, in 38 s. The coverage build and ``bash .ci/run`` have not run them. The figures are these:

* ``two_cuts``: X window 0 of ``mixed_beats`` (leg 0 converges after 9 iterations) and Z window 0 of ``mixed_beats_z`` (after 8) end with both flags, converged, after one leg, with both cuts raised 26 cycles into the converging iteration. CNT_WM_CUTS and CNT_DL_CUTS read 8 and 1, and 7 and 2.
* ``two_cuts_leg``: X window 0 of ``full_size`` (leg 0 ends on its cap of 8 iterations) ends unconverged after 2 legs and 9 iterations, and Z window 1 (leg 0 converges after 3) ends converged after 2 legs and 4 iterations, both with both flags. CNT_WM_CUTS 9 and CNT_DL_CUTS 3 count 10 cut windows, 2 of them twice.
* ``readout_late``: the readout beat came 613 cycles after the X beat of round 15. The largest TLAST latency was 4,180 cycles (Z window 3) in debug mode and 4,144 in the operating mode, with CNT_MAX_LATENCY at 3,497 and 3,525.
* ``debug_share``: every window cut at its deadline issued its last beat 34 to 94 cycles after that deadline. The largest TLAST latency was 4,082 cycles, and CNT_MAX_LATENCY was 3,531.

Each test was also run in a copy of the tree outside the repository with the rule it checks taken out. On a copy of the RTL before these changes (DEADLINE reset 3,500, allowance from the present CTRL.DEBUG), ``readout_late`` fails on the reset value and on a TLAST latency of 4,290 cycles for Z window 3 in debug mode. ``debug_share`` fails on the reset value and on the scoreboard's deadline check, because X window 2, with two later windows, is cut at a deadline that the present DEBUG had moved 406 cycles earlier. Its last beat issued 289 cycles before its deadline, and that of Z window 2 130 cycles before its own. The test in that copy compared these margins as unsigned numbers and so did not flag them itself, which was corrected before the runs above. In that copy ``backpressure_1004`` passes with 0 model mismatches. Its RTL, stream and seeds are those of the run that failed on the status beat of X window 4 with both flags before the model accepted them. The result of the two-cut tests with mutant row 59 is given under Mutants. In a copy whose model rejects both cut flags, both tests fail on the first window with both flags (``two_cuts`` on X window 0, status ``0x1a209000``), and the model then rejects every later window of that basis as out of order.

``corr_zero_token_cut`` passes in ``make test TESTS="corr_zero_token_cut" BUILD_DIR=build JOBS=2`` on commit 3c1e2e5, in 5 s of simulation. In both modes DEADLINE 0 was written 102 cycles into the token wait of Z window 12, and the window left 30 cycles (operating mode) and 78 cycles (debug mode) after the write, skipped with the deadline flag and no legs or iterations (status flags 0x38). The second deadline cut of each run (CNT_DL_CUTS 2) is on a window of X that decoded while DEADLINE was 0, and every window of both runs matched the model. The test also passes in the coverage build (``make -f dv/coverage/coverage.mk coverage-build`` on the same commit, with the test's result target run alone), where ``u_cov_corr.SkipAllZeroCut`` counts 2, one for each run. In a scratch copy of the tree outside the repository the test wrote 65,535 in place of 0, so no cut came, and it failed in both runs on Z window 12, which left with flags 0x30 (skipped and final). ``corr_late_readout``, ``corr_deadline_share``, ``corr_wait_watermark`` and ``corr_bb72_quiet`` pass in ``make test``, and ``corr_bb72_quiet``, ``corr_late_readout``, ``corr_wait_deadline`` and ``corr_copy_cut`` in the coverage build. A full ``make coverage`` was not run.

In debug mode kao_commit copies the frames of each window, 96 correction beats more at full size, into the record of its basis and releases the window buffer at once. The budget of 106 cycles is asserted in ``full_size_rate`` in the operating mode and in ``full_size`` in debug mode, and both pass.

The steady-state rate of 96 cycles per iteration (3-beat layers, both contexts, no idle issue cycle) is checked by the kao_sched unit test and at the top level by ``full_size_rate``. Iteration starts are taken from ``beat_o`` of ``kao_sched`` (``valid``, kind ``BeatLayer``, ``first`` and ``iter_first``), which ``watermark_leg`` and ``mixed_beats_z`` also watch.

The top-level tests were also run with seeds other than their fixed ones, on the testbench and RTL of commit da134db, with ``make -f dv/tests.mk soak SOAK_SEEDS="..." SOAK_TESTS="..." JOBS=2`` (``JOBS=1`` for some batches), which is not part of CI. The target runs each test with the given seed, and a test that takes a generated case (``long_run``, ``long_run_debug``, ``cascade_stream``, ``backpressure`` and ``nostall_overflow``) gets a stream that ``kao_stim.py`` makes with the same seed in place of its fixed one. All 55 tests ran with seeds 1001 and 1002, and all but ``round_wrap``, ``cascade_stream`` and ``debug_clear_deadline`` with seed 1003. The 43 tests other than these three, ``full_size``, ``full_size_op``, ``full_size_rate``, ``watermark_leg``, ``wm_negative``, ``wm_negative_op``, ``restart_cut_fallback``, ``long_run`` and ``long_run_debug`` also ran with seeds 1005 to 1013, and ``backpressure`` with every seed from 1003 to 1024, 561 pairs in all. Every run passed except ``backpressure`` with seeds 1001 and 1004, which is described in Known issues and kept as the fixed entry ``backpressure_1004``. The entry does not use seed 1001, because that seed and the next belong to the target protocol, whose seed check must stay clean. On the new streams ``cascade_stream`` gave runs of at most 2 unconverged windows, and ``long_run`` kept every FIFO level sample at 0.

Coverage
~~~~~~~~

``make coverage`` builds the top-level testbench with line, branch and cover-point counters, with assertions on, and runs every top-level test on it with its own seed. Each test gets its verdict there exactly as in ``make test``, and a test listed as a known issue is reported without failing the target, so ``make ci`` runs the top-level tests only in this build. The databases of the passing tests are merged. The target requires 90 % of the RTL's lines and of its branches, after the exclusions in ``dv/coverage/exclusions.txt`` (each with its reason), and a hit on every cover point of the test plan. It measured 99.93 % of the lines and 99.24 % of the branches, with 75 of the 75 cover points hit, 58 of the 59 top-level entries passing and ``backpressure_1004`` failing as a listed known issue, in 1,297 s on 2 cores (``bash .ci/run`` on commit 828c35b). The run on commit 635d314 gave the same line and branch figures with 54 tests. On commit 423f058, before the frame records and the settle hold, it measured 99.93 % and 99.21 % with 47 tests, and the six branches not reached there were a CTRL write and a FIFO_WMARK write with byte strobe 0 clear, both sides of a CLK_CTRL write (no test writes it), a one-beat escalation record (every record carries 8 rounds) and results of both contexts pending in one cycle. ``restart_cut_fallback`` now reaches the commit of a held fallback whose selection is still on its way. The functions of ``kao_pkg`` and ``kao_post_pkg`` are not counted, because Verilator puts no coverage points in package functions, and the report names both files.

``make coverage`` inside ``bash .ci/run`` on commit d010848 (release 1.3 with correlated mode) passed all 122 top-level entries and gave 99.23 % of lines, 99.50 % of branches and 107 of 107 cover points. On commit 364682d, which adds ``corr_zero_token_cut`` and its cover point, it passed all 123 entries with the same line and branch figures and 108 of 108 cover points. An earlier run on commit c984b70 had missed ``u_cov_corr.Phase2EndCut``, ``SkipStoreErr`` and ``SkipTokenStoreErr``, which the tests of ``corr_timing.sv`` and ``corr_stores.sv`` now reach.

``debug_clear_deadline``, ``readout_late`` and ``round0_before_run`` failed in the coverage build of commits 23c879f and 1c91c14, each on an accepted syndrome beat stamped one cycle early (the readout beat 532 and 612 cycles after the last round, where 533 and 613 are expected, and round 0 in the cycle of RUN). The scoreboard then stamped beats with a copy of the cycle counter that the counter's own clocked block wrote, and the coverage build ran the syndrome source's block ahead of it. The generated code of commit 70ea210 has the opposite order, which is why those tests passed there. With the stamp taken from the counter itself, the three tests pass in the coverage build (binary of ``make -f dv/coverage/coverage.mk coverage-build`` run as its recipe does, together with ``smoke_bb72_x``) and in ``make -f dv/tests.mk test`` with ``smoke_bb72_x``, ``long_run``, ``corr_bb72`` and ``full_size_rate``. A full ``make coverage`` was not run on this tree.

Mutants
~~~~~~~

The mutant table ``dv/mutants/table.tsv`` holds 84 deliberate test bugs, numbered 1 to 90. They are one-line faults on RTL lines drawn with ``shuf`` across the units by ``dv/mutants/draw.py``, 42 in control logic and 42 in the datapath, each made by one operator from a fixed list. Each row gives the line's old and new text and the test that must catch it. ``make mutants`` first checks that the old text of every row is still in its file, reuses the verdict of each named test from the same ``make ci`` run (or runs it once without a mutant), and then applies each mutant to a copy of the tree and runs its test, ``JOBS`` at a time, with the C++ objects cached by ccache. Only a failing test kills a mutant, the testbench's cycle watchdog included. A build error, old text that is gone or found more than once, and the wall-clock limit of 1,800 s are not kills, and they fail the target like a survivor. A survivor passes only with a waiver and its reason in the table, and at most two rows can be waived. A row can instead name an eqy proof that its mutant is equivalent. After an edit moves drawn lines unchanged, ``dv/mutants/run.py --follow`` updates their file and line numbers.

When the unit splits moved drawn lines unchanged, their rows followed them (rows 4, 14 and 20 into kao_csr_parser, 21 and 29 into kao_csr_checker, 18 and 22 into kao_post_pkg). Rows 7, 10, 17 and 27 left the table because the splits rewrote their lines, and rows 31 to 34 were drawn to replace them (``draw.py --count 4 --seed 20261221``) and committed before they ran. Rows 35 to 42 were drawn later from the lines of the best hard decision, the residual forward and the last-round flag (``draw.py --since 483c7fd --count 8``), 4 in control logic and 4 in the datapath, and committed before they ran. All eight were killed by their unit tests, first alone (``run.py --only 35,...,42``) and then in every ``bash .ci/run`` since. Rows 43 to 48 were drawn from the lines of the early line-store controls of kao_post, the column-set walk of kao_sched_steer and the per-slot table writes of the checker (``draw.py --since d602327 --count 6 --seed 15``) and committed before they ran. All six were killed, rows 43, 44 and 46 to 48 first alone, and all six in ``bash .ci/run`` on commit 423f058, where ``make mutants`` took 807 s with 2 jobs. Row 45 falls in the decode that checks the walked column sets in simulation (``SetsSettled``), not in the design, so its kill shows that the kao_sched unit test runs that check and says nothing about the design.

In ``bash .ci/run`` on commit dd5178d, ``make mutants`` took 486 s with 4 jobs, reusing the unit test verdicts of the same run, and 728 s with 2 jobs on commit 9da4105. Both runs gave the same verdicts: 35 rows were killed by their tests, rows 32 (kao_cnu, the reset value of ``acc_valid_q``) and 34 (kao_dma, the reset value of ``abort_q``) were proved equivalent by eqy, and row 5 is waived. Both eqy proofs (``dv/mutants/kao_cnu.eqy`` and ``dv/mutants/kao_dma.eqy``) run at 2 lanes, start both designs from their reset values, and were shown to fail on nearby faults that are not equivalent (for example the reset value of ``out_valid_q`` in kao_cnu). The kao_dma proof assumes, as every AXI4 subordinate must, that no read beat arrives before the first read address handshake. Row 5 (kao_window, ``<`` to ``<=`` in a wrap-safe round compare) is the one waiver. The two operators differ only when the compared difference equals half the round range, and the k-induction proof of kao_window shows that it never does (``free_compare``), but that proof is not an eqy proof and runs at 2 lanes.

For time-slicing, the rows whose lines moved unchanged into the split modules followed them, rows 59, 78, 79, 82, 83 and 86 were moved by hand to the rewritten lines of kao_sched_ctx and kao_sched with the same operator, and rows 8, 15, 28, 42, 44 and 49 left the table because their lines are gone. Rows 91 to 114 were drawn from the lines changed for time-slicing (``draw.py --since b191217 --count 24 --seed 34``), 12 in control logic and 12 in the datapath, committed before they ran, and they run against the four-block unit tests of their units. On their first run six of them survived. Row 99 changes a property inside the FORMAL block of kao_sched_corr, which simulation does not build, and row 108 changes ``>`` to ``>=`` where equal operands give the same clipped value, so both are proved equivalent by eqy (``kao_sched_corr.eqy`` and the new ``kao_window.eqy``). Rows 103, 104, 110 and 112 change reset values. Row 112 made CNT_ENGINE_ACTIVE read 1 after reset, which the kao_csr unit test now catches by reading every counter at reset. Rows 103, 104 and 110 change flops that no reachable state reads before they are loaded, and they are now caught by the assertions ``ClearArmedByLoad`` (the counter clear is armed only by a LOAD), ``PassStageAfterBeat`` (stage 1 of a weighed pass follows its beat) and ``ReadFlagsClearInReset`` (the commit read flags are clear in reset), which state those invariants.

Rows 49 to 58 were drawn from the lines added for the per-basis frame records, the DEBUG sample and the CFG_DONE settle hold (``draw.py --since ae0b0a8 --count 8 --line rtl/kao_sched_steer.sv:226 --line rtl/kao_csr_loader.sv:121``), 5 in control logic and 5 in the datapath, and committed before they ran. The two named lines are the settle hold itself. Eight were killed by their unit tests: rows 49 and 57 by the kao_sched test, rows 50 to 52, 54 and 56 by the kao_commit test, and row 58 by the kao_csr test. Rows 53 and 55 survived their tests and are proved equivalent by eqy at 2 lanes instead of being waived.

Row 53 (kao_csr, ``^`` to ``|`` in ``unused_inputs``) changes a net that only gathers the unused inputs for lint and drives nothing. ``dv/mutants/kao_csr.eqy`` keeps kao_csr_loader as the same black box in both designs, because the image checker inside it splits into a few thousand partitions that would not be proved within the time limit. The loader's inputs are still compared as outputs of kao_csr, so only a mutant in kao_csr itself can be proved with this script. Because sim cannot step a black box, the flops start from any state rather than from their reset values. The proof took 126 s with 2 jobs at a peak of 146 MB, and it fails when ``==`` is changed to ``!=`` in ``running_o``.

Row 55 (kao_csr_loader, the reset value of ``update_q``) is not equivalent at the loader's ports, because ``table_update_o`` is asserted in the first cycle after reset. Its only consumer is kao_sched_steer, which kao_top reaches through kao_csr and kao_sched without other logic. In that cycle the steering's walk count and settled flag are zero and its walk position is at the first step, so the extra update changes none of its outputs. The harness ``dv/mutants/kao_csr_loader_env.sv`` joins the loader to kao_sched_steer as kao_top does, with ``settled_o`` fed back to ``tables_settled_i``, and ``dv/mutants/kao_csr_loader.eqy`` compares its outputs. The parser and the image checker become the same black boxes in both designs after sim has written the reset values as init values. The update pulse, the walk count and the settled flag are left unmatched, and the walk position is copied into the partitions that read it (``amend``), so their reset state reaches the partition that drives ``settled_o``.

The row 55 proof took 158 s with 2 jobs at a peak of 202 MB. It fails in the partition that drives ``tables_settled_i`` when the first ``||`` of the ``update_q`` input is changed to ``&&``, and when an update no longer clears ``settled_q`` (the row 57 mutant). ``run.py --only 53,55 --parallel 2`` proved both rows equivalent in 288 s and 320 s with 1 job each, so only row 5 stays waived.

Row 59 is the named line ``rtl/kao_sched.sv:674`` (``draw.py --count 0 --line rtl/kao_sched.sv:674``, now line 697), where a leg that ends before the window's natural end samples the deadline. Its drawn operator drops the negation of ``natural_end``. A window whose leg meets both cuts at its end then ends on the watermark alone and loses its deadline-cut flag, a leg that meets only the deadline lets the next leg start, and a window that ends by itself is flagged deadline-cut when the deadline has passed. The row was first given the top-level entry ``two_cuts``, which ``run.py --only 59 --parallel 1 --jobs 2`` found passing without the mutant and killed by it, in 1,722 s. In CI the top-level testbench build of the mutant did not finish within the 1,800 s limit with one build job, so the row timed out.

The row's test is now the unit test ``sched``. Its test 12 raises the deadline, the watermark or both at the end of a leg and checks the window flags, legs and iterations against the cut rules of the decoding chapter. The 24 cases cover leg 0 and a restart leg, a leg that converges and one that runs to its cap, and a window that could start another leg against one that ends by itself. The cuts are raised once the converged verdict is seen, or once the last iteration under the cap has started, so they cut no iteration. ``run.py --only 59 --build build/mut --parallel 1 --jobs 2`` killed the mutant in 36 s, after 95 s for ``sched`` without it, with ccache filled only by that run. The mutant fails the 16 cases that raise the deadline. The cases that raise the watermark alone also fail when the same negation is dropped on the watermark line below, which has no row in the table and was tried in a copy of the tree. ``two_cuts`` stays a top-level test and runs in the coverage step.

Rows 62 and 65, drawn from the store protection lines, passed their first tests. Row 65 (kao_msg, the reset value of ``data_valid_q``) passed ``post``. The mutant checks the store's read register in the first cycle after reset although no beat read it, and in silicon that register holds whatever the store held at power-up, so it can raise a false report. The ``msg`` test now writes a word, flips its lane 0 parity bit through the backdoor and reads it while the reset is held, at the first reset and at the mid-traffic reset. It then checks that no report and no ``store_err_o`` pulse appear before the first real read. The row's test is now ``msg``. ``run.py --only 65 --parallel 1 --jobs 2`` killed the mutant in 6 s on the first fill cycle after the release, and the unchanged ``msg`` passed in 41 s. The mid-traffic reset alone also kills it.

Row 62 (kao_window_patch, the reset value of ``select_full_q``) is proved equivalent by ``dv/mutants/kao_window_patch.eqy`` at 2 lanes. The flag is read only while ``select_valid_q`` is set, and every walk step that sets ``select_valid_q`` also loads the flag. The proof starts both designs from their reset values and leaves the select flags, the selected word and the y shifter unmatched, so the partition of ``shift_y_q`` carries the reset state of the select stage. ``run.py --only 62 --parallel 1 --jobs 2`` proved it in 30 s with 2 jobs at a peak of 97 MB. The proof fails when the first ``||`` of the flag's load is changed to ``&&`` (the row 63 mutant) and when the reset value of ``select_valid_q`` is changed to 1.

Rows 81 and 82 were drawn from the lines that drop the flag of a message read made by an abandoned iteration (``draw.py --since 109cd85 --count 1 --line rtl/kao_sched.sv:486``) and committed before they ran. The named line is the filter that discards a pulse under the drop flag. ``run.py --only 81,82 --build build/mut --parallel 1 --jobs 2`` killed both in 165 s without ccache. Row 81 (kao_msg, the reset value of ``store_err_tag_o``) failed ``post`` in the first cycle after reset. Row 82 (``&&`` to ``||`` in that filter) failed ``sched`` in its first window, because every cycle without the drop flag then holds an error. The abandoned-iteration cases of test 13 were shown to fail in scratch copies of the tree: with each message-store pulse ORed straight into the STORE_ERR bit, three windows of tests 13 and 13b were flagged although their failing read was abandoned, and with the drop-flag filter removed, ``MsgErrNotHeldAtResult`` fired.

Rows 83 to 90 were drawn from the lines of correlated mode and committed before they ran. ``run.py --only 83,...,90`` killed rows 85 to 88 and 90 with their unit tests, and rows 83, 84 and 89 survived ``sched``.

Row 83 (kao_sched, ``==`` to ``!=`` in the beat register term of ``corr_pass_busy``) lets a phase 2 that a cut has ended present its result while the last beat of its pass is still in the beat register, so the conditioning store could be freed under that read. No case of the unit test ended a phase 2 while its pass was issuing and then timed the result. The test now records the cycle of the last beat of every phase-2 pass on ``beat_o`` and fails when the next result of that context rises less than 3 cycles later (one cycle with the beat in the beat register, one to leave ``PhaseWaitDone`` and one to load the result register). Its test 23 raises the deadline of X on beat 6 of the 12 beats of its phase-2 injection pass, so the first iteration boundary cuts the leg while the pass is still being issued. On the product that result rises exactly 3 cycles after the last beat. ``run.py --only 83 --build build/mut --parallel 1 --jobs 2`` killed the mutant in 34 s, after 37 s for ``sched`` without it. The result then rises 2 cycles after the last beat, in test 19 and in test 23.

Row 84 (kao_sched, the capture bit set instead of cleared when phase 2 starts) is equivalent at the ports and is the second waiver. In phase 2 the bit is read only in ``PhasePass``, which phase 2 enters only with a converged verdict that clears the bit. A phase-2 leg end goes to ``PhaseWaitDone`` or to the result, never to a capture pass, and the take of the next window clears the whole context state. In a scratch copy of the mutant, an assertion that no phase-2 context is in ``PhasePass`` with the bit set held through the whole ``sched`` test, which passed while the bit was set in phase 2 for 1,404 context cycles. An eqy script over kao_sched with the context registers unmatched was also tried in a scratch copy. It was stopped after 5 minutes with about 2,000 partitions proved and the context partition not yet reached, so no proof is committed.

Row 89 (kao_sched_corr, ``<`` to ``<=`` in the minimum of the partner's rounds and the window's own) is equivalent, because both sides of the minimum are the same value when the two are equal. ``dv/mutants/kao_sched_corr.eqy`` proves it at full size. Every flop is matched, so only the combinational cone of the shared rounds is compared. The proof took 6 s with 1 job, and it fails when the compare is changed to ``>``.

With these changes ``run.py --only 83,...,90 --build build/mut --parallel 2 --jobs 1`` passed all eight rows in 212 s. Six were killed, row 84 was waived and row 89 was proved equivalent.

The whole table of 84 rows ran in ``make mutants`` inside ``bash .ci/run`` on commits 73442f2 and d3960bb, and again on commit 54bab43. Each run killed 77 rows, proved 5 equivalent and took the 2 waivers (see CI run time).

Formal proofs
~~~~~~~~~~~~~

``make formal`` runs every proof file ``formal/kao_*.sby``, each with a limit of 900 s, and reports a proof in BMC mode as bounded only, with its depth. The five SymbiYosys proofs are described in the Formal proofs guide of the ``formal`` folder. They cover the R_new FIFO of kao_post (k-induction, depth 16, at 2 lanes), the detector FIFO of kao_ingress at 2 lanes and 8 rounds (k-induction, depth 12), the AXI4 rules of kao_dma (k-induction, depth 24), its write progress (bounded, depth 60), and buffer ownership with the buffer release order in kao_window (k-induction, depth 3, at 2 lanes with the 64-round FIFO). The kao_window proof found that a release arriving while the previous buffer of the basis still waited to return (behind its escalation record) overwrote that return, and kao_window now holds the next offer until the return is done. The kao_dma proof showed that a fetch start in the cycle of a burst launch counted a burst that was never issued, and that launch is now suppressed. Neither case showed in the top-level tests. All five passed in ``bash .ci/run`` on commit 635d314, in 231 s on 8 cores. Some proved properties have no concurrent SVA counterpart run in Verilator yet, and the Formal proofs guide lists them.

Five more proofs cover the store protection codes for any data word. ``secded_short`` (k-induction, depth 1) proves the SECDED codec at 2, 4, 6, 8, 12, 16 and 32 data bits: a clean word passes with no flag, every single error in a data or check bit is corrected, and every double error is reported as uncorrectable. ``secded_48`` and ``secded_64`` prove the same at 48 and 64 bits in BMC runs of depth 56 and 73, which step through every pair of flipped bits and are therefore complete. ``secded_word`` (k-induction, depth 1) proves the clean word and every single error of a 72-bit word of two segments, and ``parity`` (k-induction, depth 1) proves that kao_parity flags every single error in its own segment and no clean word, on the posterior, line and message store shapes. The ``secded`` unit test checks the same properties in Verilator at every store width up to 1,024 bits. On a shared machine ``secded_64`` took 451 s and ``secded_48`` 185 s.

Two proofs cover the exchange of correlated mode. Their harness joins kao_sched_corr and kao_relay_corr at 2 lanes and steps both contexts as kao_sched does, so kao_sched itself is not part of them. ``corr`` (k-induction, depth 24) proves that a conditioning store is never written while it holds a copy that its window may still read, that it holds the copy of its own window through phase 2, that a window gets ``xchg_done`` only in its delivery wait and at most once, and that a due delivery arrives within 16 cycles of the start of its wait. A delivery is due while the sender waits in ``PhaseDeliver``, its partner window exists and has not committed, and the receiving context holds no delivery that its window still needs. A window leaves that wait without a delivery only by the exits of ``PhaseDeliver``, so with this bound every window that is not cut and has a partner delivers exactly one copy or token. The bound is tight, because 15 cycles fail. ``corr`` also proves the single-expression forms of ``WriteHeldStore``, ``ReqIntoHeldSlot`` and ``DoneWithReq`` in the RTL. In simulation the same properties are checked by ``WriteHeldStore`` and ``WriteMeetsRead`` in kao_relay_corr, ``ReqIntoHeldSlot`` in kao_sched_corr, and ``DeliverOnce``, ``DeliveredOrExcused`` and ``Phase2OnCopy`` in kao_sched. The 16-cycle bound has no RTL assertion.

``corr_read`` adds the check that no copy writes a conditioning store in a cycle in which a phase-2 beat of its context reads it, and it failed at step 30 on the first RTL of correlated mode, where a phase 2 cut at its first boundary could commit while its injection pass still issued. kao_sched now holds that result until the pass has reached kao_relay, the harness ends phase 2 under the same rule, and the proof closes by k-induction at depth 32. No top-level test reaches the case. ``corr`` was shown to fail on faults planted in scratch copies of the RTL. A request that ignores the receiving slot fails ``ReqIntoHeldSlot`` at step 9 and the store check at step 27 of a BMC run. A ``xchg_done`` that is kept after a withdrawn request fails ``deliver_once`` at step 5. A copy reported to its context without comparing the window index fails ``own_copy`` at step 27. A request that tests the registered slot in place of the next one is one cycle late. It fails the proof at step 10 on an invariant of the copy progress, and the delivery bound at step 25 of a BMC run without those invariants. On a shared machine ``corr`` took 8 s and ``corr_read`` 22 s. The Formal proofs guide of the ``formal`` folder gives the details.

Five proofs cover time-slicing. ``arb_2``, ``arb_4`` and ``arb_8`` (k-induction at depths 6, 8 and 12) prove of ``kao_sched_arb`` that the grant is one-hot, within the requests and within the winning priority group, and that a requester held in the winning group is granted within ``Requesters - 1`` grants to others. ``region`` (k-induction, depth 20) joins kao_post, kao_cnu and kao_msg at two blocks and 2 lanes with free beats and proves that every bank read and message read lies in the region of its beat's context, and every bank write and message write in the region of the context issued ``W`` and 9 cycles earlier. ``relay_region`` (k-induction, depth 4) proves the same of the solution and conditioning stores of kao_relay at two blocks. It leaves out the column-address check, which needs the scheduler's rule that a write never meets a read.

The eqy proofs of mutant rows 32, 34, 55 and 62 (``dv/mutants/*.eqy``) run at 2 lanes in ``make mutants``, not in ``make formal``.

CI run time
~~~~~~~~~~~

``bash .ci/run`` was timed from clean clones with an empty HOME on a machine of 8 cores that other jobs shared, with the run held to some of its cores by ``taskset``, so that ``nproc`` and with it ``JOBS`` follow the cores given.

.. list-table::
   :header-rows: 1

   * - Commit
     - Cores
     - lint
     - elab
     - test-unit
     - coverage
     - formal
     - mutants
     - Whole run
   * - 9da4105
     - 2
     - 21 s
     - 48 s
     - 224 s
     - 397 s
     - 146 s
     - 728 s
     - 1,569 s (26 minutes)
   * - dd5178d
     - 4
     - 20 s
     - 52 s
     - 103 s
     - 308 s
     - 119 s
     - 486 s
     - 1,089 s (18 minutes)
   * - a0482e8
     - 8
     - 16 s
     - 36 s
     - 59 s
     - 223 s
     - 96 s
     - 197 s
     - 627 s (10 minutes)
   * - 423f058
     - 2
     - 18 s
     - 40 s
     - 214 s
     - 375 s
     - 125 s
     - 807 s
     - 1,579 s (26 minutes)
   * - b8d3f64
     - 2
     - 20 s
     - 40 s
     - 193 s
     - 337 s
     - 125 s
     - 911 s
     - 1,626 s (27 minutes)
   * - 3a9a273
     - 8
     - 19 s
     - 42 s
     - 67 s
     - 276 s
     - 135 s
     - 269 s
     - 808 s (13 minutes)
   * - 635d314
     - 8
     - 39 s
     - 106 s
     - 461 s
     - 869 s
     - 231 s
     - 1,199 s
     - 2,905 s (48 minutes)
   * - f8f45cf
     - 8
     - 51 s
     - 145 s
     - 404 s
     - 807 s
     - 275 s
     - 248 s
     - 1,124 s (19 minutes), in two lanes
   * - f8f45cf
     - 2
     - 52 s
     - 133 s
     - 1,071 s
     - 1,300 s
     - 488 s
     - 741 s
     - 2,485 s (41 minutes), in two lanes
   * - 70ea210
     - 6
     - 47 s
     - 85 s
     - 459 s
     - 749 s
     - 224 s
     - 303 s
     - 1,118 s (19 minutes), in two lanes
   * - 73442f2
     - 8
     - 45 s
     - 64 s
     - 192 s
     - 1,095 s
     - 175 s
     - 733 s
     - 1,209 s (20 minutes), in two lanes
   * - d3960bb
     - 2
     - 48 s
     - 107 s
     - 1,519 s
     - 1,900 s
     - 464 s
     - 1,545 s
     - 3,683 s (61 minutes), in two lanes
   * - 54bab43
     - 2
     - 55 s
     - 127 s
     - 1,111 s
     - 1,343 s
     - 635 s
     - 1,069 s
     - 2,997 s (50 minutes), in two lanes

The run on commit 828c35b (2 cores, after detailed routing of the 1-lane layout had shared the machine until its coverage step) is not in the table, because it did not finish. lint, elab and test-unit took 1,056 s together, coverage 1,297 s and formal 313 s, and all five steps passed. ``make mutants`` had killed each of the first 6 rows, all of them kao_csr rows at 379 to 459 s each, when the run was stopped after 25 minutes of that step. A kao_csr testbench build alone took 313 s on one core before the settle-hold section was added and longer after it, so the kao_csr rows now set most of the mutant step's time.

The kao_csr unit test was then split in two benches that share ``dv/unit/kao_csr_env.svh``. ``csr_settle`` (kao_csr_settle_tb) holds the settle-hold cases and the steering table written with the last image word, against kao_sched_steer. ``csr`` (kao_csr_tb) keeps the registers, commands, counters and image checks, and drives ``tables_settled_i`` from a model that drops it for 16 to 49 cycles after each table update. Each bench was built and run alone with ``make -f dv/tests.mk test TESTS=<test> JOBS=1`` from an empty build folder without ccache, on a machine that other jobs shared.

.. list-table::
   :header-rows: 1

   * - Bench
     - Build and run
     - Run alone
     - Checks
   * - kao_csr_tb before the split
     - 307 s
     - 1.9 s
     - 82,395
   * - kao_csr_tb after the split
     - 166 s
     - 0.3 s
     - 37,895
   * - kao_csr_settle_tb
     - 145 s
     - 0.3 s
     - 41,031

Row 58 (``&&`` to ``||`` in the loader's ``settled``) is the only kao_csr row whose killing section moved, because the model in ``csr`` settles long before the last image word, so its test is now ``csr_settle``. The other eight kao_csr rows still name ``csr``. With the store error logic of release 1.2 in kao_csr, ``run.py --only 4,12,14,16,20,21,29,46,53,58 --parallel 2 --jobs 1`` (without ccache, on the shared machine) killed all nine test rows in 2,115 s: the eight ``csr`` rows at 362 to 433 s each and row 58 in ``csr_settle`` at 230 s, where the loader assertion ``GoodFinishSettled`` fires now that it checks both settle inputs. Row 53 was proved equivalent again in 210 s after the edit moved its line. The unchanged ``csr`` and ``csr_settle`` took 337 s and 272 s in the same run.

Every run passed but the one on commit 635d314, each starting with an empty ccache. That run failed in ``make mutants`` on row 33 alone, whose line an edit of kao_sched had moved without the table following it, so the row was not built. Commit 6fe2764 followed rows 8, 15 and 33, and ``run.py --only 8,15,33`` then killed all three in 139 s. Every other step of that run passed, with 54 top-level tests, 99.93 % of lines, 99.24 % of branches and 75 of 75 cover points. It shared the machine with the full-size synthesis and a 4-job target run. The run on commit 423f058 shared the machine with the full-size synthesis, and the run on commit b8d3f64 (the Verilator cell models added) with the detailed routing of the 1-lane layout. The 2-core runs stay within the half hour that CI aims at.

The run on commit 1ee4749 (2 cores given by ``taskset`` on a machine of 8 that seven test and layout jobs shared for most of the run) is not in the table either, because its ``make mutants`` step had not finished when this was written. It holds the store protection RTL, but not the later test of row 65, the eqy proof of row 62, the updated ``debug_clear_deadline`` and the four tests of the prior, strength and line-store errors. lint took 62 s, elab 89 s, test-unit 812 s, coverage 1,927 s and formal 433 s. Coverage failed as expected on that commit, on ``debug_clear_deadline`` (then a listed known failure) and on the four cover points that the later tests reach. The testbench build of the coverage step alone took about 23 minutes. The generated C++ of the top-level testbench grew from 640,214 lines on commit 01d245f to 917,039 lines with store protection, most of it from the injection task of the line stores (see below), and its build took about 1.4 times as long as before. With the 21 new mutant rows and the testbench build that row 59 then needed for ``two_cuts``, ``bash .ci/run`` was expected to take longer than 60 minutes on 2 cores. Row 59 has since moved to the ``sched`` unit test (see Mutants), so ``make mutants`` builds no top-level testbench.

The CI run of commit cae7f26, on a machine of 8 cores, failed in ``make mutants`` after 4,223 s. lint took 61 s, elab 99 s, test-unit 294 s, coverage 1,612 s and formal 354 s, and every step but ``make mutants`` passed. Row 59 reached the wall-clock limit of 1,800 s while its mutant built the top-level testbench with one build job, and the other 73 rows were killed, waived or proved equivalent. Four changes followed:

* Row 59 moved to the ``sched`` unit test, so no row builds the top-level testbench.
* The top-level testbench generates 697,022 lines of C++ in place of 917,078, and its largest file 98,238 lines in place of 149,449. Verilator inlines a task at every call, and the injection task of the line stores, called with a 4,160-bit mask, had been inlined 64 times. Every flip now goes through one process of the testbench that holds the only call of each RAM model's ``flip_bit``, and ``run_test`` calls each test task from one entry. With ``JOBS=2`` the testbench built in 13 minutes 40 seconds (885 s of processor time) on shared cores, where the build of the old code was stopped unfinished after 32 minutes.
* The unit testbenches are compiled one C++ file at a time (``--output-groups 0``), so a mutant build finds the objects of the unchanged files of ``make test-unit`` in ccache, whatever its job count. A mutant row now takes 9 to 35 s. The csr, csr_settle and relay benches are compiled without C++ optimization, which takes less than half the processor time and leaves each of their runs under 3 s.
* ``make ci`` runs its steps in two lanes (``CI_LANES``). Coverage has a lane of its own, because most of its time is the testbench build, and lint, elab, formal, test-unit and mutants follow one another in the other. test-unit and mutants run at low priority (``nice``), and the longest unit builds, coverage runs, proofs and mutant rows start first. Each step writes its output to ``build/ci/<step>.log`` and its result line to ``build/ci/<step>.result``. The whole run takes the time of the longer lane.

``bash .ci/run`` on commit f8f45cf, with these changes, passed on all 8 cores of a machine that a layout on 4 threads and a testbench build on 4 jobs shared: coverage gave 99.38 % of lines, 99.43 % of branches and 89 of 89 cover points with all 80 entries passing, and ``make mutants`` killed 69 rows, proved 4 equivalent and kept the one waiver. Line coverage is lower than the 99.75 % of commit de27cda because the RAM models' ``flip`` task, which the top-level tests no longer call, counts as RTL lines.

``bash .ci/run`` on commit 70ea210, which adds the strengthened store tests and the two new entries, passed on 6 cores of the same shared machine, with 82 of 82 entries, the same coverage figures and the same mutant verdicts.

``bash .ci/run`` on commit 73442f2, the tree of release 1.3 with correlated mode, passed on all 8 cores of a machine that no other heavy job shared, with 122 of 122 entries, 99.23 % of lines, 99.50 % of branches, 107 of 107 cover points, 12 proofs and 84 mutant rows (77 killed, 5 proved equivalent, 2 waived). It was not timed on 2 cores. Later commits change only the README and this chapter.

``bash .ci/run`` on commit d3960bb, whose code is that of commit 73442f2, passed on 2 cores in 3,683 s with the same figures. The other 6 cores of the machine were loaded by other jobs throughout, so the run shared their memory bandwidth. It used 6,717 s of processor time, 91 % of the two cores, and its largest process took 3.6 GB. The second lane set the time. Its test-unit step waited at low priority for the coverage build, which took 1,269 s, and the nine kao_csr rows held the two mutant slots for 1,483 s of 3,086 s. Two changes followed:

* The test program of kao_tb_top is one coroutine of about 155,000 lines, alone in a C++ file of 11.5 MB. GCC took over 12 minutes on that file at -O1 and about 45 s at -O0, so ``dv/tb/kao_tb_build.mk`` compiles every generated file over 4 MB at -O0. The testbench is now compiled one file at a time (``--output-groups 0``), because on 2 build jobs Verilator put that file in one group with half of the model and the RTL. On 12 top-level tests the runs at -O0 took within a few percent of the time of those at -O1. On 2 cores the coverage build took 491 s in place of 1,269 s and the coverage step 1,302 s in place of 1,900 s, with the same figures.
* The csr bench is converted with ``-fno-gate``. Verilator's gate optimization took 784 s of the 896 s of its conversion on the loaded machine, and the C++ it leaves is the same size (872,870 lines against 873,811). The conversion took 32 s of processor time in place of 202 s. The bench passed with the same 59,902 checks, and ``run.py --only`` killed all nine kao_csr rows with the same first failures as before.

``bash .ci/run`` on commit 54bab43, with both changes, passed on 2 cores of the same loaded machine in 2,997 s, with the same coverage figures, proofs and mutant verdicts.

The runs in the table up to commit 635d314 predate ``model_check``. On commit 85e4729, held to 2 cores that other jobs shared, ``make model-check JOBS=2`` took 305 s from a clean build folder, 160 s to build the case runner and 144 s to compare the 67 cases, with 282 s of processor time and a peak of 480 MB in the compiler. With the runner already built and the cores nearly free, the comparison took 60 s (111 s of processor time) at a peak of 34 MB. ``make test-unit JOBS=2`` passed with ``model_check`` on the same commit in 3,618 s (1,700 s of processor time), while several other jobs shared the 2 cores and the machine was short of memory, so that figure is not comparable with the table.

Gate-level runs
~~~~~~~~~~~~~~~

The 1-lane top was run on the case ``lanes1``, whose X and Z codes have Z = 1 and whose windows all converge in the model within 5 iterations. The netlist after synthesis is ``1_2_yosys.v`` of ``make pnr PNR_LANES=1`` on commit d602327 (79,215 cells), copied into ``build/flow/results/asap7/kao_top_l1/base``. The routed netlist ``6_final.v`` came later, from the third layout attempt on the same commit (see Known issues). Before it, the netlist after global routing (``5_1_grt.odb`` written out with ``write_verilog``, about 95,000 instances with the clock tree and 3,670 tap cells) was run by hand.

A layout can stop before detailed routing ends, as the layout of commit ae0b0a8 did. Its netlist after global routing is then the most complete one, because it holds the resized cells, the repair buffers and the clock tree, and detailed routing adds no logic cell. The stage ``grt`` runs that netlist. It reads ``5_1_grt.odb`` from the results of the flow into OpenROAD and writes it with ``write_verilog`` to ``build/gate/grt/5_1_grt.v`` (``syn/kao_gate_netlist.tcl``). The physical-only cells are left out by the rule the flow uses for ``6_final.v``, which for ASAP7 removes the tap cells. The stage then runs the same three parts as ``route``. It was run on the database of commit ae0b0a8, whose RTL is slightly older than this release, against the frames of the model of this release, and on the database of this release, whose detailed routing did not finish either (see Known issues). A missing database or a failed write fails the stage before any part runs. Every netlist stage also fails before its parts if the netlist instantiates a cell that the cell libraries and macro models do not define.

The Verilator test of a netlist replaces the sequential cells of the library with the models in ``dv/unit/asap7/cells``, and ``make gate-cells`` checks those models against the library cells. You run the stages with the commands below, and each part prints its wall time and peak memory.

.. code-block:: sh

   make gate GATE_STAGES=rtl PNR_LANES=1 BUILD_DIR=build
   make gate GATE_STAGES=synth PNR_LANES=1 BUILD_DIR=build
   make gate GATE_STAGES=route PNR_LANES=1 BUILD_DIR=build GATE_PARTS="reset run"
   make gate GATE_STAGES=grt PNR_LANES=1 BUILD_DIR=build
   make gate GATE_STAGES=synth PNR_LANES=1 BUILD_DIR=build GATE_PARTS=run GATE_DEBUG=1
   make gate GATE_STAGES=grt PNR_LANES=1 BUILD_DIR=build GATE_PARTS=run GATE_CORR=10
   make gate-cells BUILD_DIR=build

.. list-table:: Gate-level runs of the 1-lane top on lanes1
   :header-rows: 1
   :widths: 18 30 52

   * - Netlist
     - Part
     - Result
   * - RTL
     - ``long_run`` in Verilator
     - Pass. 13 windows equal to the model, no round waiting in the FIFO, drained by cycle 15,260. Build 68 s at 1.0 GB
   * - Synthesis, library sequential cells
     - ``long_run`` in Verilator
     - Fail. Window 0 never commits, FIFO_LEVEL grows by one round per round from round 8 and no frame beat leaves, with random and with zero initial values. Verilator took 114 s at 2.2 GB and the C++ compile 271 s at 1.0 GB. With the delayed flops below, Verilator stopped at the limit of 2.5 GB
   * - Synthesis
     - Reset from X in Icarus
     - Pass. Every control output is known after the release
   * - Synthesis
     - Operating run from X in Icarus
     - Fail. ``frm_tvalid_o`` is X from cycle 4,988, and the run stops at cycle 5,987 after 1,000 errors, in 221 s at 406 MB, with and without the delayed flops. The Icarus build takes 6 to 8 s at 1.06 GB
   * - Synthesis, ``carry_q`` loaded by hand
     - Operating run in Icarus
     - Pass. All 62 frame beats equal to the model, DRAINED at cycle 13,970, every control output known. 305 s at 403 MB, and 634 s on a loaded machine with the delayed flops
   * - Global routing
     - Reset from X in Icarus
     - Pass, in 6 s at 449 MB
   * - Global routing, ``carry_q`` loaded by hand
     - Operating run in Icarus
     - Pass, with the same figures as after synthesis. 358 s at 450 MB with the delayed flops, 308 s without
   * - Routing (94,594 cells)
     - Reset from X in Icarus
     - Pass
   * - Routing
     - Operating run from X in Icarus
     - Fail. Control outputs X from cycle 4,988, the X of ``carry_q`` as after synthesis, after 407 s at 449 MB
   * - Synthesis of commit 423f058, with ``carry_q`` reset (75,102 cells)
     - Reset from X in Icarus
     - Pass. Every control output is known after the release
   * - Synthesis of commit 423f058, with ``carry_q`` reset
     - Operating run from X in Icarus
     - Pass. All 62 frame beats equal to the model, CNT_WINDOWS 13, DRAINED at cycle 13,970, every control output known after the release. 564 s at 382 MB on a loaded machine
   * - Synthesis of commit 423f058, library sequential cells
     - ``long_run`` in Verilator
     - Fail. Every status beat reports an unconverged and escalated window of 28 iterations and 3 legs (0x8461c000 where the model expects 0x02403000), and the watchdog stops the run at cycle 40,000. Verilator took 131 s at 2.1 GB, the C++ compile 224 s at 1.2 GB and the run 199 s
   * - Synthesis of commit 423f058, cell models
     - ``long_run`` in Verilator
     - Pass. The log equals that of the RTL line for line (13 windows, no model mismatch, 2,028 engine cycles, drained at cycle 15,260). It also passes with zero initial values, with seeds 7 and 2024, and as ``long_run_debug``. Verilator took 64 s at 1.6 GB, the C++ compile 134 s at 1.2 GB and the run 1 s. All three parts of ``make gate GATE_STAGES=synth PNR_LANES=1`` then passed, the operating run from X in 307 s at 382 MB
   * - Synthesis of commit 423f058, flop models and the library clock gate (run by hand)
     - ``long_run`` in Verilator
     - Pass, with the same log as the RTL
   * - Synthesis of commit ae0b0a8 (75,102 cells), models of all 33 sequential cells
     - All three parts
     - Pass. ``long_run`` passes in Verilator (237 s at 1.6 GB, C++ compile 646 s at 1.2 GB, run 2 s), the reset from X passes, and the operating run from X gives all 62 frame beats equal to the model, CNT_WINDOWS 13 and IRQ_STATUS 0x41 at cycle 13,970, in 1,273 s at 382 MB. The machine ran at a load average between 5 and 20. The recipe before its move into ``syn/kao_gate.sh`` gave the same output and logs on this netlist, apart from paths and times
   * - Synthesis of commit cda9940, this release (77,186 cells), cell models with their shared cores
     - All three parts
     - Pass. The reset from X passes, the operating run from X gives all 62 frame beats equal to the model (1,678 s at 388 MB on a loaded machine), and ``long_run`` passes in Verilator with no model mismatch (Verilator 182 s at 1.5 GB, run 2 s). The reset and the operating run ran with the recipe of commit cda9940, ``long_run`` with the gate script and cell cores of commit 635d314
   * - RTL
     - ``long_run_debug`` in Verilator
     - Pass. 13 windows with 49 round beats and 1,176 correction beats, no model mismatch, drained by cycle 15,260. Verilator 12 s at 160 MB, C++ compile 278 s at 1.6 GB
   * - Synthesis of commit cda9940, cell models with their shared cores
     - ``long_run_debug`` in Verilator
     - Pass. The log equals that of the RTL line for line, and so do the logs with seeds 7 and 2024, each with random and with zero initial values. Verilator 138 s at 1.6 GB, C++ compile 302 s at 1.6 GB, run 2 s. The gate script was that of commit 366b91b
   * - Synthesis of commit cda9940, CTRL.DEBUG set (run by hand)
     - Run from X in Icarus
     - Pass. All 1,238 frame beats (606 X, 632 Z) equal to the model in debug mode, CNT_WINDOWS 13 and IRQ_STATUS 0x41 at cycle 14,129, in 1,202 s at 388 MB. With one correction bit flipped in the expected frames, the run reported the beat at cycle 5,150
   * - Synthesis of commit cda9940, ``GATE_DEBUG=1``
     - Debug-mode run from X in Icarus
     - Pass. All 1,238 frame beats equal to the model, CNT_WINDOWS 13 and IRQ_STATUS 0x41 at cycle 14,129, in 1,290 s at 388 MB (``make gate GATE_STAGES=synth PNR_LANES=1 GATE_PARTS=run GATE_DEBUG=1`` on commit b2d8861)
   * - Synthesis of commit cda9940, CTRL.DEBUG set, frame TREADY high in 12 % of cycles (run by hand)
     - Run from X in Icarus
     - Pass. All 1,238 frame beats equal to the model, no stalled beat changed, IRQ_STATUS 0x41 at cycle 16,832, in 1,364 s at 388 MB
   * - Global routing of commit ae0b0a8 (86,441 cells), stage ``grt``
     - Netlist written from ``5_1_grt.odb``
     - Pass. OpenROAD read 89,737 instances and wrote all but the 3,296 tap cells, in 2 s at 295 MB. The netlist holds 84 cell types, all defined. Its sequential cells are DFFASRHQNx1 (8,754), DFFHQx4 (2,166) and ICGx1 (1), each with a model, and ``make gate-cells`` passes
   * - Global routing of commit ae0b0a8, stage ``grt``
     - ``long_run`` in Verilator
     - Pass. 13 windows, no model mismatch, 2,028 engine cycles and drained at cycle 15,260, as on the RTL. Verilator took 163 s at 1.6 GB, the C++ compile 365 s at 1.6 GB and the run 2 s
   * - Global routing of commit ae0b0a8, stage ``grt``
     - Reset from X in Icarus
     - Pass. Every control output is known after the release. Build 14 s at 1.0 GB, run 14 s at 420 MB
   * - Global routing of commit ae0b0a8, stage ``grt``
     - Operating run from X in Icarus
     - Pass. All 62 frame beats equal to the model, CNT_WINDOWS 13 and IRQ_STATUS 0x41 at cycle 13,970, in 1,288 s at 421 MB. The whole stage took 31 minutes. An earlier run of the two Icarus parts alone gave the same log in 1,326 s
   * - Global routing of this release (commit da134db, RTL of commit cda9940), stage ``grt``
     - Netlist written from ``5_1_grt.odb``
     - Pass. The database was copied from ``make pnr PNR_LANES=1 FLOW_CORES=6 ROUTE_CORES=6`` of commit da134db once detailed routing had started. OpenROAD read 90,920 instances and wrote all but the 3,227 tap cells (87,693 instances), in 12 s at 298 MB. The netlist holds 85 cell types, all defined. Its sequential cells are DFFASRHQNx1 (8,824), DFFHQx4 (2,500) and ICGx1 (1), each with a model. ``make gate-cells`` passes with 1,519,844 output bits equal to the library cells in Icarus and in Verilator, in 43 s at 314 MB
   * - Global routing of this release (commit da134db, RTL of commit cda9940), stage ``grt``
     - Reset from X in Icarus
     - Pass. Every control output is known after the release. Build 47 s at 1.05 GB, run 44 s at 424 MB (``make gate GATE_STAGES=grt PNR_LANES=1 GATE_PARTS="reset run"``)
   * - Global routing of this release (commit da134db, RTL of commit cda9940), stage ``grt``
     - Operating run from X in Icarus
     - Pass. All 62 frame beats (30 X, 32 Z) equal to the model, CNT_WINDOWS 13 and IRQ_STATUS 0x41 at cycle 13,970. Build 39 s at 1.05 GB, run 2,991 s at 425 MB, on two cores shared with other jobs while detailed routing ran, so the simulator had 25 to 50 % of a core. The whole target took 52 minutes at a peak of 1.05 GB (``make gate GATE_STAGES=grt PNR_LANES=1 GATE_PARTS="reset run"``)
   * - Global routing of this release (commit da134db, RTL of commit cda9940), stage ``grt``
     - ``long_run`` in Verilator
     - Pass. X 6 windows and Z 7 windows, 0 model mismatches, 822 SRAM accesses per round. Verilator 170 s at 1.6 GB, testbench build 474 s at 1.77 GB, run 1.8 s, 10.9 minutes in all (``make gate GATE_STAGES=grt PNR_LANES=1 GATE_PARTS=test`` on commit 3c5cc54, whose testbench is that of commit da134db, run after detailed routing was stopped). A first start beside detailed routing was stopped in its Verilator step, when less than 0.6 GB of memory was left
   * - Global routing of this release (commit da134db, RTL of commit cda9940), stage ``grt``
     - Debug-mode run from X in Icarus
     - Pass. All 1,238 frame beats (606 X, 632 Z) equal to the model, CNT_WINDOWS 13 and IRQ_STATUS 0x41 at cycle 14,129, run 1,475 s at 425 MB, 25 minutes in all at a peak of 1.05 GB (``make gate GATE_STAGES=grt PNR_LANES=1 GATE_PARTS=run GATE_DEBUG=1`` on commit 88077f9, run after detailed routing was stopped)
   * - Synthesis of release 1.3 (commit d3960bb, 85,369 cells), stage ``synth``
     - Reset from X in Icarus
     - Pass. Build 26 s at 1.13 GB, run 30 s at 427 MB
   * - Synthesis of release 1.3, stage ``synth``
     - Operating run from X in Icarus
     - Pass. All 62 frame beats (30 X, 32 Z) equal to the model, CNT_WINDOWS 13 and IRQ_STATUS 0x41 at cycle 14,165, run 3,491 s at 427 MB on a heavily loaded machine
   * - Synthesis of release 1.3, stage ``synth``
     - Debug-mode run from X in Icarus
     - Pass. All 1,238 frame beats (606 X, 632 Z) equal to the model, IRQ_STATUS 0x41 at cycle 14,377, run 3,541 s at 427 MB
   * - Synthesis of release 1.3, stage ``synth``
     - Correlated operating run from X in Icarus (``GATE_CORR=10``)
     - Pass. The image of ``lanes1`` with the mode set and a Y-correlated stream (``syn/kao_gate_corr.py``). All 62 frame beats equal to the frames of the model decoding with both phases, CNT_CORR_LEGS 2 and CNT_CORR_WINS 2 as in the model, run 3,440 s at 427 MB
   * - Synthesis of release 1.3, stage ``synth``
     - ``long_run`` in Verilator with the cell models
     - Pass. X 6 windows and Z 7 windows, 0 model mismatches. Verilator 697 s at 1.7 GB, testbench build 2,175 s at 2.4 GB on a heavily loaded machine, run 1 s
   * - Global routing of release 1.3 (commit d3960bb, 96,016 instances without the tap cells), stage ``grt``
     - Reset from X in Icarus
     - Pass. Build 8 s at 1.15 GB, run 9 s at 465 MB
   * - Global routing of release 1.3, stage ``grt``
     - Operating run from X in Icarus
     - Pass. All 62 frame beats (30 X, 32 Z) equal to the model, CNT_WINDOWS 13 and IRQ_STATUS 0x41 at cycle 14,165, run 1,313 s at 466 MB
   * - Global routing of release 1.3, stage ``grt``
     - Debug-mode run from X in Icarus
     - Pass. All 1,238 frame beats (606 X, 632 Z) equal to the model, IRQ_STATUS 0x41 at cycle 14,377, run 1,264 s at 466 MB
   * - Global routing of release 1.3, stage ``grt``
     - Correlated operating run from X in Icarus (``GATE_CORR=10``)
     - Pass. All 62 frame beats equal to the frames of the model decoding with both phases, CNT_CORR_LEGS 2 and CNT_CORR_WINS 2 as in the model, run 1,298 s at 466 MB
   * - Global routing of release 1.3, stage ``grt``
     - ``long_run`` in Verilator with the cell models
     - Pass. X 6 windows and Z 7 windows, 0 model mismatches. Verilator 148 s at 1.8 GB, testbench build 605 s at 2.4 GB, run 1.6 s

The X of the operating run starts in ``carry_q`` of kao_post_back, the merge carry, which is not reset and is never loaded in a code without repeated columns. At cycle 4,870 it turns the posterior write data X through the saturating add of the netlist. Evaluated with the cell functions of the ASAP7 libraries, that logic gives the same output for all 2,048 values of the 11 carry bits involved, so the X is the pessimism of the simulation and not a dependence of the netlist. The runs marked "loaded by hand" force the D inputs of ``carry_q`` to 0 until the first engine edge. They are debug runs and not part of ``make gate``. ``carry_q`` now has an asynchronous reset, and the netlist of that RTL (the flow's synthesis at 1 lane, then ``make gate GATE_STAGES=synth PNR_LANES=1 GATE_PARTS="reset run"``) passes the operating run from X with nothing loaded by hand. A full run of a gate case takes 5 to 11 minutes, depending on the load of the machine, also on the netlist with the clock tree, so the routed netlist needs no shorter case.

The Icarus run of ``make gate`` writes RUN and STOP with CTRL.DEBUG clear and compares the beats with frames that ``kao_decode.py`` writes with ``--debug 0``. With ``GATE_DEBUG=1`` it keeps CTRL.DEBUG set in both writes and compares against frames written with ``--debug 1``. The TREADY run used a copy of ``kao_gate_run_tb`` that also drives ``frm_tready_i`` at random and checks that a beat held by a low TREADY stays valid and unchanged, and that copy is not part of the repository. Debug mode with frame backpressure is not covered by ``long_run_debug``, whose consumer holds TREADY high.

The Verilator failure on the netlist of commit 423f058 comes from the way Verilator 5.052 compiles the table of a sequential cell (a user-defined primitive). The cell output is updated at once in a process that wakes on every change of the clock, like a blocking assignment. When ``clk_i`` and the gated engine clock rise in the same time step, a flop on ``clk_i`` that samples a flop on the engine clock takes the value that flop has just loaded. ``kao_cell_check_tb`` has such a pair, and with the library cells Verilator differs from Icarus only in the flops that sample another cell on the same edge. Icarus evaluates the tables as the standard requires, which is why the netlist passed there. The models in ``dv/unit/asap7/cells`` describe the cells with ordinary edge-triggered and latch processes, and ``syn/kao_gate_cells.py`` removes the modelled cells from a copy of the library for the Verilator build. The build fails if the netlist uses a sequential cell that has no model. The clock gate was not the cause, because the netlist also passes with the library clock gate and the flop models. Nor were the fakeram and fakeregfile models, the initial values or the ``KAO_GATE`` define, which are the same in the passing runs. The stall recorded on the netlist of commit d602327 has other symptoms and was not run again, because only the netlist of the current RTL was at hand.

Every one of the 33 cells in the Verilog model of the RVT sequential library of the ASAP7 platform has a model, so a netlist of the flow with RVT cells cannot hold a sequential cell without one. No other cell library of the platform instantiates a flop or latch table. The table below lists the cells and how each can reach a netlist. The flow's ``DONT_USE_CELLS`` for ASAP7 holds ``*x1p*``, ``*xp*``, ``SDF*`` and ``ICG*``. Synthesis and the global placement, resizing, clock tree and global routing scripts apply it, but the timing repair of the floorplan step and after placement do not set it in their own scripts. The dont_use cells are therefore modelled as well, which also keeps the Verilator build working after a change of the dont_use list.

.. list-table:: Modelled sequential cells
   :header-rows: 1
   :widths: 32 30 38

   * - Cells
     - Function
     - Placed by
   * - DFFHQx4, DFFASRHQNx1
     - Rising-edge flop, and rising-edge flop with asynchronous set and reset (set wins)
     - Synthesis. The 1-lane netlist after synthesis holds these two and ICGx1
   * - DFFHQNx1, DFFHQNx2, DFFHQNx3
     - Rising-edge flop with inverted output
     - Synthesis can map to them, and sizing can swap the drive strengths of the family
   * - DFFLQNx1, DFFLQNx2, DFFLQNx3, DFFLQx4
     - Falling-edge flop
     - As above, for a falling-edge register. The RTL has none
   * - DHLx1, DHLx2, DHLx3, DLLx1, DLLx2, DLLx3
     - Latch, open while CLK is high (DHL) or low (DLL)
     - Synthesis maps an RTL latch to DHLx1 or DLLx1, and sizing can swap the drive strengths. The RTL has no latch outside kao_clk_gate
   * - ICGx1
     - Clock gate with the enable latched while CLK is low
     - The RTL (kao_clk_gate instantiates it)
   * - ICGx2, ICGx2p67DC, ICGx3, ICGx4, ICGx4DC, ICGx5, ICGx5p33DC, ICGx6p67DC, ICGx8DC
     - Clock gate, as ICGx1
     - Only a sizing of ICGx1 that ignores the dont_use list
   * - SDFHx1 to SDFHx4, SDFLx1 to SDFLx4
     - Scan flop on the rising (SDFH) or falling (SDFL) edge with inverted output
     - None. They are dont_use, and the design has no scan chain

The latch models wake on the edges of D and on the opening edge of CLK rather than on the level of CLK. Written as a plain latch, the model is settled by Verilator before the flops sample, so a flop clocked on the opening edge of the latch takes the new value instead of the held one.

The drive strengths of one function share a behavioural core in ``dv/unit/asap7/cells/kao_cell_cores.sv``, and each of their models only instantiates that core. DFFHQx4, DFFLQx4 and DFFASRHQNx1 come in one drive strength only and are modelled without a core. The core file is given to the simulators with the models, and to ``syn/kao_gate_cells.py`` as a support file (``--support``), which must define no library cell.

``make gate-cells`` first checks that every cell of the library has exactly one model and that the check testbench (``kao_cell_check_tb``) instantiates it. The testbench then drives all 33 cells and five pairs for 40,000 steps, toggling one input per step. Three pairs cross the gated and the free clock both ways, and two sample a latch with a flop on its opening edge (DHLx1 on the rising edge, DLLx1 on the falling edge). Every output bit that the library cells in Icarus give as 0 or 1 is compared, and a mismatch is reported with the name of the cell or pair. The results are listed below.

.. list-table:: Cell model check (``make gate-cells``)
   :header-rows: 1
   :widths: 40 60

   * - Cells and simulator
     - Result
   * - Models in Icarus
     - Pass. 1,519,844 output bits equal to the library cells
   * - Models in Verilator
     - Pass. 1,519,844 output bits equal to the library cells
   * - Library cells in Verilator (run by hand)
     - Fail. 32,220 bits differ, all on pairs: the flop on the free clock that samples the gated flop (12,083) and the flops on the opening edge of a latch (10,366 and 9,771)

The stimulus releases SETN 611 times while RESETN is low, changes ENA 2,472 times and SE 1,253 times while CLK is high, changes D 3,695 times while CLK is high and 3,760 times while it is low, and changes SI 1,260 times while SE is high. These are the cases where a simple model of the set-reset flop, the clock gate, a latch or a scan flop would differ from the library. The check was run against faults planted one at a time in a scratch copy of the models and the testbench, which is not part of the repository. Every fault failed the check, in Icarus and in Verilator unless noted.

.. list-table:: Faults planted in the cell check
   :header-rows: 1
   :widths: 45 55

   * - Fault
     - Result of ``make gate-cells``
   * - DFFLQNx2 on the rising edge
     - Fail, DFFLQNx2 differs in 10,077 steps
   * - DHLx3 open while CLK is low
     - Fail, DHLx3 differs in 17,256 steps
   * - SDFHx2 with D and SI swapped
     - Fail, SDFHx2 differs in 20,103 steps
   * - SDFLx4 on the rising edge
     - Fail, SDFLx4 differs in 8,877 steps
   * - ICGx5 without the enable latch
     - Fail, ICGx5 differs in 2,940 steps
   * - ICGx8DC ignoring SE
     - Fail, ICGx8DC differs in 4,913 steps
   * - DFFASRHQNx1 with reset over set
     - Fail, DFFASRHQNx1 differs in 10,027 steps
   * - DLLx1 written as a plain latch
     - Fail in Verilator only, the falling-edge flop after DLLx1 differs in 9,771 steps
   * - DFFHQNx3 model removed
     - Fail, no Verilator model for DFFHQNx3
   * - DLLx2 not instantiated in the testbench
     - Fail, DLLx2 not instantiated

The Icarus parts give every flop a clock-to-output delay of 10 ps (``GATE_SEQ_DELAY``), because the cell models have zero delays. A flop further down a clock tree than the flop that feeds it would otherwise take the new data in the same time step, which a chain of two flops with eight clock buffers between them showed in Icarus. The netlist after global routing passed with and without the delay.

Targets
-------

``make targets`` measures the three performance targets of the block on the top-level testbench, outside CI. It builds the testbench in ``$(BUILD_DIR)/test/tb`` when needed, runs the experiments below at most ``TARGETS_JOBS`` (4 by default) simulations at a time, and prints each figure of each code against its target, followed by a summary and a verdict. While it runs, it reports every simulation as it starts and ends with its wall and processor time, and once a minute the round or experiment that each running simulation has reached. The command exits with an error when a figure of any code is missed or could not be measured, when a testbench check fails, when two seeds clash, and after a cut-down run.

.. code-block:: sh

   make targets TARGETS_CODES="bb72 bb108 hgp" BUILD_DIR=build JOBS=2 TARGETS_JOBS=4

Protocol
~~~~~~~~

The target measurement uses the [[72,12,6]] code (bb72). ``TARGETS_CODES`` adds the [[108,8,10]] code (bb108) and the [[98,18,4]] hypergraph-product code (hgp), the product of the 7 x 7 circulant of 1 + x + x^3 with itself, which the top-level tests ``hgp`` and ``hgp_cascade`` decode. The default is bb72 alone. Every code runs the same experiments with seeds of its own, and its figures are reported beside those of bb72.

Every experiment uses the phenomenological space-time model of ``dv/py/kao_dem.py``. In every round each lane of the two data blocks and of the measurement column of each basis flips independently with probability p, and the experiment ends with a readout round in its memory basis. An experiment uses its seed for its image (bank placement and restart strengths) and the seed plus 1 for its faults. Every code is decoded with the image settings of ``DEFAULT_PARAMS`` in ``dv/py/gen_cases.py`` (3 legs, 2 solutions, offset mode with beta 1, iteration caps 12, 8, 8, 8, 6, 6, 6 and 6). Note that the tests ``hgp`` and ``hgp_cascade`` use beta 0.

.. list-table:: Experiments and their seeds
   :header-rows: 1

   * - Target
     - Memory basis
     - p
     - Rounds
     - bb72
     - bb108
     - hgp
   * - 1
     - X
     - 0.3 %
     - 20,000
     - 3001
     - 3201
     - 3401
   * - 1
     - Z
     - 0.3 %
     - 20,000
     - 3101
     - 3301
     - 3501
   * - 3
     - X
     - 0.1 %
     - 20,000
     - 1001
     - 1201
     - 1401
   * - 3
     - Z
     - 0.1 %
     - 20,000
     - 1101
     - 1301
     - 1501
   * - 2
     - X
     - 0.3 %
     - 50 (400 experiments)
     - 5001 to 5799
     - 7001 to 7799
     - 9001 to 9799
   * - 2
     - Z
     - 0.3 %
     - 50 (400 experiments)
     - 6001 to 6799
     - 8001 to 8799
     - 10001 to 10799

Target 2 takes the odd seeds of each range. An experiment is named after its target, code, memory basis and seed (``t1_bb72_x_3001``, ``t2_hgp_z_10001``). The first seed of a row is the base of its target (3001, 1001 or 5001) plus its step (100, 100 or 1000) times ``2s + b``, where ``b`` is 0 for memory X and 1 for Z, and ``s`` is the slot of the code (0 for bb72, 1 for bb108 and 2 for hgp). The slot belongs to the code, so adding codes or listing them in another order leaves the seeds of bb72 unchanged.

Before it runs or scores, ``kao_targets.py`` checks the image and fault seeds of the protocol of all three codes at the given trial count. It stops the command when a seed is used twice, or when one is also used by another test: the top-level and unit-test seeds of ``dv/tests.mk`` and its generated cases, the cases of ``gen_cases.py`` and ``dv/tests/cases`` with their fault and image-noise seeds, and the mutant draw. More than 500 trials make the two bases of target 2 clash. ``make targets-seeds`` lists the seeds of ``TARGETS_CODES`` and runs the check.

Each experiment of targets 1 and 3 is one continuous run from RUN to its readout round. The target 2 experiments are run in batches of ``TARGETS_BATCH`` (20) per simulation, each batch within one code and memory basis, in seed order, with a reset, an image load, RUN, the stream, STOP and the drain for each. A simulation uses the seed of its first experiment for the testbench (pacing jitter, host memory). The testbench sends one round every 533 cycles with a jitter of up to 40 cycles either way, keeps the frame consumer ready, runs without debug mode and frees escalation ring slots as firmware would. The reference model checks every window, and every block assertion is on.

.. list-table:: Figures
   :header-rows: 1
   :widths: 20 50 30

   * - Target
     - Figure
     - Pass
   * - 1, backpressure
     - CNT_BACKPRESSURE summed over the two target 1 experiments of a code, and the cycles in which the testbench held TVALID without TREADY
     - Both 0
   * - 1, latency
     - For every window of both bases of the two target 1 experiments of a code, the end windows included, the cycles from the accepted beat of its last round (round ``min(4k + 7, L)`` of its basis) to its accepted TLAST beat on the frame stream
     - At most ``floor(0.001 n)`` of the ``n`` windows above 2,132 cycles, and none above 4,264
   * - 2
     - A trial is one experiment in its memory basis. Observable ``i`` fails when the XOR of bit ``i`` of every frame update of that basis differs from the XOR of bit ``i`` of the observable masks of every sampled fault. The floating-point model decodes the same samples, and the 95 % Wilson score interval of its failure count is taken at the same 400 trials
     - For each observable of each memory basis (12 for bb72, 8 for bb108 and 16 for hgp), the block's failure count lies inside ``n`` times the model's interval
   * - 3, engine activity
     - CNT_ENGINE over CNT_CYCLES, each summed over the two target 3 experiments of a code
     - At most 25 %
   * - 3, SRAM accesses
     - CNT_SRAM over CNT_ROUNDS, each summed over the two target 3 experiments of a code. CNT_ROUNDS includes the readout round
     - Below 2,000

The image holds 16 observable masks, so target 2 scores the first 16 of the 18 logical operators of hgp in each basis. The end windows are the windows whose last round is ``L`` of their basis. Their latencies count in the target 1 figures like every other window and are also listed on their own. Every experiment that is run is reported, and none is dropped or rerun for its figure. A testbench failure in an experiment fails the run, but its figures still count.

The floating-point model ``dv/py/kao_float.py`` decodes with the same windows, layer order, legs, iteration caps, boundary patch, residual forward, solution selection and best hard decision as the block, with real priors ``log((1 - p) / p)`` and no quantization. It does not model watermark or deadline cuts, so every leg runs to its natural end. The summary states how many experiments have observable flips that differ between the block and the model.

The summary also gives, not as a target, the largest port latency of each target 1 experiment measured from the block's own deadline reference (the flagged beat, or the readout beat for a stream without the flag) against CNT_MAX_LATENCY. The two must agree within 32 cycles, the frame path between the commit and TLAST.

Each code is scored on its own, and its lines are the same whichever codes run beside it. The summary lists every figure of every code with its verdict, and below each figure its value per memory basis: the latencies, unconverged windows and end windows of each target 1 experiment, the observables inside the Wilson interval with the failure totals of the block and the model and the widest interval, and the counters of each target 3 experiment. The verdict section that follows gives the target verdict from bb72 alone, then one line per other code with its missed figures. A figure that any code misses is printed as MISSED and fails the command, even when bb72 meets every target.

Running
~~~~~~~

On the block before the best hard decision and the residual forward, a 2,500-round experiment at p = 0.3 % simulated in 63 s and a 50-round experiment in 1.2 s, with 0.4 s to write its stimulus and decode it in floating point. The protocol therefore needs about 4 times 9 minutes for the long experiments and 800 times 1.6 s for the short ones, or about 20 minutes on four parallel runs. The long experiments are started first.

The full protocol of the three codes ran once, ``make targets TARGETS_CODES="bb72 bb108 hgp" TARGETS_JOBS=4 JOBS=4`` on commit cda9940, the RTL of this release, in 121 minutes after the testbench build, on a machine that a place-and-route run, a CI run and the full-size synthesis shared in turn. Before it, a cut-down run of all three (``TARGETS_ROUNDS=1000 TARGETS_TRIALS=20 TARGETS_JOBS=2``) took 24 minutes on commit 79efc88, whose RTL is that of commit 423f058, before the frame records, the DEBUG sample and the settle hold, on a machine whose load average stayed between 14 and 22 on 8 cores. Every one of its 132 experiments passed the testbench checks, and every figure of the three codes was within its target at that length. A 1,000-round experiment took 139 to 182 s and a batch of 20 trials 163 to 184 s, preparation included. The bb72 lines of its summary are identical to those of the same cut-down run of bb72 alone.

The full run time of the three codes was estimated from that run. Each long experiment was taken as 20 times its cut-down time, because 20,000 rounds take 20 times the simulation and the stimulus of 1,000 (a 20,000-round stimulus took 66 s of processor time against 3 s). Each batch was counted 20 times, once for each batch of its code and memory basis. Placing the jobs on the runs in the order of the runner gives 87 minutes for bb72 alone and 240 minutes for the three codes at ``TARGETS_JOBS=4``, at the speed of that loaded machine. Scaled to the 17 minutes that bb72 alone took at ``TARGETS_JOBS=4`` (same RTL and testbench, commit efa5a2a), the three codes need about 47 minutes at ``TARGETS_JOBS=4`` and about 31 minutes at ``TARGETS_JOBS=6``. The same scaling gives 23 minutes for bb72 alone at ``TARGETS_JOBS=3``, against 21 measured. Six runs reach that figure only when two cores are free of other jobs. The full run took 121 minutes at ``TARGETS_JOBS=4`` on a machine loaded by other jobs. A simulation took at most 173 MB and a preparation 44 MB in the cut-down run, and the 20,000-round simulations were not measured.

``TARGETS_ROUNDS``, ``TARGETS_TRIALS`` and ``TARGETS_TRIAL_ROUNDS`` shorten the protocol for a quick check of the flow. The summary of such a cut-down run states that its figures are not the target measurement. ``make targets-score`` scores the experiments in ``$(BUILD_DIR)/targets`` again without running them, and it must be given the same variables as the run. When a run was stopped, ``kao_targets.py run --resume`` with the arguments of ``make targets`` keeps the output folder, runs only the simulations that have no verdict line or lack an experiment's observations, and scores the whole. Every experiment folder holds its stimulus, the observations the test writes (``hw.txt``) and, for target 2, the model's frames (``float.txt``). The testbench log (``run.log``) is in the folder of the long experiment or of the batch, and ``summary.txt`` holds the printed figures.

Correlated mode
~~~~~~~~~~~~~~~

``TARGETS_CORRELATED`` sets correlated mode in every image of the protocol with that phase-2 cap (1 to 63) and draws Y-correlated noise. In every round each data qubit suffers X, Y or Z with probability p/2 each, so each data column of each basis flips with probability p and a Y fault flips the data columns of both bases. Each measurement column flips on its own with probability p. The image pairs each data block of X with the same data block of Z, lane for lane, and sets Lambda1 of a paired column to 0, because the column flips with probability one half once its partner is set. The experiments keep their seeds, their names end in ``_corr``, and the floating-point model runs the same two phases. The default of 0 leaves the mode clear and the noise independent. With the mode set, every experiment line and each target of the summary also give the windows that ran phase 2 (CNT_CORR_LEGS) and the windows that committed its decision (CNT_CORR_WINS), which the test reads from the counters. These counts are not targets. Target 2 gives the same two counts of the floating-point model beside those of the block. They can differ, because the model has no cuts and decodes in real arithmetic. An experiment whose observations lack either counter fails.

``make targets-benefit`` measures what the mode gains. It decodes the same Y-correlated samples twice on the testbench, once with the mode set and once with it clear, in 400 experiments of 50 rounds at p = 1.5 % per code and memory basis. The two images of a pair differ only in word 1 and the CRC word, and both hold the partner table and Lambda1. The seeds start at 11001 for bb72 memory X and step by 1,000 for each further memory basis and code, and each pair takes the odd seeds of its range once. The summary gives, per memory basis, the trials with a logical failure in each mode and the trials that fail in one mode only, and per observable the two failure counts with their 95 % Wilson intervals. These figures are not targets. The command fails when a testbench check fails or a pair lacks an outcome in either mode, and ``TARGETS_CORRELATED`` sets its phase-2 cap (10 when it is 0). ``make targets-benefit-score`` scores a finished run again. ``make targets-benefit-model`` decodes the same pairs with ``kao_decode.py`` instead of the block, without the testbench and without cuts.

The rate must make decoding with the mode clear fail in 5 to 50 % of the 50-round trials of bb72, because the two modes cannot be told apart in 400 trials otherwise. An earlier protocol at p = 0.3 % gave only 2 and 1 such failures in 400 on the bit-exact model (the last table of this section), so the rate was raised to 1.5 % before any run of the new protocol. ``make targets-benefit-calibrate`` decodes Y-correlated 50-round samples with the mode clear only, on ``kao_decode.py`` without cuts, and counts the trials with a logical failure. It takes 100 trials per memory basis at each rate in ``--rates``, on the odd seeds from 41001 for memory X and from 42001 for memory Z of bb72, the same at every rate. The seed check keeps these seeds apart from the protocol and from the other tests, and no outcome with the mode set was computed. The table below comes from ``kao_targets.py benefit-calibrate --parallel 2`` with the decoders of commit d3960bb, run once with the rates 0.8, 1.0 and 1.2 % and once with 1.5, 1.8 and 2.1 %, which was stopped after 1.5 %. The default rates of the command are these four.

.. list-table:: Mode-clear failures in the calibration of the rate, bb72, 100 trials of 50 rounds per memory basis on the bit-exact model
   :header-rows: 1

   * - p
     - Memory basis X
     - Memory basis Z
   * - 0.8 %
     - 4 (1.6 to 9.8)
     - 4 (1.6 to 9.8)
   * - 1.0 %
     - 6 (2.8 to 12.5)
     - 7 (3.4 to 13.7)
   * - 1.2 %
     - 14 (8.5 to 22.1)
     - 7 (3.4 to 13.7)
   * - 1.5 %
     - 19 (12.5 to 27.8)
     - 21 (14.2 to 30.0)

The figures in parentheses are the 95 % Wilson intervals in percent. At 1.5 % both bases lie well inside the band, so 400 trials should land inside it too.

The testbench limits were read for this load but not exercised by the calibration. The watchdog of each simulation allows every experiment 1.5 times its paced length plus 500,000 cycles, the drain waits up to 50,000 polls of 16 cycles, and deadline cuts, escalation drops and windows held for their partner are checked against the model at any rate.

``taskset -c 0-5 make targets-benefit TARGETS_JOBS=2 JOBS=2 BUILD_DIR=build`` ran the protocol on the RTL of commit d3960bb, from commit 3af553a, which changes only the scripts and this chapter. It took 44 minutes after the testbench build on a loaded machine. All 1,600 experiments gave observations and passed every testbench check, and every window matched the reference model. The mode clear failed in 19 % of the trials of each basis, inside the band, and the mode set in about 8 %. Correlated decoding fails less often in both bases and on every observable, and the intervals of the totals do not overlap.

.. list-table:: Benefit on the block, bb72, 400 trials of 50 rounds per memory basis at p = 1.5 %, phase-2 cap 10 (commit 3af553a)
   :header-rows: 1

   * - Memory basis
     - Failures, mode set
     - Failures, mode clear
     - Only with the mode set
     - Only with the mode clear
   * - X
     - 31 (5.5 to 10.8 %)
     - 77 (15.7 to 23.4 %)
     - 2
     - 48
   * - Z
     - 30 (5.3 to 10.5 %)
     - 78 (15.9 to 23.7 %)
     - 0
     - 48
   * - Both
     - 61 of 800 (6.0 to 9.7 %)
     - 155 of 800 (16.8 to 22.3 %)
     - 2
     - 96

The table below gives the failures per observable. The intervals are 95 % Wilson intervals in trials of 400.

.. list-table:: Failures per observable on the block at p = 1.5 %
   :header-rows: 1

   * - Observable
     - Memory X, mode set
     - Memory X, mode clear
     - Memory Z, mode set
     - Memory Z, mode clear
   * - 0
     - 13 (7.6 to 21.9)
     - 37 (27.1 to 50.0)
     - 15 (9.1 to 24.4)
     - 37 (27.1 to 50.0)
   * - 1
     - 13 (7.6 to 21.9)
     - 34 (24.6 to 46.6)
     - 15 (9.1 to 24.4)
     - 37 (27.1 to 50.0)
   * - 2
     - 12 (6.9 to 20.7)
     - 29 (20.4 to 40.9)
     - 13 (7.6 to 21.9)
     - 36 (26.3 to 48.8)
   * - 3
     - 16 (9.9 to 25.6)
     - 32 (22.9 to 44.3)
     - 14 (8.4 to 23.1)
     - 34 (24.6 to 46.6)
   * - 4
     - 10 (5.5 to 18.2)
     - 24 (16.3 to 35.1)
     - 15 (9.1 to 24.4)
     - 35 (25.4 to 47.7)
   * - 5
     - 11 (6.2 to 19.4)
     - 31 (22.1 to 43.2)
     - 16 (9.9 to 25.6)
     - 40 (29.7 to 53.3)
   * - 6
     - 18 (11.5 to 28.0)
     - 43 (32.3 to 56.7)
     - 13 (7.6 to 21.9)
     - 30 (21.2 to 42.0)
   * - 7
     - 11 (6.2 to 19.4)
     - 36 (26.3 to 48.8)
     - 16 (9.9 to 25.6)
     - 31 (22.1 to 43.2)
   * - 8
     - 16 (9.9 to 25.6)
     - 44 (33.2 to 57.8)
     - 13 (7.6 to 21.9)
     - 36 (26.3 to 48.8)
   * - 9
     - 13 (7.6 to 21.9)
     - 26 (17.9 to 37.4)
     - 13 (7.6 to 21.9)
     - 35 (25.4 to 47.7)
   * - 10
     - 18 (11.5 to 28.0)
     - 41 (30.6 to 54.4)
     - 11 (6.2 to 19.4)
     - 35 (25.4 to 47.7)
   * - 11
     - 18 (11.5 to 28.0)
     - 43 (32.3 to 56.7)
     - 17 (10.7 to 26.8)
     - 42 (31.4 to 55.6)

The summary does not count the windows that ran phase 2. The status beats in the output files of the run show that, with the mode set, 509 of the 10,400 windows of the memory-X experiments (both bases) and 412 of the 10,400 of the memory-Z experiments committed a phase-2 decision (CORRELATED). Deadline cuts ended 125 and 120 windows of the same experiments, against none with the mode clear, and no window was cut by the watermark. These counts were taken from the status beats with a short script that is not part of the repository.

The block and the bit-exact model (the next table) give the same counts with the mode clear and in memory Z. In memory X with the mode set the block fails twice more (31 against 29), on six observables by one each. The model decodes without cuts, so the deadline cuts with the mode set are a likely cause, but the differing trials were not traced.

After the rate was committed, ``make targets-benefit-model TARGETS_JOBS=2`` decoded the protocol at p = 1.5 % on the bit-exact model (commit bd36b77, 35 minutes on a loaded machine). The intervals are 95 % Wilson intervals.

.. list-table:: Benefit on the bit-exact model, bb72, 400 trials of 50 rounds per memory basis at p = 1.5 %, phase-2 cap 10
   :header-rows: 1

   * - Memory basis
     - Failures, mode set
     - Failures, mode clear
     - Only with the mode set
     - Only with the mode clear
   * - X
     - 29 (5.1 to 10.2 %)
     - 77 (15.7 to 23.4 %)
     - 2
     - 50
   * - Z
     - 30 (5.3 to 10.5 %)
     - 78 (15.9 to 23.7 %)
     - 0
     - 48

The mode clear fails within the band of 5 to 50 % in both bases, and the mode set removes about 60 % of its failures. Each of the 12 observables of each basis fails less often with the mode set (10 to 17 times) than with it clear (24 to 44 times).

``make targets TARGETS_CORRELATED=10`` ran on the RTL of release 1.3 (see Measurements). The earlier protocol at p = 0.3 % was run on the bit-exact model with ``kao_targets.py benefit-model --parallel 2``, the command of ``make targets-benefit-model``, for bb72 on commit a4c00a8 and for hgp on commit b86dab1, whose decoders decode alike. It took 9 minutes for bb72 and 19 minutes for hgp on a loaded machine.

.. list-table:: Benefit on the bit-exact model in the earlier protocol, 400 trials of 50 rounds per memory basis at p = 0.3 %, phase-2 cap 10
   :header-rows: 1

   * - Code
     - Memory basis
     - Failures, mode set
     - Failures, mode clear
     - Only with the mode set
     - Only with the mode clear
   * - bb72
     - X
     - 1
     - 2
     - 0
     - 1
   * - bb72
     - Z
     - 0
     - 1
     - 0
     - 1
   * - hgp
     - X
     - 11
     - 44
     - 0
     - 33
   * - hgp
     - Z
     - 16
     - 40
     - 0
     - 24

With so few failures, bb72 shows no significant difference between the two modes at this rate. On hgp the mode removes about two thirds of the failures, and no trial fails with the mode set that passes with it clear.

Measurements
~~~~~~~~~~~~

The protocol of the three codes ran twice on the RTL of release 1.3 (commit d3960bb), once with the mode clear and once with ``TARGETS_CORRELATED=10``, and every figure is met in both. With the mode clear every figure equals that of release 1.2. The Performance targets section of the README gives both tables and the phase-2 counts. Both runs were stopped before their end on a machine shared with the full-size synthesis, the layout, the benefit run and a timed CI run, and ``kao_targets.py run --resume`` ran the simulations left (19 and 45 of 132) into the same folders. The mode-clear run was scored again with ``make targets-score`` and the scripts of commit d3960bb, because its target 2 records lack the phase-2 fields that the scripts of commit 235044b read. In target 2 the block's observable flips differ from those of the floating-point model in 1 of 800 trials of bb72, none of bb108 and 8 of 800 of hgp with the mode clear, and every observable stays inside its interval.

The full protocol of bb72 alone ran three times on the RTL before the frame records, on a machine that other jobs shared. The first run, ``make targets BUILD_DIR=build JOBS=2 TARGETS_JOBS=4`` on commit 1830f0b, took 17 minutes after the testbench build. Its first scoring printed target 2 as missed for 16 observables whose count of 0 lay at the lower end of an interval of 0 to 3.80, because rounding left the computed lower bound a hair above 0. The Wilson bounds are now pinned at 0 and 1 when no trial or every trial fails, and ``make targets-score`` scored the same experiments again with that fix. The second run, with ``TARGETS_JOBS=3`` on commit dd5178d (the reduced-lane fixes and the testbench for gate-level builds, and the same 64-lane logic), took 21 minutes, the four long experiments about 9 minutes each. Both runs passed the testbench checks in every experiment, every window matched the reference model, and their summaries are identical line for line. A third run, with ``TARGETS_JOBS=4`` on commit efa5a2a (the RTL of commit 423f058, after the fan-out and area changes), took 17 minutes and wrote a summary file identical byte for byte to the other two, down to the engine cycles, SRAM accesses and latencies of each of the 804 experiments. The figures below are from all three.

.. list-table:: Figures measured by ``make targets`` (commits 1830f0b, dd5178d and efa5a2a, before the frame records)
   :header-rows: 1
   :widths: 22 48 20 10

   * - Target
     - Measured
     - Specified
     - Result
   * - 1, backpressure at p = 0.3 %
     - CNT_BACKPRESSURE 0 in both experiments, and the stream never waited
     - 0
     - Met
   * - 1, latency at p = 0.3 %
     - 20,002 of 20,002 windows within 2,132 cycles, 99.9th percentile 1,203 cycles, mean 301 cycles. 52 windows in X and 61 in Z ended unconverged, and each forwarded its residual
     - At most 2,132 cycles for 99.9 % of windows
     - Met
   * - 1, largest latency at p = 0.3 %
     - 1,229 cycles. The end windows took 26 to 519 cycles
     - Never above 4,264
     - Met
   * - 1, cross-check
     - Port figure 1,229 cycles against CNT_MAX_LATENCY 1,224 in both experiments
     - Within 32 cycles
     - Met
   * - 2, logical failures at p = 0.3 %
     - 24 of 24 observables inside the model's interval. Memory X: 0 failures of the block and the model on every observable. Memory Z: the block failed 0 to 2 times per observable (9 in all) and the model 0 or 1 times (2 in all), and one experiment has observable flips that differ
     - Inside the interval for every observable
     - Met
   * - 3, engine activity at p = 0.1 %
     - 9.78 % (CNT_ENGINE 2,084,180 of CNT_CYCLES 21,321,035)
     - At most 25 %
     - Met
   * - 3, SRAM accesses at p = 0.1 %
     - 423.1 per round (CNT_SRAM 16,924,033 over CNT_ROUNDS 40,002)
     - Below 2,000
     - Met

Target 2 has little statistical power at this noise rate, because a 50-round trial fails rarely. At 0 or 1 failures of the model the interval reaches 3.80 or 5.61 failures, so a block that failed three times as often as the model on an observable would still pass. The block's 9 failures against the model's 2 over the Z observables point the same way, but are too few to tell.

On commit cda9940, with the frame records of the commit stage, the bb72 figures are those of the table above but for the latencies, which moved by a few cycles: a 99.9th percentile of 1,206 cycles, a mean of 304 cycles in X and 305 in Z, a largest latency of 1,232 cycles with end windows of 29 to 522 cycles, and a port figure of 1,232 against CNT_MAX_LATENCY 1,224 in both experiments.

The table below gives the figures of the [[108,8,10]] and [[98,18,4]] codes from the same run. The protocol runs the bb72 experiments of the table above unchanged beside them.

.. list-table:: Figures of the other codes, measured by ``make targets TARGETS_CODES="bb72 bb108 hgp"``
   :header-rows: 1
   :widths: 22 18 30 30

   * - Target
     - Specified
     - bb108
     - hgp
   * - 1, backpressure at p = 0.3 %
     - 0
     - CNT_BACKPRESSURE 0
     - CNT_BACKPRESSURE 0
   * - 1, latency at p = 0.3 %
     - At most 2,132 cycles for 99.9 % of windows
     - 100.000 % (20,002 of 20,002, end windows included)
     - 100.000 % (20,002 of 20,002, end windows included)
   * - 1, largest latency at p = 0.3 %
     - Never above 4,264
     - 1,446 cycles (end windows at most 590)
     - 1,450 cycles (end windows at most 522)
   * - 1, cross-check
     - Within 32 cycles
     - 1,270 against 1,262 and 1,446 against 1,438
     - 1,450 against 1,442 and 1,245 against 1,237
   * - 2, logical failures at p = 0.3 %
     - Inside the interval for every observable
     - 16 of 16
     - 32 of 32
   * - 3, engine activity at p = 0.1 %
     - At most 25 %
     - 11.66 %
     - 11.25 %
   * - 3, SRAM accesses at p = 0.1 %
     - Below 2,000
     - 522.2
     - 499.5

Earlier release
~~~~~~~~~~~~~~~

The figures in this section belong to the release before the best hard decision and the residual forward (commit 8b9f6be), measured with an earlier protocol. They are kept for comparison and are not results of the protocol above.

The earlier protocol ran eight experiments of 2,500 rounds per noise rate, four in each memory basis, from seeds 3001 to 3004, 3101 to 3104, 1001 to 1004 and 1101 to 1104, and took each figure over all of them. The run took 20 minutes, the testbench build included, and every window of all sixteen experiments matched the reference model. An earlier pass on an older commit gave the same verdict for every target. Two of its experiments then showed the RTL one iteration ahead of the model in one window each, which the change that arms both convergence flag sets at the first injection write after a converged verdict has fixed.

.. list-table:: Figures measured by ``make targets`` (commit 8b9f6be)
   :header-rows: 1
   :widths: 22 48 20 10

   * - Target
     - Measured
     - Specified
     - Result
   * - 1, backpressure at p = 0.3 %
     - CNT_BACKPRESSURE 0 in all eight experiments, and the stream never waited
     - 0
     - Met
   * - 1, latency at p = 0.3 %
     - 9,995 of 10,008 windows (99.870 %) within 2,132 cycles, 13 above where 10 are allowed, 99.9th percentile 2,317 cycles, mean 863 cycles
     - At most 2,132 cycles for 99.9 % of windows
     - Missed
   * - 1, largest latency at p = 0.3 %
     - 2,815 cycles
     - Never above 4,264
     - Met
   * - 1, cross-check
     - Port figure 2 to 5 cycles above CNT_MAX_LATENCY in every experiment
     - Within 32 cycles
     - Met
   * - 2, logical failures at p = 0.3 %
     - 16 of 24 observables inside the model's interval over 4 experiments each. Outside: observables 3, 5, 7 and 11 in memory basis X, 2, 6, 7 and 9 in memory basis Z
     - Inside the 95 % interval
     - Missed
   * - 3, engine activity at p = 0.1 %
     - 20.46 % (2,182,630 of 10,669,881 cycles)
     - At most 25 %
     - Met
   * - 3, SRAM accesses at p = 0.1 %
     - 803.7 per round (16,079,537 over 20,008 rounds)
     - Below 2,000
     - Met

Of the 10,008 windows at p = 0.3 %, 5,055 ended unconverged, and 1,357 of 10,008 at p = 0.1 %. Almost every one of them is next to another unconverged window of its basis. Once a window fails, its boundary patch leaves a syndrome that the following windows of the basis cannot resolve either, and each of them runs every leg to its cap. The floating-point model shows runs of the same kind on the same samples, so they come from the decoding algorithm rather than from the RTL. They also account for most of the engine activity at p = 0.1 %, which is concentrated in the three experiments with such runs.

All 13 windows above 2,132 cycles are among the last windows of a basis at the end of an experiment inside such a run. For some of them, in the basis other than the memory basis, the count includes the round that passes before the readout beat tells the block which round was the last. Because the 20,000 rounds are split into eight experiments, the pass has eight experiment ends where one 20,000-round experiment would have one.

An earlier version of ``make targets``, with ``TARGETS_ROUNDS=20000 TARGETS_EXPERIMENTS=1 TARGETS_DIR=build/targets20k``, ran one experiment of 20,000 rounds and a readout round in each memory basis at each rate (seeds 3001, 3101, 1001 and 1101). It ran on commit 8b9f6be in 33 minutes with four runs at a time, and every window of the four experiments matched the reference model, with every round of both bases committed once and in order. The verdicts differ from the split run in two places, and both runs count:

.. list-table:: Figures of one 20,000-round experiment per memory basis (commit 8b9f6be)
   :header-rows: 1
   :widths: 22 48 20 10

   * - Target
     - Measured
     - Specified
     - Result
   * - 1, backpressure at p = 0.3 %
     - CNT_BACKPRESSURE 0 in both experiments
     - 0
     - Met
   * - 1, latency at p = 0.3 %
     - 20,001 of 20,002 windows (99.995 %) within 2,132 cycles, 99.9th percentile 1,515 cycles, mean 959 cycles
     - At most 2,132 cycles for 99.9 % of windows
     - Met
   * - 1, largest latency at p = 0.3 %
     - 2,475 cycles, CNT_MAX_LATENCY 2 to 5 cycles below the port figure
     - Never above 4,264
     - Met
   * - 2, logical failures at p = 0.3 %
     - 8 of 24 observables inside the model's interval, with one trial per observable
     - Inside the 95 % interval
     - Missed
   * - 3, engine activity at p = 0.1 %
     - 37.56 % (8,008,719 of 21,322,954 cycles)
     - At most 25 %
     - Missed
   * - 3, SRAM accesses at p = 0.1 %
     - 1,362.9 per round (54,518,589 over 40,002 rounds)
     - Below 2,000
     - Met

The runs of unconverged windows explain the difference. In a 20,000-round experiment a run, once started, lasts until the experiment ends, so 5,125 of the 10,001 windows of the memory-basis X experiment at p = 0.1 % ended unconverged, each after every leg ran to its cap. The engine-active fraction therefore grows with the length of an experiment, and the target is met only over the shorter experiments.

Known issues
------------

This list holds every missed target, every check that was not run or did not finish, and every known weakness.

* Timing at 533 MHz in ASAP7 is shown for the full-size top only before placement, and for the 1-lane top only up to global routing (see the layout items below). ``make synth`` on the RTL of release 1.3 (commit d3960bb) gives 2,008,645 cells, 293,755 um2 and 368 macros, a worst setup slack of +334.4 ps at the slow corner and +935.3 ps at the fast corner, and a worst hold slack of +48.5 ps at WC and -1.6 ps at BC before any hold repair, in 72 minutes on a loaded machine with a largest process of 9.2 GB. The ten worst setup paths at WC (+334.4 to +344.2 ps) all start at ``ctx_s1_q`` of kao_relay_corr and run through a conditioning-store read, its SECDED decoder and the uncorrectable flag into ``ecc_o`` of kao_relay, the error log port. That is 34 ps above the 300 ps that every path must keep before placement, with no wire delay counted, so a placed full-size netlist may leave it below. The worst hold paths run from ``line_q`` of kao_commit to the observable-mask macros, as in release 1.2. Correlated mode adds 21,298 um2 and 105,021 cells against commit 2be7bd6 (see Results in the README). ``make synth`` on the RTL of release 1.2 (commit cae7f26) gave 1,903,939 cells, 272,334 um2 and 343 macros, a worst setup slack of +76.7 ps at the slow corner and +960.5 ps at the fast corner, and a worst hold slack of +48.5 ps at WC and -1.6 ps at BC, in 96 minutes at a peak of 8.7 GB. The worst setup paths run from ``beat_q`` of kao_post_fwd through the SECDED encoder of kao_relay to the data pins of the solution-store macros, a path that store protection lengthened and that has no wire delay in this report, so a placed full-size netlist may fail it. The write path of the solution stores has since been registered, so the encoder and the bank rotation now have a cycle each (see Passes in the microarchitecture chapter), and commit 2be7bd6 with that change gave +549.0 ps at WC. The worst hold paths run from ``line_q`` of kao_commit to the observable-mask macros, on an ideal clock and before any hold repair. Release 1.1 (commit 366b91b, whose RTL is that of commit cda9940) gave 1,833,413 cells, 258,250 um2 and 308 macros, a worst setup slack of +527.2 ps at the slow corner (``last_round_o`` of kao_ingress to ``cap_q`` of kao_sched) and +975.7 ps at the fast corner, and a worst hold slack of +47.7 ps at WC and -2.0 ps at BC. It took 91 minutes at a peak of 8.4 GB, of which Yosys took 61 and the reports and worst paths of both corners the rest. The ten worst setup paths all end in ``cap_q`` of kao_sched, and none runs through the frame records or the settle hold. The hold paths run from the write-data registers of kao_post_back straight to the data pins of the posterior bank macros, on an ideal clock and before the hold repair that the layout makes. The 1-lane layout of this release repairs hold to +13.39 ps at BC after global routing. Before the frame records and the settle hold (commit 423f058) the same target gave 1,807,011 cells and +542.4 ps at WC, in 43 minutes at a peak of 8.3 GB. The two reports before that (commits ee45e01 and 0eea9b2) failed by -127.6 ns and -115.5 ns on the port-enable flop, which Yosys had merged onto the synchronized reset, and by -6.31 ns to -0.17 ns on 2,427 endpoints behind nets of 68 or more loads. The RTL now keeps the port enable as a flop that only sets, registers the line-store controls a cycle early in copies of at most 16 loads (``RegisterControl`` and ``BufferControl`` of kao_ram_1r1w), addresses the relay tables by concatenated fields, gives each consumer its own copy of the sequencer's beat register and registers the syndrome read address of kao_window. The flat mapping was stopped by the kernel in ABC at 13.1 GB, so ``make synth`` maps the full-size top module by module (``SYNTH_HIERARCHICAL``).
* The timing report of ``make synth`` is taken on the netlist of Yosys and ABC before placement, with the area script of ABC, which neither buffers nor sizes, and on data pins only. It shows no wire delay, so a placed full-size netlist would lose some of the +334.4 ps, and none was made.
* The layout of the 1-lane top (``make pnr PNR_LANES=1`` on commit d602327 with the power grid of commit 2f218c8) routed in the third attempt but is not clean. Its final report gives 94,594 standard cells and 19 macros, 14,804 um2 at 43 % utilization of a 189.5 um square die, a worst setup slack of +19.1 ps at WC (``paddr_i[7]`` to ``pslverr_o``, an input-to-output path with both port budgets) and +611.2 ps at BC, and a worst hold slack of +24.0 ps at WC and +10.1 ps at BC. Six router violations remain (four shorts, a metal spacing and a cut spacing), because detailed routing was held to five iterations (``DETAILED_ROUTE_END_ITERATION=4``) to bound its run time. The power-grid check of the final report fails: 18 instances in one row segment beside the 512x8 macros of kao_relay sit on a VDD rail that reaches no strap, so the report was run again with ``PWR_NETS_VOLTAGES`` and ``GND_NETS_VOLTAGES`` empty, which leaves that check and the IR-drop analysis out. The first detailed routing (5 threads) was stopped by the kernel at 24.4 GB in its first iteration, and the second was stopped after its first iteration to leave the machine to the full-size synthesis. The third (6 threads, 20 GB swap file) went from 30,343 violations after the first iteration to 4,749, 3,588, 202 and 6, in 74 minutes at a peak of 24.1 GB resident, so a routed 1-lane top needs more memory than a 24 GB machine has without swap. The lane-independent part was about 62,000 cells on the RTL of commit 423f058 (75,102 cells at 1 lane, less about 13,000 per lane, the difference between the flow's 1- and 2-lane tops of commit d602327), and it is about 64,000 on this release (77,186 cells at 1 lane). Its largest parts are the slot steering of kao_sched_steer (about 19,000 cells), the image checker's base table, which the steering and patch logic read in parallel (about 9,400), kao_window (about 11,400), and the frame FIFO of kao_commit. None of these is a flop array read one entry at a time, so none moves into a RAM wrapper without changing the SRAM access count that the specification defines.
* No clean routed 1-lane layout exists, so ``make pnr PNR_LANES=1`` has no DRC count, no final timing at either corner and no IR drop for a layout with the fixed power grid. The grid is fixed in the flow: ``syn/kao_tapcell.tcl`` drops every row segment narrower than two core M5 strap pitches, the grid is checked on the floorplan and after detailed placement, and the final report runs its IR-drop analysis with the platform's supply voltages and fails on an unconnected instance. Three layouts have run with these settings, and detailed routing finished in none of them. The layout of commit ae0b0a8 (the flow of ``make pnr PNR_LANES=1 FLOW_CORES=4``) passed both grid checks and reached global routing with setup +8.89 ps and hold +0.78 ps (worst of both corners). Its detailed routing with 4 threads reached 8,934 violations at 60 % of the first iteration after 58 minutes, at 21.0 GB resident, and was stopped so that the target runs and CI could use the machine. The RTL of this release (commit cda9940) was then laid out twice with ``make pnr PNR_LANES=1 FLOW_CORES=6``, and both runs gave the same design up to global routing. Both grid checks pass. After global routing the top has 14,361 um2 at 43 % utilization and 87,498 nets routed with no overflow (588,066 um of wire). The worst setup slack is +103.76 ps at WC, on ``paddr_i[6]`` to ``pslverr_o``, an input-to-output path with both port budgets, and +239.66 ps from register to register (``beat_copy_q`` to ``cap_q`` in kao_sched). The worst hold slack is +13.39 ps at BC, within ``beat_q`` of kao_post_fwd. The minimum period is 1,772 ps, and no slew, capacitance or fanout limit is violated. The first of the two (commit 98fbe62) was restarted at detailed routing with 6 threads in place of 2 (``ROUTE_CORES``), and its machine was shut down before the routing ended, which lost its files. Its figures up to global routing, read before that, are those given here. The second (commit da134db, ``ROUTE_CORES=6``) spent 10 minutes on pin access and 49 minutes on the first iteration of detailed routing, which ended with 24,344 violations at a peak of 23.6 GB resident, while up to 11.0 GB of a 20 GB swap file was in use on the machine. The second iteration had reached 60 % with 13,417 violations after another 35 minutes, when the run was stopped so that the CI run of this release could use the machine. The layout of commit d602327 took five iterations to come down to 6 violations. A routed 1-lane top therefore needs more memory than a 24 GB machine has, and it runs only with a swap file. Reducing the lane-independent logic, which sets most of that memory, was not tried, for the reason given in the item above.
* No routed netlist of release 1.3 exists, because detailed routing was not attempted, so the gate-level runs of this release use the netlists after synthesis and after global routing of ``make pnr PNR_LANES=1 PNR_STOP=grt`` (commit d3960bb). Both pass the reset, the operating run, the debug-mode run and the correlated run from X in Icarus and ``long_run`` in Verilator with the cell models (see Gate-level runs). The correlated run covers one case of 13 windows at 1 lane, in which two X windows commit a phase-2 decision and Z sends only tokens, so no phase 2 of Z, no rescue of an unsolved window, no cap end and no kept D1 is run at gate level. Because ``lanes1`` does not set data columns apart from measurement columns, its image pairs every column that both bases use with itself, not the data blocks that the image builder pairs in the targets. In release 1.2 the debug-mode run and the netlist after synthesis were not run, and no routed netlist existed in release 1.1 either. The only routed netlist that was run is of commit d602327, whose merge carry is not reset. It passes the reset from X in Icarus and fails the operating run from X at cycle 4,988 on that flop's X.
* The upper bound of the FIFO level check in ``long_run`` rests on the testbench's own load time of 128 cycles, which the specification does not give. The lower bound is above 0 only while a window decodes across later rounds, which happens on ``lanes2`` but never in the full-size case of ``long_run``, so a lost round shows there only through the model check.
* Target 2 has little statistical power (see Targets). At p = 0.3 % a 50-round trial rarely fails, so the interval of each observable spans 0 to about 4 failures. Over the 12 observables of memory basis Z the block failed 9 times and the floating-point model twice, which the test cannot tell apart from chance. The floating-point model ignores watermark and deadline cuts, and none occurred in the target runs.
* Target 2 of hgp scores 16 of its 18 logical operators in each basis, because the image holds 16 observable masks. The target protocol decodes hgp with the default image offset of ``gen_cases.py``, while the hgp tests use offset 0.
* Mutant row 5 is waived rather than proved by eqy or mcy. The eqy proofs of rows 32, 34, 55 and 62 and the kao_window and kao_ingress proofs run at 2 lanes, not at the full 64. The proof of row 55 keeps the parser and the image checker as black boxes, so it holds only while those submodules are the same in both designs. Rows 52 and 53 left the table in release 1.2, because the store error logic changed their lines (the record close of kao_commit and the unused-input sink of kao_csr).
* The testbench's check of forwarded residuals takes the patched detectors of a window's first round from the reference model, and the check that a converged window's correction reproduces its syndrome takes the forwarded residual of the window before from the model. Both compare the rest against the correction beats and the code alone. ``model_check`` in ``make test-unit`` compares the model's forwards with those of the second decoder in NumPy, but only on the committed cases of ``dv/tests/cases``, not on the streams generated at test time.
* Concurrent assertions that use ``$past`` or ``|=>`` in the gated engine clock domain misfired in Verilator across gated-off periods and resets, although the outputs were correct. Those checks are written with shadow flops on the module's own clock and reset instead.
* The port checks ``SynValidHeld`` and ``SynPayloadHeld`` check the syndrome source, not the block, and fire if a test withdraws TVALID on purpose.
* The settle hold of CFG_DONE is shown only by the kao_csr unit test. At the top level the image format fixes the word of every field and the image arrives in order on one read ID, so the CRC word comes at least 578 cycles after the last table write (word 647), far beyond the 48-cycle steering walk and the 64-cycle lane-column fill. With version-1 images, where the gap was 481 words, ``cfg_settle_late`` and ``cfg_settle_reload`` saw ``irq_o`` 488 cycles and RUNNING 489 to 491 cycles after the last table write, so they would pass with the hold removed. These figures have not been measured again with version-2 images. No image can leave a lane fill running in the settle phase, so the unit test reaches that case only by forcing the parser's flag. It also holds ``tables_settled`` low for longer than the steering takes after an update, to stand for a slower derivation. No proof covers the hold.
* ``two_cuts`` and ``two_cuts_leg`` raise both cuts 20 cycles into the target iteration and take 8 cycles each for a DEADLINE write and for a round to reach the cut decision. These are figures of the testbench, and the interface chapter gives only the 4 cycles of a DEADLINE write. The margin holds only for iterations of 48 beats, so ``two_cuts`` takes the converging leg 0 in the context with 4-beat and 2-beat layers of ``mixed_beats`` (X) and ``mixed_beats_z`` (Z), and no context with 1-beat layers. Which window is taken depends on the natural run that a second model replays, so a change of the decoding can move the crossing to a later window or leave none, which fails the test.
* ``readout_late`` and ``debug_share`` run one full-size case at the reset DEADLINE. ``debug_share`` sets and clears DEBUG at one pair of points. Its check that a deadline cut came no more than 32 cycles before the deadline, which ``debug_clear_deadline`` uses as well, rests on the testbench's figure for the time from an iteration's last beat to its verdict.
* The store tests time their flips from ports of the RAM wrappers and from ``beat_o`` of kao_sched, so they check the read counts that the microarchitecture chapter gives for each store. With the correction output of kao_secded_dec bypassed in a scratch copy of commit e477fcc (the data output taken from the data input, the error flags kept), ``ecc_fifo``, ``ecc_fifo_twice``, ``ecc_strength``, ``ecc_obs``, ``ecc_solution`` and ``ecc_prior`` failed on a beat that differed from the model. ``ecc_prior`` took the prior of lane 35 in column 2 (23, read as 55), and X window 2 sent the status 0x8461c002 (unconverged, escalated) where the model expects 0x02406002. ``ecc_check_bit`` passed there, because a flipped check bit leaves the data as written. Before that commit ``ecc_prior`` held its flip over the leg-0 injection pass only, in lane 0, and it passed with the correction bypassed, because that flip changed no beat of the run.
* ``bash .ci/run`` on 2 cores given by ``taskset`` misses the half hour that CI aims at. It took 3,683 s (61 minutes) on commit d3960bb and 2,997 s (50 minutes) after the build changes of commit 54bab43, while the other six cores of the machine ran other jobs (see CI run time). The final tree adds ``corr_zero_token_cut`` to the coverage lane, which was not the longer of the two lanes there, and it was not timed on 2 cores.
* The 1-lane layout of release 1.2 failed hold after global routing on the AXI4 inputs of kao_dma (-31.7 ps at BC, -11.8 ps at WC). The early input budget now adds the smallest insertion delay of the clock tree, and the flow repairs hold with a 20 ps margin (see Synthesis and layout in the README). ``make pnr PNR_LANES=1 PNR_STOP=grt FLOW_CORES=4`` on the RTL of release 1.3 (commit d3960bb) has no negative slack at either corner after global routing (setup +62.8 ps at WC, hold +20.0 ps at BC), with no overflow and both grid checks passing. Its worst setup path runs from ``read_ptr_q`` of kao_commit to ``frm_tdata_o`` with the output budget, and the worst register-to-register path is +134.7 ps (``win_o`` of kao_window to ``cap_q`` of kao_sched). Detailed routing was not attempted, because it needs more memory than the machine's 24 GB, so no routed netlist of this release exists.
* The closure of release 1.3 ran on a machine that all its runs shared, with load averages of 13 to 28 on 8 cores. The two runs of ``make targets`` were stopped before their end, after 2 hours 39 minutes (mode clear, 19 of 132 simulations left) and 2 hours 20 minutes (correlated mode, 45 left), and ``kao_targets.py run --resume`` ran the rest into the same folders. Each simulation is fixed by its seeds, but the summaries therefore come from two processes each and their wall times do not measure the protocol. ``make synth`` gives +334.4 ps at WC, 34 ps above the 300 ps that every path must keep before placement, on the conditioning-store read of kao_relay_corr into the error log of kao_relay, with no wire delay.
* With correlated mode set on Y-correlated noise at p = 0.3 % the largest commit latency is 2,041 cycles in four of the six target 1 experiments (bb108 and hgp), against 1,452 with the mode clear, with no deadline or watermark cut. It is within the 4,264-cycle limit and the 2,132-cycle share, but its repeated value was not traced. At p = 1.5 % in the benefit protocol, deadline cuts ended 125 and 120 of the 10,400 windows of the memory-X and memory-Z experiments with the mode set, and none with the mode clear. These counts were taken from the status beats by a script that is not part of the repository. With the mode set in memory X the block failed 31 trials against 29 of the bit-exact model, which decodes without cuts, and the differing trials were not traced.
* ``blocks_escalation`` fails. With every window unconverged and host write latencies of 200 to 900 cycles, kao_dma writes one record at a time, so a context's next record meets its own queue slot still occupied and 5 to 7 records per block are dropped with room in the ring. The queue holds one record per context as planned, but a record is dropped when its slot is busy as well as when the ring is full, so the plan's rule that a record is dropped only when the ring is full holds only while the host takes each block's records faster than its windows commit.
* ``blocks_watermark`` fails on its own stimulus. Its burst at a 60-cycle round pace over 40 rounds never lifts block 2's fill above the watermark of 24, so the watermark priority between blocks is shown by the ``sched_blocks4`` unit test only.
* ``blocks_store_err`` fails. After a double error in a FIFO word of block 3, ECC_LOG holds an uncorrectable error of the best store of context 1 at word 32, which no window of block 0 reads as flagged. Its cause was not found.
* ``reset_mid_traffic`` still drives APB and its reset right after a rising edge of the clock with nonblocking assignments, because its reset inside an access needs that timing. Every other stimulus changes away from the active edge.
* The global ECC counters are not checked in the multi-block tests, so a spurious store error in a test without injection, such as the one ``blocks_store_err`` shows, would pass there.
* The grant of kao_sched is a find-first over the requests of its own cycle, with only the round-robin mask registered, and it drives the slot steering in the same cycle. Its timing at four blocks has not been measured by ``make synth``.
* The 4-block targets, the full-size synthesis at four blocks, the 2-block layout and the gate-level runs of this release have not been run yet. The figures of release 1.3 in these sections stand for the 1-block build only.
* With one block, kao_dma drops a second record of a basis while the first is still queued, where release 1.3 queued it in a shared two-record queue. The kao_dma unit case that fills the queue now draws its bases in a fixed order.
* The mutant rows of time-slicing run against the unit tests at four blocks, not the top-level tests, and no row was drawn in kao_top, whose routing of the shared units to the blocks is checked by the top-level tests only. The window proof runs at one block.
* The model accepts a cut flag on every all-zero window in correlated mode, also on one whose partner window does not exist and which therefore never waits for its delivery. Only ``corr_zero_token_cut`` checks that the window it cuts has a partner. That test finds the token wait from the frame stream and ``beat_o`` of kao_sched, and it relies on X window 11 of ``corr_late`` decoding for far longer than the 100 cycles that the test watches the wait. A change of the schedule that lets Z window 12 deliver before that fails the test.
* The SECDED proofs cover single and double errors in one segment at every segment width in use, and every single error in a word of two segments (72 bits). A double error spread over two segments of a wider word (the 144-bit FIFO word, for example) is checked only by the ``secded`` unit test, because the 128-bit proof did not finish within 900 s.
* The macro models of ``dv/unit/asap7`` have no ``flip`` task, so ``ram_asap7`` and ``msg_asap7`` run the protected stores without errors, and injection is tested in the behavioral build only.
* ``corr_stop_copy_wait``, ``corr_stop_partner_wait`` and ``corr_reset_copy`` find the waits and the copy from ``beat_o`` of kao_sched and from the frame stream, because the ports do not show the exchange. The reset of ``corr_reset_copy`` is taken to fall inside the copy from the 16-cycle delivery that the microarchitecture chapter gives, and nothing checks that it did. ``corr_copy_cut`` and the four other sweeps need a cut at a place that depends on timing, so a change of the schedule can move the cut to a later setting or out of the sweep, which fails the test.
* ``corr_full_rate`` measures 105.98 engine-active cycles per iteration over both windows against its budget of 106 (12,400 cycles for 234 iterations), so three more engine cycles in that run fail it.
* The store tests of correlated mode flip their word at the first beat of the injection pass that reads it, so a read that came a beat ahead of the pass would be missed. The exact read counts of ``corr_ecc_cond`` (2) and ``corr_ecc_prior`` (1) show that no read was missed on the column they took, which is column 0 of Z in ``corr_hgp``. The detected tests take a window whose partner runs no phase 2, to stay clear of the model's limit in the next item.
* The model takes a window flagged STORE_ERR to have sent a token, because its beats do not tell whether the error came before the end of phase 1. A window whose only error was in a later read (its commit read, for example) did send a copy, and a partner that ran phase 2 on it is reported as a mismatch.
* When a window arrives before its partner, the model runs the partner's phase 1 ahead without cuts. If the partner's phase 1 was cut and it still delivered a copy, the partner's own beats give a different copy and the check fails, although the block may be right. The model cannot predict that order from the beats alone.
* The line stores of kao_post are addressed by an engine-cycle counter that is not visible at the ports, so the tests check the store and the context of a line-store error but not its ECC_LOG address.
* ``store_err_line_post`` and ``store_err_line_msg`` cannot follow the line index, so they check only a lower bound of CNT_ECC_UNCORR and allow, but do not require, a flag on the windows with beats in flight. Their restore takes the write ports of the line-store wrappers to tell which words were rewritten during the flip.
