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
* The escalation ring. A write is placed in the slot after every published record and every earlier write still unanswered at its address handshake, leaving out records broken in the queue. A write whose address handshake comes no later than an error response is ignored. No write may start before the ignored writes are answered, and their records must be written again first, in order and word for word. The failed record is never written again. CNT_ESCALATIONS and ESC_PROD count published records only.
* Every window with the deadline flag must end no more than 2 cycles before its deadline, as given in the decoding chapter. The check takes the earliest reference that the block can use, the final number of later windows and the record allowance of the mode in which the window ahead ended, so it is a lower bound only. Tests that change DEADLINE during a run are checked against the lower of the two values.
* In debug mode, every unconverged window that is not the last of its basis must forward the residual that its correction beats, its detectors and the code give. The scoreboard compares it with the residual that the model adds to the next window. The detectors of the window's own first round are taken from the model, because they hold the patch and forward of the window before it.

The NumPy tools in ``dv/py`` build bivariate-bicycle codes ([[72,12,6]] and [[108,8,10]]) and a hypergraph-product code from cyclic shifts, the space-time phenomenological detector error model, a full-size synthetic quasi-cyclic model (Z = 64, 2 rows of 24 entries per round), images with their CRC and deliberately faulty images, and the stimulus from fixed seeds. ``dv/py/gen_cases.py`` regenerates every case in ``dv/tests/cases``.

Test plan
---------

``make test`` runs every test below with a fixed named seed. Unit tests cover the shifter, the RAM wrappers (behavioral and macro models), kao_cnu (against an independent model), kao_msg (behavioral and macro models, against a word model), kao_ingress, kao_window, kao_csr, kao_dma, kao_commit, kao_conv, kao_post, kao_sched and kao_relay. The unit test ``model_check`` builds the model's case runner (``dv/model/kao_model_run.sv``) and runs ``dv/py/check_model.py``, which compares the reference model with a second bit-exact decoder in NumPy on every case of ``dv/tests/cases``, the committed decisions and forwarded residuals included, and checks the model's verdict on each faulty image against the one the generator expects. It passes only if the script ends without error and its last line counts every case folder as passed, so a missing NumPy, a crash, an output that cannot be read or a case left out fails it.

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
     - Write error responses, a full ring, long host latency, records compared with the model. After an error response the writes still in flight must be ignored and their records written again from the failed record's slot
   * - ``esc_queue_ecc``
     - ``bb72_x`` with DEADLINE 1 and the host holding its writes. One detector bit is flipped in round 5 of the first queued record in the escalation queue RAM (word 5). The record must reach the ring intact and be published. CNT_ECC_CORR must be 1, ECC_LOG must hold a corrected ESC_QUEUE error at address 5, and IRQ_STATUS.ECC_CORR must be set
   * - ``esc_queue_uncorr``
     - The same with two bits of one segment. The record must be written but not published, and the next record must be written to the same slot. The record counts as a drop of block 0. CNT_ECC_UNCORR must be 1, ECC_LOG must hold an uncorrectable ESC_QUEUE error at address 5, and IRQ_STATUS.STORE_ERR must be set
   * - ``esc_queue_fill``
     - ``bb72_120`` with DEADLINE 1. The host holds its writes until two more windows than the queue holds have escalated, so the queue fills and drops records while the ring has room. The host then answers after 500 to 900 cycles with SLVERR on write 1. At least two writes must be in flight at that response, and STATUS.DMA_ERR must be set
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
   * - ``empty_layer_msg``
     - The case of the same name in debug mode, loaded right after reset. X has one beat in row 0 with the entry (1, 0, 0, 0), so the round-0 layer of every window has every edge masked, and Z has no beat. The leg limit is 1 and the leg-0 cap 2. X window 0 must run every leg to its cap without a solution, every beat must match the model, no window may carry STORE_ERR, CNT_ECC_CORR, CNT_ECC_UNCORR and ECC_LOG must read 0, and IRQ_STATUS.STORE_ERR must be clear
   * - ``empty_layer_msg_cap6``
     - The same with a leg-0 cap of 6, so every X window runs six iterations
   * - ``empty_row_msg``
     - The case of the same name, run and checked as ``empty_layer_msg``. Row 0 of X has one beat that holds no valid entry, so none of its layers has an edge in any round, and row 1 has one beat with the entry (0, 0, 0, 0). Z has no beat. The readout round is 3, so X has a single window of 4 rounds, and each of its iterations is the four layers of row 0 followed by the four one-column layers of row 1. The detectors of row 0 are random in every round. The leg limit is 2 with caps of 4 and 3, so X window 0 must report 2 legs and 7 iterations
   * - ``stop_latency_sweep``
     - Runs of block 0 on the ``bb72_x`` image, each with all-zero syndrome rounds 0 to 7, no readout beat and no last-round flag. STOP takes effect d cycles after the Z beat of round 7, with d from 0 to 40 in one run each. The sweep is made twice, once with the runs following one another from a single reset and once with a reset before every run. CNT_MAX_LATENCY must lie within 2 cycles of the largest latency from a window's deadline reference to its commit, which is taken as 3 cycles before its first frame beat when no record is ahead and bounded by the record ahead otherwise
   * - ``stop_last_round_read``
     - Runs of 2 to 9 all-zero syndrome rounds with no readout beat and no last-round flag, spread over every block. STOP is written and the next access, whose setup phase is in the cycle after the STOP's access phase, reads LAST_ROUND of the bank, which must hold the last round of X and Z that STOP set, or STATUS, which must read DRAINING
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
   * - ``corr_cut_no_phase2``
     - ``corr_bb72`` with Lambda 24 on every column lane, Lambda1 drawn from 10 to 24, two to four legs with caps of 3 to 10, a phase-2 cap of 2 to 10 and one solution, in debug mode, on a 40-round stream that the test draws with Y faults on the paired columns (0.3 % per lane and round) and single faults on the other columns (0.2 %). In every other run one basis takes the single rate times 0, 1 or 6 in each group of four rounds, and the pace is 200 or 320 cycles. Within 40 cycles of each start of a phase 1 of block 0, DEADLINE is written to a value from 50 to 500 and, 5 to 100 cycles later, back to 3,420. Every beat must match the model, and CNT_CORR_LEGS and CNT_CORR_WINS must equal its counts. At least one window must have its phase 1 ended by the deadline while its partner, which offers a copy and is not cut before its delivery, ends its own phase 1 later (taken from ``beat_o`` of kao_sched). Up to eight draws are run until one holds such a window, and the test fails when none does
   * - ``corr_wmark_no_phase2``
     - The same image and checks without DEADLINE writes, on denser streams (0.6 % for both rates, with the bursts), in four runs at FIFO_WMARK 0 to 3 and paces of 160 to 240 cycles, then in four runs at FIFO_WMARK 8 and paces of 120 to 160 cycles in which FIFO_WMARK is written to 0 for 5 to 100 cycles after a restart leg of block 0 starts while a FIFO holds a round. At least one window must have a restart leg of its phase 1 cut by the watermark while its partner, which offers a copy, ends its phase 1 later and then starts phase 2 or ends without a cut. The test fails when no run holds one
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
     - A 240-round stream with the mode set and Y-correlated noise at p = 0.6 %, made at test time by ``kao_stim.py --correlated 10`` on bb72 (memory basis Z) and hgp (memory basis X), in the operating and the debug mode. Every window must match the model to the end of the run, and CNT_CORR_LEGS and CNT_CORR_WINS must be above 0

The 18 unit tests of ``dv/tests.mk`` are listed below, and the 13 tests at four blocks under Time-sliced code blocks. Each builds its own testbench and runs with ``SEED`` (1 by default). The 151 top-level entries (150 tests, and ``backpressure_1004``, which runs ``backpressure`` on a stream of its own) share one testbench build, and each has a fixed seed of its own in ``TOP_SEEDS``.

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

