Design review
=============

The design was reviewed against its requirements before the RTL was written. Each finding below came with a concrete failing case, and the specification was changed to remove it. A second set of cases was found later by reading the specification against the requirements. Rows 13 to 15 came from a later review of the best hard decision, the residual forward and the end of a stream. Rows D1 to D4 cover debug mode, in which the commit stage now copies a window's frames into a record of its basis, and row D5 covers the settle hold of CFG_DONE. Rows P1 to P6 come from the review of store protection and of the rule for two cuts at one boundary, rows C1 to C4 from the review of correlated X-Z decoding, and rows T1 to T5 from the review of time-sliced code blocks. Each row names the test or assertion that covers it, and the verification chapter gives the status of each test.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Rounds 0 to 3 belong only to window 0, but the FIFO freed a round at its second load. The head stays at round 0, the FIFO is full at round 64 and every run longer than 64 rounds deadlocks.
     - High
     - A round is freed at its last load. Rounds 0 to 3 have one load, every later round has two. FIFOs and previous-round registers are cleared at RUN.
     - ``long_run`` (several hundred rounds, FIFO level checked every round)
   * - 2
     - Memory basis Z with rounds 0 to 7 and readout round 8. X learns its last round only from the Z readout beat, after its window 0 has started as an ordinary window. Rounds 4 to 7 of X were never committed, and the outcome depended on timing.
     - High
     - Windows 0 to ``floor(L / 4)`` exist and window ``k`` always commits rounds ``4k`` to ``min(4k + 3, L)``. A window shorter than 8 rounds starts only once ``L`` is known.
     - ``short_rounds_clear`` (1 to 13 rounds, both memory bases, last-round flag clear, so the case above is among them), ``bb72_z`` (flag clear, X window 8 holds rounds 32 to 39 and X learns ``L = 39`` from the readout beat), ``stop_after_4k3``, ``short_rounds`` (the same experiments with the flag set, so ``L`` is known when the last syndrome round arrives), ``round_wrap`` (65,600 rounds), and ``make targets`` outside CI, which runs one experiment of 20,000 rounds and a readout round per memory basis at each noise rate for each code, at 533-cycle pacing with every window checked against the model
   * - 3
     - The writes of iteration ``i + 1`` land before the solution pass of a converged iteration ``i`` and flip a hard decision, so a window flagged converged commits a correction that violates its syndrome.
     - High
     - Once an iteration converges, the write-back drops the context's posterior writes until its next pass. Write-back is in order, so the verdict is known first.
     - The drop assertions (DropOnConvergedVerdict and DropHoldsUntilInjection in kao_conv, BankWriteOnTime in kao_post, which allows no layer write of a dropping context), ``flip_after_converge`` (directed window), ``flip_in_flight`` (the same case, in which the issue probe must show layers of the flip window's next iteration issued ahead of its solution pass), the kao_post unit test (dropped layers), and the debug-mode syndrome check in every test
   * - 4
     - An unconverged window's escalation record was read from its window buffer, which is refilled at once after commit, so a slow write address handshake sent the next window's rounds to the host.
     - High
     - The header and the patched syndrome are copied into a two-record queue in kao_dma at commit. A full queue drops and counts the record.
     - ``dma_errors`` (long and random host latency, every record compared with the model) and the kao_dma unit test (two records queued behind a held write response and written intact, a third dropped and counted)
   * - 5
     - The readout round is one beat, so with only a round number in TUSER it either fails the two-beat order check or opens a round whose second beat never comes.
     - Medium
     - TUSER carries the round, the basis and a final flag, TLAST closes every round, and a one-beat round with the final flag is the readout round.
     - ``smoke_bb72_x``, ``bb72_z``, ``seq_err`` (readout in the wrong basis, readout without TLAST)
   * - 6
     - A legal image with a 4-beat and a 2-beat row lets a short layer issued after a long one reach write-back in the same cycles, and an injection pass beat does the same. Two writes meet on one 1R1W port.
     - High
     - Every beat writes back a fixed ``W`` cycles after issue, set by the image's longest layer. Write order equals issue order.
     - ``mixed_beats``, ``mixed_beats_overlap`` (the same case, in which the issue probe must show a shorter layer issued in the cycle after a 4-beat layer and a restart injection beat issued right after a layer beat of the other context in mid-iteration), BankWriteOnTime in kao_post (a bank is written only by the beat issued ``W`` cycles earlier), and the kao_post unit test (layers of 1 to 4 beats mixed with pass beats, every posterior compared with its model). No assertion counts writes per bank, because every beat passes through every stage and a bank has one write port
   * - 7
     - Dependent layers are 3 layers apart, 18 cycles at the full size. Realistic stage latencies leave almost no margin, so the 96-cycle iteration was at risk.
     - Medium
     - The pipeline stages and ``W`` are fixed in the specification (``W = 15`` for 3-beat layers, exactly within 18 cycles). The scoreboard stalls when needed.
     - ``full_size_rate`` asserts 96 cycles between iteration starts in steady state and at most 106 engine cycles per iteration over the run, and the kao_sched unit test checks the 96-cycle steady state
   * - 8
     - STOP releases windows 1 and 2 long after their last round arrived. Their deadlines have already passed, so each is cut after one iteration and commits an unconverged guess with the engine idle.
     - Medium
     - The deadline of a window whose last round is ``L`` counts from the later of that round's arrival and the cycle in which ``L`` became known.
     - ``stop_flush_deadline``
   * - 9
     - One stall inside a layer delays its later beats, so the layer's new message is not ready when its first beat reaches write-back at the fixed ``W``.
     - High
     - The scoreboard checks every column of the whole layer before its first beat issues, and the beats of a layer always issue in consecutive cycles.
     - Assertion in kao_sched (consecutive layer beats), ``mixed_beats``, ``smoke_bb72_x``
   * - 10
     - The last two windows share one last round and so one deadline. A hard window ``K - 1`` can use all of it, and window ``K`` starts with no time left and misses 4,264 cycles.
     - Medium
     - Once ``L`` is known, each window gets ``DEADLINE - n * (DEADLINE / 4 + 128)`` with ``n`` the number of later windows of its basis (at most 2), recomputed for a window already decoding. The 128 cycles were added for finding 14.
     - ``last_windows_deadline``
   * - 11
     - The FIFO freed the last window's rounds after one load, but they also belong to the window before it. With ``L = 11`` and a slow window 0, window 2 never loads round 11 and STOP never drains.
     - High
     - Only rounds 0 to 3 have a single load. Every later round stays until both of its windows have loaded it.
     - ``fifo_last_window``
   * - 12
     - Round numbers had no width or wrap rule while round 0 is special, so a long experiment either raised a sequence error at the wrap or treated the wrapped round as round 0.
     - Medium
     - Round numbers are 16 bits modulo 65,536, checked modulo that, and the first round is known by its position after RUN.
     - ``round_wrap`` (65,600 rounds at fast pacing)
   * - 13
     - A window without a solution took its residual over every detector it holds, also over detectors that are never decoded: round 0 of the other basis, rows cleared by the first-round row mask, rows with zero beats and lanes at or above Z. The forward then puts defects into window ``k + 1`` that no fault of the code explains.
     - High
     - The residual is taken only over the layers of the iteration order and over lanes below Z.
     - ``residual_first`` and ``residual_first_op`` (random bits in the row without beats and in the lanes above Z, a round-0 measurement error in the memory basis, window 0 of each basis ended after its one-iteration leg 0, window 1 must converge on the forwarded syndrome), and ``row_mask_forward`` (window 0 of a memory basis whose 4-beat row is cleared by the first-round row mask, ended after one iteration, and its forward compared with the round-0 syndrome that window 1 records). In these cases window 0 of the other basis commits no fault in round 0, so only the raw round-0 word of that basis tests the exclusion of its round-0 layers, not a round-0 measurement-error column set to explain a round-1 defect
   * - 14
     - The end of a stream broke the 4,264-cycle limit. A cut next-to-last window delays the last window by its residual forward and its boundary patch, and the other basis learns its last round only from the readout beat, so a pause before that beat counts against its last windows.
     - High
     - Each later window of the basis takes 128 cycles off the deadline as an allowance for the patch and the forward, and the last-round flag (TUSER[18]) on the last syndrome round gives the other basis its last round on arrival.
     - ``last_window_late`` and ``last_window_late_op`` (readout round 16 with a one-round last window in the memory basis, hard windows 2 and 3, 4,000 cycles between the last syndrome round and the readout beat, latency measured at the ports and compared with CNT_MAX_LATENCY)
   * - 15
     - A window without a solution committed the hard decision of its final posterior, which after a cut restart leg is meaningless. With the watermark raised in the first iteration of leg 1 and negative strengths, a prior of 12, a marginal posterior of 127 and a strength of -2 give ``P = 12 - 29 = -17``, and most column lanes are committed as faults.
     - High
     - The window commits the end-of-leg decision of the completed leg with the smallest score ``U`` (the earlier leg on a tie). A cut restart leg is never committed.
     - ``wm_negative`` and ``wm_negative_op`` (full size, priors near 12, strength set 0 at -4, watermark raised in the first iteration of leg 1 in each context)
   * - D1
     - The commit stage was changed to release a debug window at once and stream its frames from a copy, because holding the buffer until the frames had left made ``full_size`` take 108.4 engine-active cycles per iteration against 106. With one set of frame state, an X window that was still sending its rounds 1 to 3 lost its basis and observable updates when a Z window ending about 100 cycles later was accepted, and the Z window's beats had nowhere to wait.
     - High
     - kao_commit keeps one frame record per basis with the whole window (status, rounds, DEBUG sample, observable updates and, for a debug window, the fault bits), and a sequencer emits closed records whole in accept order. A window waits at commit only while the record of its own basis holds beats that have not left.
     - ``debug_pair`` (one code in both bases, so that their windows decode alike and commit within a few cycles, first in debug mode throughout and then with DEBUG toggled between windows, every beat and TLAST compared with the model), and ``full_size`` for the rate (debug mode at 533-cycle pacing, with the two figures of ``full_size_rate`` asserted)
   * - D2
     - The wait at commit was not part of the deadline budget. Without the last-round flag the other basis learns its last round one round late, and when both of its last windows are cut at the deadline, the correction beats ahead of the last window can push its commit past 4,264 cycles.
     - High
     - The deadline budget of a basis's later windows includes the longest wait at commit with a consumer that holds TREADY high, so the 4,264-cycle limit holds in debug mode too.
     - ``debug_last_deadline`` (``last_window_late`` in debug mode with the flag clear and the readout round at the normal pace, both last windows of the other basis cut at the deadline, CNT_MAX_LATENCY and the TLAST latency of every window at the ports at most 4,264), and ``debug_clear_deadline`` (the same limits at full size with DEBUG cleared, and in some runs set again, while the last windows decode)
   * - D3
     - DRAINED was raised once every window had committed and the frame FIFO was empty, which does not require the last beats to have left the frame stream. A RUN written in the first cycle after DRAINED could then clear the block and cut the last window's frames.
     - High
     - DRAINED is raised only once every beat of every window's frames, its TLAST beat included, has left the frame stream and no escalation write is outstanding.
     - ``debug_back_to_back`` (three debug runs of ``bb72_x`` with the consumer ready in 30 % of cycles, RUN written back to back from STOP until the block takes it, no frame beat after DRAINED and the beat count and TLAST of every window checked per run)
   * - D4
     - CTRL.DEBUG was sampled when a window ends, without naming the cycle. A window that had ended and waited at commit behind a stalled consumer could take a value written after its end, so firmware could not tell from its writes which windows carry corrections.
     - Medium
     - CTRL.DEBUG is sampled in the cycle in which a window ends, when its decoding finishes or it is found to need none, and that sample decides whether its corrections are sent. A window waiting at commit keeps its sample.
     - ``debug_held_toggle`` (consumer held while one window fills its basis's record and the next waits at commit, then DEBUG written, once from set to clear and once from clear to set, and every window compared with the model in the mode it had when it ended)
   * - D5
     - No fault found in the CFG_DONE hold. The hold for state derived from the tables is sound only if it waits for every derivation. The slot steering follows a table change through a walk of about 48 cycles, but the parser fills the lane columns in 64 cycles after each geometry word, so a fixed 48-cycle count would not cover the fill under another image layout.
     - None
     - No change. The hold waits for the longest derivation or for a settled signal from each unit.
     - ``cfg_settle_late`` and ``cfg_settle_reload`` (base tables packed into the top positions of every beat, so the last table write is word 550, the host holds that word for 400 cycles and then serves one beat per cycle, RUN written in the first APB access after CFG_DONE, a reload with another Z geometry, every frame beat compared with the model). The image format fixes the word of every field, so at least 481 words follow the last table write and 514 follow the last geometry word. These tests therefore pass with or without the hold. They show that a RUN right after CFG_DONE decodes with the new tables, not that the hold exists.
   * - P1
     - X window ``k`` converges, and before its solution pass reads it an upset flips the sign of one posterior (+40 to -88). Parity detects it, but the false fault becomes the solution and is committed as converged. Its detectors in round ``4k + 3`` stay unexplained, nothing is forwarded, and the patch hands window ``k + 1`` the defect that the forward exists to remove. A flip in ``P_old`` in the last iteration, or a double error in the best store at the commit read, does the same.
     - High
     - A window flagged STORE_ERR is never reported converged. It commits its decision as read, carries unconverged and STORE_ERR, forwards its residual unless it is the last of its basis, and is escalated when the ring is on. The forward's time is already in the deadline allowance.
     - ``store_err_post`` (the sign of a committed 1 of round 1 of an X window flipped in its bank when the first solution pass starts, after convergence), ``store_err_best`` (two data bits of a used column flipped in a best word over the commit read), ``store_err_msg``, and the kao_commit unit test. In each the flagged window must be unconverged, and the model checks that its forward explains its committed rounds and follows every later window bit for bit. ``store_err_post`` and ``store_err_best`` also require the forwarded residual to be non-zero, so the next window shows whether it was applied
   * - P2
     - With the escalation ring off (its reset state), a converged window gets a double error in an observable-mask word. Its frame update is wrong, and nothing in its beats says so, because bits 25 to 31 of the status beat hold seven flags and the rest is used.
     - High
     - The window index of the status beat narrows to 11 bits, and bit 11 carries STORE_ERR. The escalation header carries it in bit 55, and VERSION changes.
     - ``store_err_obs_ring_off`` (a double error in one lane of a column-11 mask word in ``full_size``, over the commit read of a window that commits a 1 in that lane, with the ring off, status bit 11 set, bit 31 clear and the round frame of the masks as read), and the kao_commit unit test
   * - P3
     - Injection uses the prior and strength words two stages after the read. A correction stage between issue and write-back raises W from 15 to 16 at full size. Dependent layers are 18 cycles apart, so a bubble appears every third layer, and an iteration over both windows takes about 101 cycles instead of 96.
     - High
     - No stage is added between issue and write-back. The prior and strength words are corrected inside the existing read stage of kao_relay, and the engine stores get parity checks beside the data path. The microarchitecture chapter gives the module-level timing of the corrected path.
     - ``full_size_rate`` and ``full_size`` (96 cycles between iteration starts and at most 106 engine-active cycles per iteration, asserted), ``ecc_prior`` (a corrected prior error held over every pass of a window, leg 0 included) and ``ecc_strength`` (a corrected strength error in a restart leg), both in a lane below Z of a used column and with frames identical to the model's run without the flip. The kao_relay unit test compares the injected priors and strengths with the written values while single flips are held in the tables
   * - P4
     - Z window ``k`` is accepted at cycle A and its record closes at A + 13. A double error in column 9's mask word is found at about A + 11. A rule that gives errors found after the record to the next window flags window ``k + 1``, which decoded cleanly, while window ``k``'s wrong frame leaves unflagged.
     - Medium
     - STORE_ERR is decided when the record closes, after the last column's checks. Escalation and the forward are decided at release, and the window side applies the forward from the release header. Only reads that cannot feed the recorded window flag another window or none.
     - ``store_err_obs`` (a double error in a column-11 mask word in ``full_size``, the last column read, over the commit read of a window that commits a 1 under it, which must be flagged while the next window must not), ``store_err_last`` (the same on the final Z window, which forwards nothing), and the kao_commit unit test (double errors in column 11 flag window ``k`` and never ``k + 1``)
   * - P5
     - In the operating mode a posterior flip in X window 37 changes its commit in a way that depends on when the word was read. Window 38's patch and forward depend on those bits, and every later X window diverges from the model.
     - Medium
     - Detected-error tests run in debug mode. For a flagged window the model adopts the committed bits from its correction beats and the counts and flags from its status beat. It checks that the flag was allowed and that the forward explains the committed rounds, and it stays bit-exact from there on.
     - Every ``store_err_*`` test, with the windows that may or must be flagged declared by the test. A flag on any other window, or a missing required flag, fails the test
   * - P6
     - No fault found in the rule for two cuts at one boundary. The status beat, the escalation header and the counters already have separate bits for the two cuts, and the fallback rules are unchanged.
     - None
     - No change to the RTL. The decoding chapter now states that a window ended by both cuts at one boundary carries both flags and counts in both counters, and the model accepts both flags with the cut-point checks of one cut.
     - ``two_cuts`` (both cuts stop the legs after a converged leg 0), ``two_cuts_leg`` (both cuts during the first iteration of leg 1), and mutant row 59, which drops the deadline flag and is killed by the ``sched`` unit test (cases with the deadline met at the end of a leg)
   * - C1
     - 50-round experiment in correlated mode, X the memory basis, readout beat 3,800 cycles after the last syndrome round of Z. Z window 11 copies its D1 and is cut while it waits for X window 11. Z window 12 is all-zero and skips decoding, but its copy must wait until X window 11 no longer needs the conditioning store. X window 11 starts only at the readout beat and runs phase 2, so Z window 12 commits about 4,300 cycles after its last round, and nothing checks its deadline in that wait.
     - High
     - A D1 with no set paired column, every all-zero window included, is not copied. A one-bit token with the window index tells the partner to skip phase 2. Every wait before commit checks the deadline and the watermark in every cycle, and a window cut there sends nothing, so its partner runs no phase 2. Each window's commit is bounded by its own deadline.
     - ``corr_late_readout`` (the failing case, in both output modes, every TLAST within 4,264 cycles), ``corr_copy_cut`` (a cut during the copy wait, after which the partner runs no phase 2), ``corr_wait_deadline``, ``corr_wait_watermark`` and ``corr_deadline_share``, and sched unit tests 13 to 22
   * - C2
     - Correlated and debug mode, a parity flip in an X posterior word read in phase 1 of X window ``k``. X window ``k`` is flagged STORE_ERR and its D1 differs from the model's. D1 is copied to Z, so Z window ``k``'s phase 2, its committed bits and the patch into Z window ``k + 1`` depend on bits that no beat shows, and the model cannot predict them.
     - Medium
     - A window whose phase 1 was flagged sends a token instead of its D1 and runs no phase 2 itself. An uncorrectable error in a read of the copy flags the sender and turns the copy into a token.
     - ``corr_err_phase1`` (a detected error in phase 1 of one basis, whose partner then runs no phase 2), ``corr_err_copy`` (a double error in a word read by the copy), ``corr_ecc_cond`` and ``corr_err_cond`` (corrected and detected errors in a conditioning-store word), and the relay unit test (copy-read errors)
   * - C3
     - With the mode clear, window 1,024's status beat carried 1,024 in bits 10:0. With the index narrowed to 10 bits it reads 0, and bit 10 is CORRELATED, so the layout cannot be bit for bit that of the release before.
     - Low
     - The status beat and the escalation header change layout in both modes, with VERSION 0x0001_0003. The promise with the mode clear covers decisions, round beats, counters and timing. The first round beat of a window carries its absolute round.
     - Every top-level test of the release before, run against expected beats of the new layout, ``commands`` (VERSION) and ``corr_load_mode`` (a LOAD that clears the mode and another that sets it)
   * - C4
     - With Lambda1 beside Lambda the prior table holds 9,216 bits per basis. Flops would give about 18,000 unprotected bits, against the rule that the priors are SECDED-protected.
     - Low
     - The prior table is a one-port SRAM with SECDED, and Lambda and Lambda1 are read in one word.
     - ``corr_ecc_prior`` and ``corr_err_prior`` (the corrected and detected prior tests with the mode set, on a word whose Lambda1 half a phase-2 injection uses), and the relay unit test (errors in the Lambda1 half)
   * - T1
     - Four blocks on the full-size image, eight windows ready at once every 2,132 cycles. Round robin gives each context an iteration every 384 cycles, and each pass and commit read waits up to 96 cycles behind the others, so only windows that converge within about 4 iterations commit inside 2,132 cycles. The engine sustains about 5 iterations per window, against about 20 for one block.
     - High
     - Blocks stays 4 and the targets stay at the customer's rates for all three codes of the targets, whose iterations are far shorter. No stage goes between issue and write-back for the arbiter or the deeper stores. The decoding chapter states the iteration share per window under full sharing, and the deadline allowance grows with the number of running blocks.
     - ``blocks_latency`` (every block busy on the full-size image with no window converging, every window within 4,264 cycles of its last round), ``blocks_rate`` (48 cycles per busy context between iteration starts, at most 53 engine-active cycles per window iteration) and ``full_size_rate`` (the one-block figures 96 and 106)
   * - T2
     - Block 1's frame consumer holds TREADY low. With one shared frame sequencer its record heads the queue, so block 0's record cannot leave, block 0's windows wait at accept, its FIFO fills and back-pressures, and its DRAINED never rises.
     - High
     - A frame record slot per context, and a frame sequencer and output FIFO per block on its own port. Only the commit read and the mask table are shared. A window takes the commit read only when its own slot is free, and the allowance charges the wait behind the other contexts' reads.
     - ``blocks_consumer_stall`` (block 1's consumer stalled for 20 rounds with debug mode in block 0, the other blocks' frames equal the model and raise DRAINED at STOP) and the kao_commit unit test at four blocks
   * - T3
     - Block 2 overflows in no-stall mode and halts with a full FIFO. A watermark that any block raises for all would stop every other block's restart legs until block 2 is stopped, and the per-block model could not check such a cut.
     - Medium
     - Each block compares its own fill with the watermark, which cuts only its own legs. The grant is round robin whatever the fill, because a priority group of the blocks above the watermark kept every grant from a block below it while the others each held a round in their FIFOs, and that block's windows missed their deadlines. A halted block or one waiting on its consumer has no eligible context.
     - ``blocks_overflow`` (block 3 halted above the watermark while the others run restart legs that the model predicts in full) and the kao_sched unit test at four blocks (the block above the watermark granted in round-robin turn and no more, its window cut at leg 0 while the other blocks finish their restart legs). ``blocks_watermark`` (a burst of hard windows in one block, whose engine share above the watermark must stay near its share after it), ``blocks_wmark_zero`` and ``blocks_wmark_stagger`` (blocks below the watermark meet their deadlines while the others hold rounds above a watermark of 0 or 1)
   * - T4
     - Every window ends unconverged at once, so eight records reach a two-record escalation queue within about 96 cycles. A record takes 17 write beats, so records are dropped even with a fast host.
     - Medium
     - The queue holds two records per context in an SRAM with SECDED, because the last two windows of a basis can commit together, and up to as many writes are outstanding. A record is dropped only when the queue or the ring is full. The header carries the block index.
     - The kao_dma unit test at four blocks (eight records from eight contexts within 64 cycles with a slow host, every record in the ring in order per context with its block index). ``blocks_escalation``, which keeps every window of every context unconverged with a slow host, fails and is listed in the known issues
   * - T5
     - Block 3 is restarted at round 15,000 while block 0 runs. If the cycle counter cleared at any RUN, block 0's engine fraction would be four times too high, and if it never cleared, idle time before block 0's RUN would dilute it.
     - Low
     - Each block has its own cycle counter, which counts while the block runs and clears at its RUN. The interface chapter states when the global counters clear.
     - ``blocks_staggered`` (each block's counters equal the testbench's counts over its own run) and the kao_csr unit test at four blocks