``relay`` also checks that the read of a skipped window before the first selection of its context since reset is not checked. After a reset it flips a double error into store 0 of context 0, which no pass has written since, skips a window and expects no report. ``relay_blocks4`` does the same for context 3, and after a selection of context 3 it expects the skipped window's read of a flipped best word to be reported with context 3.

The steady-state rate of 96 cycles per iteration (3-beat layers, both contexts of one block, no idle issue cycle) is checked by the kao_sched unit test and at the top level by ``full_size_rate``. Iteration starts are taken from ``beat_o`` of kao_sched (``valid``, kind ``BeatLayer``, ``first`` and ``iter_first``), which ``watermark_leg`` and ``mixed_beats_z`` also watch.

``make -f dv/tests.mk soak SOAK_SEEDS="..." SOAK_TESTS="..."`` runs top-level tests with seeds other than their own, outside CI. A test that takes a generated case (``long_run``, ``long_run_debug``, ``cascade_stream``, ``backpressure`` and ``nostall_overflow``) then gets a stream that ``kao_stim.py`` makes with the same seed. A fixed entry must not take seeds 1001 and 1002, because they belong to the target protocol, whose seed check must stay clean.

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

``model_selftest`` checks the exchange and phase 2 on a one-lane code worked by hand. The case runner prints the end of correlated mode of every window, so you can compare a case with the ``phase2_x`` and ``phase2_z`` lines of its notes.

Store parity in the unit tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``post`` and ``msg`` flip stored words through the ``flip`` backdoor and predict every ``ecc_o`` report and ``store_err_o`` pulse from their own model of the word layout and the read schedule (see Parity of the engine stores in the microarchitecture chapter). ``post`` runs configurations 0, 2, 4 and 6 clean and fails on any report there. In configurations 1, 3 and 5 it flips one or two of the bank words that the next job reads, either a parity bit, a data bit in a lane below Z, or a data bit together with the parity bit of its segment, which parity cannot see. It also flips one bit of the line-store words of a beat after their write, a parity bit or a data bit of a slot without a valid entry, and checks that these flips flag no context when the beat's write-back is dropped. A data flip enters the reference posteriors, so the existing checks show that the data path takes the word as read. ``msg`` runs 5,000 clean cycles and then flips one to three bits of a random word, or a data bit with the parity bit of its lane, about every 40 cycles, also across its reset. It drives a random ``iter_tag`` on every beat and checks the tag that goes with each ``store_err_o`` pulse. At both of its resets it leaves a word with a failing parity bit in the store's read register and fails on any report before the first read after the release. ``msg_asap7`` runs clean on the macro models and checks that the store has 67 tiles and 5 control copies. ``sched`` (its test 13) pulses ``msg_store_err_i`` 3 cycles after the first beat of every layer of one planned iteration, with that beat's ``iter_tag``, and drives ``drop_i`` as kao_conv does. It expects the window flag exactly when that iteration ran and is not abandoned in its own plan, where every iteration after the converged one of a leg is abandoned. It covers every iteration of a leg 0 that converges in its third iteration, in each context, a restart leg and a leg that ends unconverged, and it fails unless some pulses waited for the verdict ahead of them and some abandoned pulses came before and after the converged verdict.

FIFO level in long_run
~~~~~~~~~~~~~~~~~~~~~~

A round may wait in the detector FIFO while a window decodes. Round ``r`` from 8 on also loads into the buffer that window ``floor(r / 4) - 2`` of its basis holds until its release, so it cannot leave before that window has committed. ``long_run`` keeps every FIFO_LEVEL sample with its cycles and judges it once the run is over, per basis, against two bounds:

* The level must count at least every round held back in this way. A window is taken to hold its buffer when its status beat left more than 32 consumer-ready cycles after the sample, because a beat already in the 16-beat output FIFO leaves within fewer.
* The level must not exceed the rounds taken less those whose buffer has been free for 128 cycles, and never 64. A buffer counts as free from the last frame beat of its window, or from the write of the window's escalation record when that comes later.

After the drain FIFO_LEVEL must read 0, and STATUS.OVERFLOW, SEQ_ERR and HALTED must be clear. The 128 cycles are a limit of the testbench, because the specification gives no time for loading a round into a free buffer.

Time-sliced code blocks
~~~~~~~~~~~~~~~~~~~~~~~

The top-level testbench builds with ``TB_BLOCKS`` blocks (4 by default, passed to the RTL as ``KAO_BLOCKS``). Each block has its own stream source, frame consumer, scoreboard, reference model and control-system model, and the existing tests run on block 0 alone with the other blocks idle. ``block_check`` compares every beat of a block with its own model and its counters with the testbench's counts over that block's run, and ``blocks_check_global`` checks the shared ring, the global counters, VERSION, the absent banks and the interrupt summary bits. ``dv/py/kao_stim.py --blocks N --seed S`` draws one stream per block from the seed sequence ``(S, b)`` and writes every block's seed beside its case. Every stimulus, including the host memory's responses and the frame TREADY, changes on the falling edge of the clock. Clocking-block outputs are not used, because Verilator 5.052 drops the second of two drives of one signal made through them in consecutive cycles. The reset tests (``reset_mid_traffic``, ``blocks_reset`` and ``corr_reset_copy``) also drive APB through the falling-edge driver and sample through the clocking block. Some tests drive at other times on purpose. The settle tests of ``dv/tests/cfg_settle.sv`` drive a quarter period after the rising edge, and the other tests of ``dv/tests/corr_timing.sv`` and ``round0_before_run`` drive at random times within the cycle.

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
     - Two bursts of hard windows lift the FIFO fill of block 2 above a watermark of 24. In the first, the block's consumer is held, and the windows of the other blocks must run the restart legs of the model's natural run with no watermark cut. In the second, block 2 gets no grant priority above the watermark. Its share of the engine cycles above the watermark may exceed its share in an equal time after it by at most 20 points, and its fill must fall back before it takes its next round
   * - ``blocks_latency``
     - Every block busy on the full-size image with random syndromes. Every window of every block commits within 4,264 cycles of its last round, measured to its last frame beat
   * - ``blocks_wmark_zero``
     - Full-size image with random detectors, every leg cap at 63, a watermark of 0 and no ring. Blocks 1 to 3 start up to 300 cycles apart on 24 rounds each, and block 0 starts 5,000 cycles later on 10 rounds with its readout beat 613 cycles after its last syndrome round. Every window commits within 4,264 cycles of its deadline reference, and a window cut by its deadline commits within 231 + 156 (k - 1) cycles of the deadline. The testbench computes the deadline and ``k`` from the RUN and STOP writes and the beats at the ports
   * - ``blocks_wmark_stagger``
     - The checks of ``blocks_wmark_zero`` with a watermark of 1 and two to four blocks, drawn from the seed with their order, their spacing of up to 2,000 cycles and 12 to 18 rounds each
   * - ``blocks_rate``
     - Every context busy on the full-size image. Iteration starts of a context are 48 cycles per busy context apart, and the engine takes at most 53 engine-active cycles per window iteration. An interval between two iteration starts of a context is checked only when every context that issued in it issued exactly one whole iteration (48 beats), because a context that issued part of one was not requesting for the whole interval
   * - ``blocks_escalation``
     - Windows of every context that do not converge, with a host that answers writes after 200 to 900 cycles and a ring of 256 slots. No record may be dropped. The ring is read back from host memory, and the slots of each context must hold exactly its escalated windows, in window order, under its own block index, as the model writes them
   * - ``blocks_load_refused``
     - LOAD while block 3 runs sets the global CMD_ERR, leaves CFG_STATUS unchanged and reads nothing, and the registers that moved to the banks answer PSLVERR in the global map
   * - ``blocks_store_err``
     - A double error in block 3's FIFO flags only block 3's window, and ECC_LOG gives store FIFO and context 6
   * - ``blocks_reset``
     - A reset in the middle of an APB write with every block decoding, every bank at its reset value afterwards, and a full run after it
   * - ``smoke_bb72_x_block3``
     - ``smoke_bb72_x`` on block 3 alone

At the end of every multi-block test, CNT_ECC_CORR and CNT_ECC_UNCORR must be 0, ECC_LOG must not be valid, and the global ECC_CORR and STORE_ERR interrupt bits must be clear. The exception is ``blocks_store_err``, which expects two uncorrectable FIFO reads.

``make test-blocks1`` builds the top-level testbench with one block in ``build/test/blocks1`` and runs eight existing tests on it (``smoke_bb72_x``, ``full_size_rate``, ``last_windows_deadline``, ``dma_errors``, ``store_err_fifo``, ``corr_bb72``, ``blocks_staggered`` and ``blocks_load_refused``). ``make ci`` runs it after coverage in the coverage lane, and you can change the list with ``BLOCKS1_TESTS``. The whole suite can run at one block with ``make test TB_BLOCKS=1``. The ``blocks_*`` tests then run on block 0, so ``blocks_same_stream`` and ``blocks_consumer_stall`` have no other block to compare with.

The unit tests ``sched_blocks4``, ``post_blocks4``, ``msg_blocks4``, ``msg_asap7_blocks4``, ``conv_blocks4``, ``cnu_blocks4``, ``relay_blocks4``, ``commit_blocks4``, ``dma_blocks4``, ``csr_blocks4``, ``csr_settle_blocks4``, ``window_blocks4`` and ``ingress_blocks4`` build their benches at four blocks. Beyond the cases of one block, they check the grant order over 4, 6 and 8 busy contexts, the fairness bound, iteration starts 192, 288 and 384 cycles apart on the full-size table, the round-robin turn of a block above the watermark, a RUN or DEBUG of one block leaving the others unchanged, the store regions of interleaved contexts, the SRAM access count of each block, ``ecc_o.ctx``, a stalled frame consumer of one block, the slot-free gate of the commit read, sixteen escalation records from eight contexts with a slow host and as many writes outstanding with the ring slot of each, an error response in a pipelined group with the later records written again from the producer slot, drops on a full queue and on a full ring with records in flight, drops counted per block, corrected and uncorrectable queue errors, the register banks, LOAD refused while a block runs or the engine is busy, the summary bits and the deadline budget of 160 cycles less per further running block.

Cover points
------------

``make coverage`` reads the cover points of the test plan from Verilator's coverage database. Every point of every item below must be hit, and a point of a unit that exists once per block counts over every block. The plan table ``PLAN`` in ``dv/coverage/kao_cov_report.py`` names the points of each item.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Plan item
     - Cover points
   * - Layer lengths and pass kinds for both contexts
     - Every layer length (1 to 4 beats) and every pass kind (injection, solution, capture) issued in each basis
   * - X/Z layer alternation with both contexts ready
     - A switch from X to Z and one from Z to X
   * - Scoreboard stall
     - A scoreboard stall
   * - Merge of a repeated column
     - A merge of a repeated column in kao_post
   * - min1 equal to min2, ``|Q|`` clipped and saturated
     - min1 equal to min2 in a lane, and ``|Q|`` clipped and saturated
   * - Window outcomes, restart leg and solution selection
     - Converged, unconverged, skipped, watermark cut and deadline cut windows, a restart leg, a second solution that wins and one that loses a tie
   * - Commit choice of a window without a solution
     - The fallback committed after a later leg that completed without beating it and after a cut restart leg, the capture of a last leg that beat the fallback, and the capture of the final posterior after a cut leg 0
   * - Residual forward
     - A forwarding window in each basis, a forward out of a first window whose round 0 has no detectors, and a forward walk into the final window of the basis
   * - Last round from the flag, and a stream without it
     - The other basis taking its last round from the last-round flag, and a stream without the flag whose readout beat or STOP sets that last round
   * - Watermark crossing during a restart leg
     - The watermark crossing of a block while one of its contexts runs a restart leg
   * - Window ending at the last round, of each length
     - A window ending at the last round, of each length from 1 to 8 rounds (the final window holds 1 to 4, the one before it 5 to 8)
   * - FIFO full, overflow and sequence errors
     - FIFO full, overflow, a beat after the readout, the sequence errors of the round, basis, TLAST and ``final`` rules, and the three rules of the last-round flag
   * - Image error codes
     - Every image error code
   * - Store checks, corrected per SECDED store and detected per store
     - A corrected read in each SECDED store (detector FIFO, solution stores, prior, strength and observable-mask tables) and a detected error in every protected store, the posterior banks, the two line stores and the message store included. A solution-store report always names the best store, so the candidate store has no point of its own
   * - Correlated mode: every end of a phase 2, as the reference model reads it
     - Lower weight, weight not lower, rescue, cap and cut (``u_cov_corr``, bound in kao_top and fed from the scoreboard)
   * - Correlated mode: every reason for no phase 2, as the reference model reads it
     - Mode clear, an all-zero window, a flagged window, a token from an all-zero partner, from a D1 with no set paired column and from a flagged partner, no partner, a cut partner, the watermark and the deadline
   * - Correlated mode: an all-zero window cut in its token wait
     - ``SkipAllZeroCut``
   * - Escalation records
     - A record written, a record dropped on a full queue and one on a full ring, a write error, a write error with several writes in flight, a response ignored after an error, a record that met an uncorrectable queue word and is dropped, a corrected queue read, a full queue and two or more writes in flight
   * - Several blocks sharing the engine
     - A grant that passes over eligible contexts of other blocks and one that wraps to a lower context, beats of two blocks back to back in kao_post, a selection and a correlated copy in every block, a deadline cut under a budget shared with other blocks, an escalation record held back until its grant, and a record started by every block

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

Only ``WLastOnLastBeat`` has been shown to fire on a planted fault (WLAST tied low, which ``dma_errors`` caught).

Results
-------

The verdicts of release 1.4 are listed below with the command that gives each. The figures of the release are in the Measured results table of the README, and the figures of earlier releases in the release notes.

.. list-table::
   :header-rows: 1
   :widths: 35 25 40

   * - Check
     - Command
     - Release 1.4
   * - Lint at 1 and 4 blocks
     - ``make lint``
     - Pass in a rehearsal of ``bash .ci/run`` on commit b1350fa
   * - Elaboration at 1 and 4 blocks
     - ``make elab``
     - Pass in a rehearsal of ``bash .ci/run`` on commit b1350fa
   * - Unit tests at 1 and 4 blocks, ``model_selftest`` and ``model_check``
     - ``make test-unit``
     - Pass in a rehearsal of ``bash .ci/run`` on commit b1350fa, 32 of 32, ``model_check`` 85 of 85 cases
   * - Top-level tests at 4 blocks
     - ``make coverage`` (``make test`` outside CI)
     - Pass in a rehearsal of ``bash .ci/run`` on commit b1350fa, 149 of 150 entries with assertions on, and ``corr_wmark_no_phase2`` failing as a listed known issue
   * - Top-level tests at 1 block
     - ``make test TB_BLOCKS=1``
     - 136 of the 139 entries passed in one run on commit a91b047. ``blocks_rate`` failed on its own interval filter, and ``blocks_escalation`` and ``blocks_store_err`` on the escalation drop and the unchecked best-store read. The filter and the read have been fixed since
   * - Top-level tests on the 1-block build in CI
     - ``make test-blocks1``
     - Pass in a rehearsal of ``bash .ci/run`` on commit b1350fa, 8 of 8
   * - Gate-level parts on the RTL at 2 blocks
     - ``make gate GATE_STAGES=rtl PNR_LANES=1 PNR_BLOCKS=2``
     - All pass on commit 34bc027. The reset from X passes. The operating run gives 62 beats per block (30 of X and 32 of Z) equal to the model, with CNT_WINDOWS 13 in each bank. The debug-mode run gives 1,238 beats per block, the correlated run gives CNT_CORR_LEGS 2 and CNT_CORR_WINS 2 in each bank as the model does, and ``long_run`` passes in Verilator. The correlated run also passes on the netlist after global routing of that commit. On commit a91b047 all parts passed at 1 block on ``lanes1``, and three faults planted by hand in a scratch copy of the testbench (a flipped expected beat, swapped streams and TLAST forced low) each made the run fail
   * - Proofs
     - ``make formal``
     - 17 of 17 in a rehearsal of ``bash .ci/run`` on commit 30c9f7e, on a machine that also ran gate-level runs and test builds. ``dma_progress`` passed in 384 s with ABC's bmc3, and the longest proof, ``secded_64``, took 457 s
   * - Mutant rows
     - ``make mutants``
     - Pass in a rehearsal of ``bash .ci/run`` on commit b1350fa, 102 of 102 rows: 93 killed, 7 proved equivalent by eqy, 2 waived

Coverage
~~~~~~~~

``make coverage`` builds the top-level testbench with line, branch and cover-point counters, with assertions on, and runs every top-level test on it with its own seed. Each test gets its verdict there exactly as in ``make test``, and a test listed in ``dv/known_issues.txt`` is reported without failing the target, so ``make ci`` runs the top-level tests in this build and eight of them again at one block (``make test-blocks1``). The databases of the passing tests are merged. The target requires 90 % of the RTL's lines and of its branches, after the exclusions in ``dv/coverage/exclusions.txt`` (each with its reason), and a hit on every cover point of the test plan. The functions of ``kao_pkg`` and ``kao_post_pkg`` are not counted, because Verilator puts no coverage points in package functions, and the report names both files. The ``flip`` task of the RAM models counts as RTL lines, although only the unit tests call it.

Mutants
~~~~~~~

The mutant table ``dv/mutants/table.tsv`` holds 102 one-line RTL faults, numbered 1 to 114, 50 in control logic and 52 in the datapath. ``dv/mutants/draw.py`` draws their lines with ``shuf`` across the units and picks each fault from a fixed list of operators. Each row gives the line's old and new text and the test that must catch it. A row is committed before it first runs, and it leaves the table only when its line is gone or it no longer builds. After an edit moves drawn lines unchanged, ``dv/mutants/run.py --follow`` updates their file and line numbers. A row whose line is rewritten is moved by hand to the new line with the same operator.

``make mutants`` first checks that the old text of every row is still in its file, reuses the verdict of each named test from the same ``make ci`` run (or runs it once without a mutant), and then applies each mutant to a copy of the tree and runs its test, ``JOBS`` at a time, with the C++ objects cached by ccache. Only a failing test kills a mutant, the testbench's cycle watchdog included. A build error, old text that is gone or found more than once, and the wall-clock limit of 1,800 s are not kills, and they fail the target like a survivor. A survivor passes only with a waiver and its reason in the table, and at most two rows can be waived. A row can instead name an eqy proof that its mutant is equivalent. ``dv/mutants/run.py --only 12,34`` runs chosen rows.

.. list-table:: Draws of the mutant table
   :header-rows: 1
   :widths: 15 85

   * - Rows
     - Lines drawn from
   * - 1 to 30
     - Every unit, in the first draw
   * - 31 to 34
     - The split units, in place of rows 7, 10, 17 and 27, whose lines the splits rewrote (``draw.py --count 4 --seed 20261221``)
   * - 35 to 42
     - The best hard decision, the residual forward and the last-round flag (``draw.py --since 483c7fd --count 8``)
   * - 43 to 48
     - The early line-store controls of kao_post, the column-set walk of kao_sched_steer and the per-slot table writes of the image checker (``draw.py --since d602327 --count 6 --seed 15``)
   * - 49 to 58
     - The frame records per basis, the DEBUG sample and the settle hold of CFG_DONE, with two named lines of the hold (``draw.py --since ae0b0a8 --count 8 --line rtl/kao_sched_steer.sv:226 --line rtl/kao_csr_loader.sv:121``)
   * - 59
     - The named line where a leg that ends before the window's natural end samples the deadline (``draw.py --count 0 --line rtl/kao_sched.sv:674``)
   * - 60 to 80
     - Store protection
   * - 81 and 82
     - The drop of the flag of a message read made by an abandoned iteration, with its filter as a named line (``draw.py --since 109cd85 --count 1 --line rtl/kao_sched.sv:486``)
   * - 83 to 90
     - Correlated mode
   * - 91 to 114
     - Time-slicing, 12 in control logic and 12 in the datapath (``draw.py --since b191217 --count 24 --seed 34``), run against the four-block unit tests

Rows 7, 10, 17 and 27 left the table when the unit splits rewrote their lines, rows 52 and 53 when the store error logic changed the record close of kao_commit and the unused-input sink of kao_csr, and rows 8, 15, 28, 42, 44 and 49 when time-slicing removed their lines.

.. list-table:: Rows proved equivalent or waived
   :header-rows: 1
   :widths: 8 32 60

   * - Row
     - Fault
     - Verdict
   * - 5
     - kao_window, ``<`` to ``<=`` in a wrap-safe round compare
     - Waived. The two operators differ only when the difference equals half the round range, and the k-induction proof of kao_window shows that it never does (``free_compare``)
   * - 32
     - kao_cnu, reset value of ``acc_valid_q``
     - Equivalent by ``dv/mutants/kao_cnu.eqy`` at 2 lanes
   * - 34
     - kao_dma, reset value of ``abort_q``
     - Equivalent by ``dv/mutants/kao_dma.eqy`` at 2 lanes, which assumes, as every AXI4 subordinate must, that no read beat arrives before the first read address handshake
   * - 55
     - kao_csr_loader, reset value of ``update_q``
     - Equivalent at the outputs of kao_sched_steer, the only consumer of the update. The extra update in the first cycle after reset meets the steering in its reset state and changes none of its outputs. ``dv/mutants/kao_csr_loader.eqy`` joins the loader to the steering through ``kao_csr_loader_env.sv``, with the parser and the image checker as the same black boxes in both designs
   * - 62
     - kao_window_patch, reset value of ``select_full_q``
     - Equivalent by ``dv/mutants/kao_window_patch.eqy`` at 2 lanes. The flag is read only while ``select_valid_q`` is set, and every walk step that sets ``select_valid_q`` also loads the flag
   * - 84
     - kao_sched, capture bit set instead of cleared when phase 2 starts
     - Waived. Phase 2 reads the bit only in ``PhasePass``, which it enters only on a converged verdict that clears the bit, and the take of the next window clears the whole context state. An eqy proof over kao_sched was stopped unfinished
   * - 89
     - kao_sched_corr, ``<`` to ``<=`` in the minimum of the shared rounds
     - Equivalent by ``dv/mutants/kao_sched_corr.eqy`` at full size, because both sides of the minimum are the same value when they are equal
   * - 99
     - kao_sched_corr, ``&&`` to ``||`` in a property of the FORMAL block
     - Equivalent by ``dv/mutants/kao_sched_corr.eqy``, because simulation does not build that block
   * - 108
     - kao_window, ``>`` to ``>=`` in the clipped allowance
     - Equivalent by ``dv/mutants/kao_window.eqy`` at 2 lanes, because equal operands give the same clipped value

Several rows needed a test of their own before their first test could kill them:

* Row 59 is caught by test 12 of ``sched``, which raises the deadline, the watermark or both at the end of a leg in 24 cases and checks the window flags, legs and iterations against the cut rules of the decoding chapter. The cuts are raised once the converged verdict is seen, or once the last iteration under the cap has started, so they cut no iteration.
* Row 65 (kao_msg, reset value of ``data_valid_q``) is caught by ``msg``, which writes a word, flips its lane 0 parity bit and reads it while the reset is held, at the first reset and at the mid-traffic reset, and then requires no report and no ``store_err_o`` pulse before the first real read.
* Row 83 is caught by ``sched``, which requires the next result of a context to rise at least 3 cycles after the last beat of a phase-2 pass on ``beat_o``. Its test 23 raises the deadline of X on beat 6 of the 12 beats of a phase-2 injection pass, so the first iteration boundary cuts the leg while the pass still issues.
* Row 112 is caught by the kao_csr test, which reads every counter at reset, and rows 103, 104 and 110 by the assertions ``ClearArmedByLoad``, ``PassStageAfterBeat`` and ``ReadFlagsClearInReset``.

Row 45 falls in the decode that checks the walked column sets in simulation (``SetsSettled``), not in the design, so its kill shows only that the kao_sched unit test runs that check.

Formal proofs
~~~~~~~~~~~~~

``make formal`` runs every proof file ``formal/kao_*.sby``, each with a limit of 900 s, and reports a proof in BMC mode as bounded only, with its depth. The Formal proofs guide of the ``formal`` folder describes each harness and lists the proved properties that have no concurrent SVA counterpart yet. The eqy proofs of the mutant rows run in ``make mutants``, not in ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 16 18 18 48

   * - Proof
     - Mode and depth
     - Size
     - Property
   * - ``post_fifo``
     - k-induction, 16
     - 2 lanes
     - The R_new FIFO of kao_post
   * - ``ingress``
     - k-induction, 12
     - 2 lanes, 8 rounds
     - The detector FIFO of kao_ingress
   * - ``dma``
     - k-induction, 24
     - 
     - The AXI4 rules of kao_dma
   * - ``dma_progress``
     - BMC, 60
     - 
     - The write progress of kao_dma: a filled record's AWVALID follows within 40 cycles, with pipelined responses and write errors
   * - ``window``
     - k-induction, 3
     - 2 lanes, one block, 64-round FIFO
     - Buffer ownership and the buffer release order of kao_window
   * - ``secded_short``
     - k-induction, 1
     - 2, 4, 6, 8, 12, 16 and 32 data bits
     - A clean word passes with no flag, every single error in a data or check bit is corrected, and every double error is reported as uncorrectable
   * - ``secded_48``, ``secded_64``
     - BMC, 56 and 73
     - 48 and 64 data bits
     - The same. The runs step through every pair of flipped bits and are therefore complete
   * - ``secded_word``
     - k-induction, 1
     - 72 bits in two segments
     - The clean word and every single error
   * - ``parity``
     - k-induction, 1
     - Posterior, line and message store shapes
     - kao_parity flags every single error in its own segment and no clean word
   * - ``corr``
     - k-induction, 24
     - 2 lanes
     - A conditioning store is never written while it holds a copy that its window may still read, and it holds the copy of its own window through phase 2. A window gets ``xchg_done`` only in its delivery wait and at most once, and a due delivery arrives within 16 cycles of the start of its wait
   * - ``corr_read``
     - k-induction, 32
     - 2 lanes
     - No copy writes a conditioning store in a cycle in which a phase-2 beat of its context reads it
   * - ``arb_2``, ``arb_4``, ``arb_8``
     - k-induction, 6, 8 and 12
     - 2, 4 and 8 requesters
     - The grant of ``kao_sched_arb`` is one-hot and within the requests, and a requester that keeps its request is granted within ``Requesters - 1`` grants to others
   * - ``region``
     - k-induction, 20
     - 2 blocks, 2 lanes
     - kao_post, kao_cnu and kao_msg with free beats. Every bank read and message read lies in the region of its beat's context, and every bank write and message write in the region of the context issued ``W`` and 9 cycles earlier
   * - ``relay_region``
     - k-induction, 4
     - 2 blocks
     - The same for the solution and conditioning stores of kao_relay, without the column-address check, which needs the scheduler's rule that a write never meets a read

A delivery of correlated mode is due while the sender waits in ``PhaseDeliver``, its partner window exists and has not committed, and the receiving context holds no delivery that its window still needs. With the 16-cycle bound of ``corr``, every window that is not cut and has a partner delivers exactly one copy or token. The bound is tight, because 15 cycles fail. The harness of ``corr`` and ``corr_read`` joins kao_sched_corr and kao_relay_corr and steps both contexts as kao_sched does, so kao_sched itself is not part of it. In simulation the same properties are checked by ``WriteHeldStore`` and ``WriteMeetsRead`` in kao_relay_corr, ``ReqIntoHeldSlot`` in kao_sched_corr, and ``DeliverOnce``, ``DeliveredOrExcused`` and ``Phase2OnCopy`` in kao_sched. The 16-cycle bound has no RTL assertion.

Three design faults were found by the proofs, and no top-level test reaches any of them:

* A release that arrived while the previous buffer of the basis still waited to return (behind its escalation record) overwrote that return. kao_window now holds the next offer until the return is done.
* A fetch start in the cycle of a burst launch counted a burst that was never issued. kao_dma now suppresses that launch.
* A phase 2 cut at its first boundary could commit while its injection pass still issued, so a copy could write the conditioning store under a phase-2 read. kao_sched now holds that result until the pass has reached kao_relay.

Gate-level runs
~~~~~~~~~~~~~~~

``make gate`` runs the synthesized top that ``make pnr`` writes, or the netlists of a whole-top layout (``PNR_SCOPE=top``), on the case ``lanes<PNR_LANES>``, or ``lanes<PNR_LANES>_b<PNR_BLOCKS>`` with more than one block, in up to three parts. The classes of the top-level testbench do not compile in Icarus Verilog, so the top-level test (``GATE_TEST``) runs on the netlist in Verilator, which starts from random values instead of X. Icarus then runs two testbenches of its own on the same netlist, both started from X. ``syn/kao_gate_reset_tb.sv`` holds every input idle and checks that the control outputs are known after the reset. ``syn/kao_gate_run_tb.sv`` loads the image of the case, runs its stream at one round every 533 cycles with the escalation ring off, stops and waits for the drain. It compares every frame beat with the frames of the bit-exact model (``dv/py/kao_decode.py``), and checks the control outputs in every cycle after the release. A window cut by the watermark or the deadline fails the run, because the model cannot predict it.

The 2-block top, the default of ``make pnr`` and ``make gate``, runs the case ``lanes1_b2``. It holds the image of ``lanes1`` and one stream per block under ``block0/`` and ``block1/``, drawn from the seeds that ``kao_stim.py`` derives from stream seed 346 and the block index. Block 0 is repeated in the case folder, which keeps the folder an ordinary case for one block. ``gen_cases.py`` checks at every run that each stream converges in every window within 5 iterations and decodes at least two windows per basis, and that no two blocks share a stream. The stream seed of ``lanes1_b2`` (801) keeps the long windows of the two blocks in different rounds and out of the last two windows of each basis. Seeds 57 and 217 gave deadline cuts on the RTL, because a window's budget is 160 cycles shorter while two blocks run.

``kao_gate_run_tb`` first checks that VERSION gives the block count of the build. It then loads the image once, sets RUN in the bank of every block and plays each block's stream from that block's RUN. It stops each block after its last beat and waits for DRAINED in each bank. Every frame beat and its TLAST are compared with the frames that ``kao_decode.py`` writes for that block's stream, and CNT_CORR_LEGS and CNT_CORR_WINS of each bank must equal the model. With ``GATE_CORR=10``, ``syn/kao_gate_corr.py`` draws a Y-correlated stream for each block, and each block must commit a phase-2 decision. The Verilator test drives block 0 and leaves block 1 idle.

The Verilator build sets ``KAO_GATE``, which leaves out the probe of the issued beat (``u_sched.beat_o``), because a flat netlist has no such hierarchy. Every test that needs the probe then stops with a failure. The reference model and the scoreboard follow the frame format at every lane count, so ``long_run_debug`` checks the 24 correction beats per round of a reduced-lane build too.

Verilator 5.052 compiles the table of a library sequential cell (a user-defined primitive) like a blocking assignment. When ``clk_i`` and the gated engine clock rise in the same time step, a flop on ``clk_i`` that samples a flop on the engine clock then takes the value that flop has just loaded. The Verilator build therefore replaces every sequential cell of the netlist with its model in ``dv/unit/asap7/cells``, which describes the cell with ordinary edge-triggered and latch processes, and ``syn/kao_gate_cells.py`` removes the modelled cells from a copy of the library. The build fails when the netlist holds a sequential cell that has no model. Icarus evaluates the tables as the standard requires and runs the library cells.

Icarus cannot read the RTL, so the stage ``rtl`` runs the Icarus parts on the RTL as Yosys writes it after elaboration (``read_slang`` and ``proc``, with no mapping to cells and no assertions). Elaboration takes about 5 s at 0.3 GB, and an operating run takes under a minute, so you can check the Icarus testbenches before a netlist exists.

Both targets run ``syn/kao_gate.sh``, which takes its settings from the make variables below. Every part in ``GATE_PARTS`` runs on every stage in ``GATE_STAGES``, also after an earlier part has failed, and the target fails when any part fails or cannot run. A missing netlist, library or case is reported by name. The outputs of every stage go to ``build/gate/<nickname>/<stage>``, where the nickname is that of the flow results (``kao_top_l1_b2``), with a log and the wall time and peak memory of each part.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Variable
     - Default
     - Meaning
   * - ``GATE_STAGES``
     - ``synth``, or ``synth route`` with ``PNR_SCOPE=top``
     - Netlists to run: ``rtl`` (the reduced-lane RTL, in Verilator and, as Yosys writes it after elaboration, in Icarus), ``synth`` (``1_2_yosys.v``), ``grt`` (the netlist of ``5_1_grt.odb``, for a layout whose detailed routing did not finish) and ``route`` (``6_final.v``)
   * - ``GATE_PARTS``
     - ``test reset run``
     - The Verilator test, the reset from X and the operating run from X in Icarus
   * - ``GATE_TEST``
     - ``long_run``
     - Top-level test of the Verilator part
   * - ``GATE_CASE``
     - ``lanes<PNR_LANES>``, or ``lanes<PNR_LANES>_b<PNR_BLOCKS>`` with more than one block
     - Case from ``dv/tests/cases``
   * - ``GATE_SEED``
     - 118
     - Seed of the test and of the initial values in Verilator
   * - ``GATE_CYCLES``
     - 40000
     - Cycle limit of the Verilator test
   * - ``GATE_RUN_CYCLES``
     - 40000
     - Cycle limit of the operating run
   * - ``GATE_DEBUG``
     - 0
     - 1 runs the Icarus run in debug mode, with CTRL.DEBUG set and the frames of the model in debug mode
   * - ``GATE_CORR``
     - 0
     - A phase-2 cap (1 to 63) runs the Icarus run in correlated mode. ``syn/kao_gate_corr.py`` writes the image of the case with the mode set and every column that both bases use paired with the same column, and draws a Y-correlated stream on which the model commits at least one phase-2 decision. Only ``lanes1`` can run, because the bases of ``lanes2`` and ``lanes8`` differ in l and m, which correlated mode rejects with GEOMETRY. CNT_CORR_LEGS and CNT_CORR_WINS must equal the counts of the model
   * - ``GATE_BUILD_MEM``
     - 3000
     - Address space in MB for the Verilator step, which needed a peak of 2.44 GB on the synthesized 1-lane netlist at two blocks
   * - ``GATE_SEQ_DELAY``
     - 0.01
     - Clock-to-output delay in ns of the library sequential cells in Icarus
   * - ``PNR_LANES``
     - 1
     - Lane count of the netlists, as given to ``make pnr``
   * - ``PNR_BLOCKS``
     - 2
     - Block count of the layout and of its netlists, passed to the testbenches as ``KAO_BLOCKS``

The stage ``grt`` reads ``5_1_grt.odb`` into OpenROAD and writes it with ``write_verilog`` to ``5_1_grt.v`` in the folder of the stage (``syn/kao_gate_netlist.tcl``). The physical-only cells are left out by the rule that the flow uses for ``6_final.v``, which for ASAP7 removes the tap cells. That netlist holds the resized cells, the repair buffers and the clock tree, and detailed routing adds no logic cell, so it stands for the routed netlist when routing did not finish. A missing database or a failed write fails the stage before any part runs. Every netlist stage also fails before its parts when the netlist instantiates a cell that the cell libraries and the macro models do not define.

.. code-block:: sh

   make gate GATE_STAGES=rtl PNR_LANES=1 PNR_BLOCKS=2
   make gate
   make gate GATE_PARTS=run GATE_DEBUG=1
   make gate GATE_PARTS=run GATE_CORR=10
   make gate PNR_SCOPE=top GATE_STAGES="synth grt"
   make gate-cells

The Icarus parts give every flop a clock-to-output delay of 10 ps (``GATE_SEQ_DELAY``), because the cell models have zero delays. A flop further down a clock tree than the flop that feeds it would otherwise take the new data in the same time step.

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

``make gate-cells`` first checks that every cell of the library has exactly one model and that the check testbench (``kao_cell_check_tb``) instantiates it. The testbench then drives all 33 cells and five pairs for 40,000 steps, toggling one input per step. Three pairs cross the gated and the free clock both ways, and two sample a latch with a flop on its opening edge (DHLx1 on the rising edge, DLLx1 on the falling edge). Every output bit that the library cells in Icarus give as 0 or 1 is compared, and a mismatch is reported with the name of the cell or pair. In Icarus and in Verilator the models give all 1,519,844 compared output bits equal to the library cells. The library cells themselves differ in Verilator in 32,220 bits, all on the pairs, which is why the models are used.

The stimulus releases SETN 611 times while RESETN is low, changes ENA 2,472 times and SE 1,253 times while CLK is high, changes D 3,695 times while CLK is high and 3,760 times while it is low, and changes SI 1,260 times while SE is high. These are the cases where a simple model of the set-reset flop, the clock gate, a latch or a scan flop would differ from the library.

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

The long experiments are started first. ``TARGETS_ROUNDS``, ``TARGETS_TRIALS`` and ``TARGETS_TRIAL_ROUNDS`` shorten the protocol for a quick check of the flow. The summary of such a cut-down run states that its figures are not the target measurement. ``make targets-score`` scores the experiments in ``$(BUILD_DIR)/targets`` again without running them, and it must be given the same variables as the run. When a run was stopped, ``kao_targets.py run --resume`` with the arguments of ``make targets`` keeps the output folder, runs only the simulations that have no verdict line or lack an experiment's observations, and scores the whole. Every experiment folder holds its stimulus, the observations the test writes (``hw.txt``) and, for target 2, the model's frames (``float.txt``). The testbench log (``run.log``) is in the folder of the long experiment or of the batch, and ``summary.txt`` holds the printed figures.

Several blocks
~~~~~~~~~~~~~~

``TARGETS_BLOCKS`` sets how many blocks run at once in each experiment. It is 1 by default and at most the block count of the testbench build (``TB_BLOCKS``). With one block the protocol is that of release 1.3 on block 0, and the summary gives the release 1.3 figure beside each figure. With more, the blocks share the experiment's image and image seed, and each decodes a stream of its own. Block 0 takes the experiment's fault seed (its seed plus 1). Block ``b`` above 0 takes ``block_seed(seed + 1, b)`` of ``kao_stim.py``, the first 32-bit word of ``numpy.random.SeedSequence([seed + 1, b])``. ``seeds.txt`` in the run folder and in each experiment folder lists the image and fault seed of every block. The seed check always covers four blocks and the block streams of the multi-block cases.

The testbench resets the decoder, loads the image once and starts each block with its own RUN. Each block's stream is played at its own jitter, and each block is then stopped, drained and checked on its own. Each block's observations are written to ``block<b>/hw.txt``. A target 2 trial is one experiment of one block, so each block is scored over its own 400 trials.

.. code-block:: sh

   make targets TARGETS_BLOCKS=4 TARGETS_CODES="bb72 bb108 hgp" BUILD_DIR=build JOBS=2 TARGETS_JOBS=4

.. list-table:: Figures of each block
   :header-rows: 1
   :widths: 20 50 30

   * - Target
     - Figure for each block
     - Pass
   * - 1, backpressure
     - The block's CNT_BACKPRESSURE and stream waits over both target 1 experiments
     - Both 0
   * - 1, latency
     - Every window's port latency
     - At most ``floor(0.001 n)`` of ``n`` above 2,132, none above 4,264
   * - 2
     - The block's observable failures over its own trials
     - Inside the model's 95 % interval
   * - 3, engine
     - CNT_ENGINE_BLOCK over the block's CNT_CYCLES over both target 3 experiments
     - At most 25 %
   * - 3, SRAM
     - CNT_SRAM over CNT_ROUNDS
     - Below 2,000
   * - 3, whole engine
     - CNT_ENGINE_ACTIVE over CNT_TOTAL
     - Reported, a target only at one block

A target 3 figure counts only where the testbench agrees with its counters. CNT_ENGINE_BLOCK must equal the testbench's issue cycles of the block, and CNT_ROUNDS must equal the accepted rounds. CNT_CYCLES must lie between the block's last frame beat and its DRAINED poll, which comes late by the drains of the blocks polled before it. Otherwise the figure is NOT MEASURED.

A figure is met only when every block meets it. For a miss, the summary gives the worst and the best block and the largest block count that meets it. That count is read from ``verdicts.json`` of runs of the same protocol in the folders of ``TARGETS_COMPARE`` (by default ``$(BUILD_DIR)/targets`` and ``$(BUILD_DIR)/targets_blocks*``). You can run the lower block counts later and score again with ``make targets-score``. The benefit protocol runs on one block only.

Correlated mode
~~~~~~~~~~~~~~~

``TARGETS_CORRELATED`` sets correlated mode in every image of the protocol with that phase-2 cap (1 to 63) and draws Y-correlated noise. In every round each data qubit suffers X, Y or Z with probability p/2 each, so each data column of each basis flips with probability p and a Y fault flips the data columns of both bases. Each measurement column flips on its own with probability p. The image pairs each data block of X with the same data block of Z, lane for lane, and sets Lambda1 of a paired column to 0, because the column flips with probability one half once its partner is set. The experiments keep their seeds, their names end in ``_corr``, and the floating-point model runs the same two phases. The default of 0 leaves the mode clear and the noise independent. With the mode set, every experiment line and each target of the summary also give the windows that ran phase 2 (CNT_CORR_LEGS) and the windows that committed its decision (CNT_CORR_WINS), which the test reads from the counters. These counts are not targets. Target 2 gives the same two counts of the floating-point model beside those of the block. They can differ, because the model has no cuts and decodes in real arithmetic. An experiment whose observations lack either counter fails.

``make targets-benefit`` measures what the mode gains. It decodes the same Y-correlated samples twice on the testbench, once with the mode set and once with it clear, in 400 experiments of 50 rounds at p = 1.5 % per code and memory basis. The two images of a pair differ only in word 1 and the CRC word, and both hold the partner table and Lambda1. The seeds start at 11001 for bb72 memory X and step by 1,000 for each further memory basis and code, and each pair takes the odd seeds of its range once. The summary gives, per memory basis, the trials with a logical failure in each mode and the trials that fail in one mode only, and per observable the two failure counts with their 95 % Wilson intervals. These figures are not targets. The command fails when a testbench check fails or a pair lacks an outcome in either mode, and ``TARGETS_CORRELATED`` sets its phase-2 cap (10 when it is 0). ``make targets-benefit-score`` scores a finished run again. ``make targets-benefit-model`` decodes the same pairs with ``kao_decode.py`` instead of the block, without the testbench and without cuts.

The rate must make decoding with the mode clear fail in 5 to 50 % of the 50-round trials of bb72, because the two modes cannot be told apart in 400 trials otherwise. An earlier protocol at p = 0.3 % gave only 2 and 1 such failures in 400 on the bit-exact model (memory X and Z), so the rate was raised to 1.5 % before any run of the new protocol. ``make targets-benefit-calibrate`` decodes Y-correlated 50-round samples with the mode clear only, on ``kao_decode.py`` without cuts, and counts the trials with a logical failure. It takes 100 trials per memory basis at each rate in ``--rates``, on the odd seeds from 41001 for memory X and from 42001 for memory Z of bb72, the same at every rate. The seed check keeps these seeds apart from the protocol and from the other tests, and no outcome with the mode set was computed. The table below was computed with the decoders of commit d3960bb, and the default rates of the command are the four of the table.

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

The watchdog of each simulation allows every experiment 1.5 times its paced length plus 500,000 cycles, the drain waits up to 50,000 polls of 16 cycles, and deadline cuts, escalation drops and windows held for their partner are checked against the model at any rate.

Known issues
------------

Every failing test, missed or unmeasured target and known weakness of the checks is listed below with its reason. A miss gives its best figure.

One top-level test is known to fail, and ``dv/known_issues.txt`` lists it:

* ``corr_wmark_no_phase2`` finds no window that it counts. In each of its eight runs, the partner of every window whose restart leg of phase 1 the watermark cut carries a cut flag itself, so the test does not show a window that commits D1 after the fill falls back below the watermark.

No unit or formal test is known to fail.

Targets and closure:

* ``make synth`` at four blocks misses the +300 ps setup slack at WC after two attempts. The best figure is -213.1 ps (TNS -84,049 ps) on commit 34bc027, against -333.0 ps on commit a91b047. Removing the grant priority took the watermark out of the grant itself, but the worst paths still start at the watermark register of kao_csr and run through the FIFO-level compare in kao_top, the watermark cut in the context eligibility of kao_sched_ctx, the same-cycle grant of kao_sched_arb and the steering of kao_sched_steer into the beat registers of kao_sched (``beat_copy_q``). A version of kao_sched that registered the watermark compare and made the grant a cycle ahead of the issue raised the worst path of kao_sched synthesized alone at four blocks from +125.8 ps to +255.2 ps, still short of +300 ps, and it moved the watermark cuts of ``corr_watermark`` and ``corr_wait_watermark``, so it is not in this release.
* At four blocks with correlated mode set on Y-correlated noise, every block misses 99.9 % of windows within 2,132 cycles (96.4 to 99.3 %), because 70 of the 4,008 windows of the target 1 experiments committed more than 2,132 cycles after their last round (42 deadline-cut, 25 unconverged, largest 3,145 cycles). These runs were cut down to bb72 with 1,000-round experiments and 20 trials per basis (commit a91b047), so they are not the target measurement. At three blocks the figure was missed too (worst block 98.9 %), and at one and two blocks it was met. With the mode clear, one window of 4,008 took 2,477 cycles, which the rule allows at that length.
* Every figure that the README gives as not yet measured is still open, because its run has not been made on this release. Among them are the targets at one and four blocks (only cut-down runs were made) and the CI run time on 2 cores.
* ``make pnr PNR_SCOPE=top PNR_STOP=grt`` (the whole 1-lane top at two blocks, through global routing) still has negative slack after two attempts. The best figure is setup -2.2 ps at WC (TNS -2.8 ps) on commit 34bc027, against -24.7 ps on commit a91b047. The two failing paths (-2.2 ps and -0.6 ps) start at one bit of the beat register of kao_sched (``beat_copy_q[113]``) and run through the choice of the next beat into the copy of that register that drives kao_post (``beat_post_o``). Hold, BC setup, overflow and both power-grid checks pass, so the target fails on these paths alone.
* Full-size timing is known only before placement and without wire delay, because no full-size layout fits the build machine. The worst hold paths at BC before hold repair run from ``line_q`` of kao_commit to the observable-mask macros, as in release 1.3.
* The whole 1-lane top is not routed, because its detailed routing needs more memory than the 24 GB of the build machine, so ``make pnr`` lays out the units one by one. Best figures of the whole top: no negative slack after global routing in release 1.3 (setup +62.8 ps at WC, hold +20.0 ps at BC), and 6 router DRC violations with 18 instances without a VDD connection in the last complete routing on the build machine (commit d602327).
* The cells of kao_top that belong to no unit (the watermark compares, the drain and store-access sums, the syndrome read mux, the port gating and the clock-gate enable) are not in any layout of ``make pnr``. A path from one unit into another is timed there only in two parts, each against the port budget of its unit, and these budgets do not add up. The two setup checks together pass a path of up to about 1.6 periods (the sending unit may use all but 375.2 ps before its output, the receiving unit all but 375.2 ps after its input), and the two hold checks pass a path up to 187.6 ps short, because each side takes 93.8 ps of minimum delay from the other. The path from the watermark register of kao_csr through the FIFO-level compare of kao_top into kao_sched, the worst path of ``make synth`` at full size, is therefore not timed whole by any layout that passes.
* No routed netlist has run at gate level. The units are routed one by one, and no top is assembled from their netlists, so the gate-level runs use the synthesized top and, for the whole top, the netlist after global routing.
* The correlated gate-level run covers one case of 13 windows at 1 lane, because only ``lanes1`` has bases of equal l and m. No phase 2 of Z, no rescue, no cap end and no kept D1 runs at gate level.
* Debug mode with frame backpressure is not run at gate level, because ``long_run_debug`` holds TREADY high.
* CI on 2 cores misses the half hour that it aims at, because the lane that runs lint, elab, the unit tests, the proofs and the mutants in turn needs longer. Best figure: 2,997 s (50 minutes) on commit 54bab43 of release 1.3, of which the unit tests took 1,111 s, the proofs 635 s and the mutants 1,069 s.
* Target 2 has little statistical power at p = 0.3 %, because a 50-round trial rarely fails and the interval of each observable spans 0 to about 4 failures. In release 1.3 the block failed 9 times and the floating-point model twice over the Z observables of bb72, which the test cannot tell from chance.
* Target 2 of hgp scores 16 of its 18 logical operators per basis, because the image holds 16 observable masks. The protocol decodes hgp with the default offset of ``gen_cases.py``, while the hgp tests use offset 0.
* The floating-point model of target 2 ignores watermark and deadline cuts, so it can differ from the block once a cut occurs. No cut occurred in the target runs of release 1.3.
* With correlated mode set, the largest commit latency of bb108 and hgp is 2,041 cycles in four of the six target 1 experiments of release 1.3, and the repeated value has not been traced.
* In the benefit protocol of release 1.3 with the mode set, the block failed 31 trials of memory X against 29 of the bit-exact model, and the differing trials have not been traced. The deadline cuts of that run (125 and 120 windows with the mode set, none with it clear) are the likely cause, because the model decodes without cuts.
* ``corr_full_rate`` measured 105.9 engine-active cycles per iteration against its limit of 106 on commit b1350fa (105.98 in release 1.3), so a few more engine cycles in that run fail it.

Limits of the checks:

* The mutant rows of time-slicing run against the four-block unit tests, and no row was drawn in kao_top, so the routing of the shared units to the blocks is checked by the top-level tests only.
* The window proof runs at one block, and the eqy proofs of rows 32, 34, 55, 62 and 108 and the proofs of kao_window and kao_ingress run at 2 lanes, not at 64.
* Rows 5 and 84 are waived rather than proved by eqy or mcy, because the proof of row 5 is a k-induction invariant of the window proof and an eqy proof of row 84 over kao_sched did not finish.
* The proof of row 55 keeps the parser and the image checker as black boxes, so it holds only while those submodules are the same in both designs.
* The testbench takes the patched detectors of a window's first round and the residual forwarded into it from the reference model, because the ports do not show them. ``model_check`` compares the forwards of the model with the second decoder on the committed cases of ``dv/tests/cases`` only, not on the streams made at test time.
* No case sets a paired bit in round 0, so only the self-test check ``corr_round0_not_shared`` would show round 0 taken as shared.
* The upper bound of the FIFO level check in ``long_run`` rests on a load time of 128 cycles of the testbench, because the specification gives none. Its lower bound stays 0 in the full-size case, so a lost round shows there only through the model check.
* Checks in the gated engine clock domain are written with shadow flops on the module's own clock and reset, because assertions with ``$past`` or ``|=>`` misfired in Verilator across gated-off periods and resets.
* ``SynValidHeld`` and ``SynPayloadHeld`` check the syndrome source, not the block, so they fire if a test withdraws TVALID on purpose.
* The settle hold of CFG_DONE is shown by the kao_csr unit test only, because at the top level the CRC word comes at least 578 cycles after the last table write (word 647), far beyond the 48-cycle steering walk and the 64-cycle lane-column fill. No proof covers the hold.
* ``two_cuts`` and ``two_cuts_leg`` rest on testbench timing (both cuts raised 20 cycles into the iteration, 8 cycles for a DEADLINE write and for a round to reach the cut decision), because the interface chapter gives only the 4 cycles of a DEADLINE write. A change of the decoding can move the crossing to a later window or leave none, which fails the test.
* ``blocks_watermark`` needs a margin between the two engine shares of block 2, because the demand of the other blocks differs between the two intervals. The margin lies between the round-robin grant (37 % against 36 % on seed 409) and a priority for the block above the watermark (84 % against 29 %). With the round-robin grant only one window of another block waits over the whole second burst, so a change of the schedule can leave none, which fails the test.
* ``blocks_wmark_zero`` and ``blocks_wmark_stagger`` take the commit of a window at its last frame beat, and they count a block in ``k`` from its RUN write to its STOP write, because its return to IDLE is seen only by polling. Every deadline of both tests is computed before the first STOP, so the draining blocks never enter it.
* ``readout_late`` and ``debug_share`` run one full-size case each at the reset DEADLINE, and their check that a deadline cut came no more than 32 cycles before the deadline rests on the testbench's figure for the time from an iteration's last beat to its verdict.
* No top-level test reads STATUS.BACKPRESSURE; the kao_csr unit test checks that the bit and its interrupt follow the ingress signal, and the kao_ingress unit test that the signal rises when the FIFO fills and stays low for the beats of a halted block. The stream source counts every cycle in which its beat waits from the RUN write on, also after the block leaves RUNNING, so the CNT_BACKPRESSURE check would fail in a test that offered a beat to a DRAINING block before its counters were read. The present tests pass that check.
* ``ecc_check_bit`` cannot see a bypassed correction, because a flipped check bit leaves the data as written.
* The model accepts a cut flag on every all-zero window in correlated mode, also on one without a partner, which never waits for its delivery, because only ``corr_zero_token_cut`` checks that the window it cuts has a partner.
* ``corr_zero_token_cut`` relies on X window 11 of ``corr_late`` decoding for far longer than the 100 cycles in which it watches the wait, so a change of the schedule that lets Z window 12 deliver earlier fails the test.
* ``corr_stop_copy_wait``, ``corr_stop_partner_wait`` and ``corr_reset_copy`` find the waits and the copy from ``beat_o`` of kao_sched and the frame stream, because the ports do not show the exchange. Nothing checks that the reset of ``corr_reset_copy`` fell inside the copy.
* ``corr_copy_cut`` and the four other sweeps need a cut at a place that depends on timing, so a change of the schedule can move the cut out of the sweep, which fails the test.
* The store tests of correlated mode flip their word at the first beat of the injection pass that reads it, so a read one beat ahead of the pass would be missed. The exact read counts of ``corr_ecc_cond`` (2) and ``corr_ecc_prior`` (1) show that none was missed on the column they take.
* The model takes a window flagged STORE_ERR to have sent a token, because its beats do not tell whether the error came before the end of phase 1. A partner that ran phase 2 on a copy from such a window is reported as a mismatch.
* When a window arrives before its partner, the model runs the partner's phase 1 ahead without cuts, because it cannot predict cuts from the beats. A partner whose cut phase 1 still delivered a copy then fails the check, although the block may be right.
* A double error spread over two segments of a word wider than 72 bits (the 144-bit FIFO word, for example) is checked by the ``secded`` unit test only, because the 128-bit proof did not finish within 900 s.
* Injection is tested in the behavioral build only, because the macro models of ``dv/unit/asap7`` have no ``flip`` task, so ``ram_asap7`` and ``msg_asap7`` run the protected stores without errors.
* The tests check the store and the context of a line-store error but not its ECC_LOG address, because the line stores of kao_post are addressed by an engine-cycle counter that the ports do not show.
* ``store_err_line_post`` and ``store_err_line_msg`` check only a lower bound of CNT_ECC_UNCORR and allow, but do not require, a flag on the windows with beats in flight, because they cannot follow the line index.
