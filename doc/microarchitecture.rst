Microarchitecture
=================

The block runs on one clock, ``clk_i``, with one active-low asynchronous reset released through ``kao_reset_sync``. The engine datapath (``kao_post``, ``kao_cnu``, ``kao_msg``, ``kao_conv``) runs on a gated branch of the same clock from ``kao_clk_gate``. Its enable is ``engine_busy`` from ``kao_sched``, forced on by CLK_CTRL. There is no clock-domain crossing.

.. code-block:: text

   syndrome ──> kao_ingress ──> kao_window ──> kao_sched ──> kao_post ⇄ kao_cnu ──> kao_commit ──> frames
                 FIFOs (SRAM)    buffers  ^      beats         kao_msg  kao_conv        ^
                                          └── patch and forward ────── kao_relay ───────┘
   APB ──> kao_csr (registers, image checker, counters)    kao_dma (AXI4: image fetch, escalation ring)

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Unit
     - Function
   * - kao_ingress
     - Accepts the syndrome stream, checks the sequence, forms detectors and writes them to one 1RW SRAM of 2 x 64 rounds x 128 bits. It serves one read per cycle to kao_window when no write is pending and frees rounds in order when kao_window says so.
   * - kao_window
     - Decides window starts, shares the FIFO read port between the bases, keeps deadlines and pushes escalation records. It serves the engine's layer syndrome reads. Per basis, kao_window_store holds the two 8-round buffers in flops with their patch words and ownership state, and kao_window_patch walks the base entries to form the boundary patch and the residual forward.
   * - kao_sched
     - Walks the layers of both contexts (context 0 decodes X, context 1 decodes Z), inserts injection, solution and capture passes, counts iterations, legs and solutions, applies caps and cuts, chooses the fallback of a window without a solution, collects the store errors of each window and sequences the two phases of correlated mode. kao_sched_corr keeps the delivery slots of the correlated exchange. The slot steering and column sets are in kao_sched_steer and the hazard scoreboard is in kao_sched_board.
   * - kao_post
     - Eight 1R1W posterior banks, the line store for ``P_old`` and ``R_old``, the new-message FIFO and the beat descriptors of the write-back stages. kao_post_fwd holds injection, the forward two-stage shifter, Q and the read-time parity. kao_post_back holds DeltaR, the inverse two-stage shifter, merge, saturation and flip detection.
   * - kao_cnu
     - Per-lane min1, min2, index and signs over the beats of a layer, scaling and the new compressed message.
   * - kao_msg
     - The compressed message store, 1R1W, 32 words of 64 messages, in one RAM wrapper whose tile groups each have their own buffered read and write controls.
   * - kao_conv
     - Layer parity and flip accumulation per context and iteration, the convergence verdict with the iteration score, the write-drop flags and the all-zero skip.
   * - kao_relay
     - Prior and strength tables, solution weight (the beat weight in kao_relay_weight, adder trees built from kao_adder_tree), candidate and best stores with selection, the fallback, and the read port for the committed hard decision. kao_relay_corr holds the conditioning stores, the copy of D1 to the other context and the phase-2 reads of correlated mode.
   * - kao_commit
     - Observable-mask table with its SECDED check, projection (an XOR tree over the 64 lanes of a column, accumulated over the 12 columns), patch and forward words to kao_window, the final flags of each window, escalation headers, one frame record per basis, and the frame sequencer with its output FIFO.
   * - kao_csr
     - APB registers, block state, the image loader and checker, static configuration (parameters, geometry, base table), interrupts and counters.
   * - kao_dma
     - AXI4 manager: image reads and escalation-ring writes.

Engine pipeline
---------------

``kao_sched`` issues at most one beat per cycle as a registered ``beat_t``. Each context offers one candidate unit (a layer or a pass) per cycle, and kao_sched_steer rotates the slots of both candidates and of the unit in progress before the grant is known, so the grant only selects among finished beats. A beat is in stage ``k`` in the ``k``-th cycle after its issue cycle (stage 0). Every beat, pass beats included, passes through every stage, so write-back order equals issue order and no bank sees two writes in one cycle.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Stage
     - Unit
     - Work
   * - 0
     - post, msg, relay, window
     - Bank read addresses from the slot descriptors (bank ``s``, address ``ctx * 12 + col``). Message read at the first beat of a layer (address ``ctx * 16 + layer``). With ``zero_msg`` the read is skipped and the old message is zero. Prior and strength reads for pass beats. Syndrome read at the first beat of a layer.
   * - 1
     - post, msg
     - Bank, message, table and syndrome data arrive and are registered. kao_window registers the syndrome word address in stage 0 and picks the word from its buffers in stage 1, then holds it until the next read. The parity of every bank and message word read is formed again beside the data path.
   * - 2
     - post, msg, relay
     - Injection for pass beats. ``P_old`` in column order and the beat's ``R_old`` are written to the line store with their parity. Solution, capture and fallback beats send the hard decisions of the bank data to kao_relay (``hard_beat_t``). The parity mismatches of the bank and message reads are registered.
   * - 3, 4
     - post, msg
     - Forward y shift, then x shift, of every slot into detector order. The bank and message read checks are reported on ``ecc_o`` and ``store_err_o`` in stage 3.
   * - 5
     - post
     - ``Q = sat(P - R_old)`` and the beat's parity contribution.
   * - 6, 7, 8
     - cnu
     - Beat minimum (6), accumulation over the layer (7), finalize with scaling and signs (8). Read-time parity reaches kao_conv in stage 6.
   * - last + 9
     - cnu, msg
     - The layer's new message is valid in cycle ``t_last + 9``, where ``t_last`` is the issue cycle of its last beat. kao_msg writes it in that cycle.
   * - W - 6, W - 5
     - post
     - ``R_old`` is read from the line store and registered.
   * - W - 4
     - post
     - ``DeltaR = R_new - R_old`` per edge, from the layer's new message and the registered ``R_old``. The parity mismatches of the ``R_old`` read are registered.
   * - W - 3, W - 2
     - post
     - Inverse y shift, then inverse x shift, into column order. ``P_old`` is read from the line store in W - 3 and registered in W - 2. The ``R_old`` check is reported on ``ecc_o`` in W - 3.
   * - W - 1
     - post
     - Merge of repeated columns, ``P_new = sat(P_old + sum)``, flip detection. The parity mismatches of the ``P_old`` read are registered.
   * - W
     - post, conv
     - Bank write with parity, unless the beat carries ``merge_next`` in that slot, is a solution or capture beat, or is a layer beat of a context whose drop flag is set. The write event reaches kao_conv. The ``P_old`` check is reported on ``ecc_o``.
   * - W + 1
     - post
     - A failing ``R_old`` or ``P_old`` read pulses ``store_err_o`` for the beat's context, unless the beat's write-back was dropped in W.

The write latency is ``W = max_beats + 12``, where ``max_beats`` is the longest layer of the image (1 to 4 beats), so W is 13 to 16. The first beat of a longest layer reaches stage ``W - 4`` exactly when the layer's new message appears. A shorter layer's message waits in a small FIFO in kao_post, which pops it at the layer's last beat.

Stage W - 1 takes one add per lane. A slot that carries ``merge_next`` passes ``P_old`` plus its own DeltaR to the same slot of the next beat, which holds the same column, and that beat adds its DeltaR to it instead of to ``P_old``. The sign of the unsaturated sum is the sign of ``P_new``, so the flip is an OR tree over the lanes whose sign differs from the registered ``P_old``, and the saturation stays off that path. W must not grow, because at the full size ``W + 3`` is exactly the 18-cycle distance between dependent layers (see Hazards).

The line stores are addressed by a free-running index of the engine clock. A beat writes both stores at the index of its stage 2 and reads them back in stage W - 6 (``R_old``) and stage W - 3 (``P_old``), at the index less W - 8 and less W - 5. Both stores register their enables and addresses, so kao_post presents them one cycle before the access. The write address is the next index, and the read enables come from the beat descriptors of stages W - 7 and W - 4. The subtract of the read address then feeds only the register copies inside the store. In the same way the bank write slots and addresses are registered in stage W - 1, and only the drop flag is applied in stage W.

The new-message FIFO pushes in the cycle in which kao_cnu is due to deliver a layer's message, which kao_post knows from the beat descriptor of stage 9. The FIFO stores the context and layer of that descriptor. The valid, context and layer of kao_cnu also drive the message store, so they arrive late, and kao_post only checks them against the descriptor in assertions.

Every engine unit registers its RAM access count, so CNT_SRAM sees an access one cycle after it happens. kao_post registers the counts of its line-store accesses and bank writes one cycle early and adds the bank reads of the issued beat in the access cycle. The engine clock runs at least 4 cycles past the last write-back, so no count is held while the clock is off.

Hazards
-------

A column written by a beat issued in cycle ``t`` can be read by a beat issued in cycle ``t + W + 1`` or later. kao_sched_board keeps a per-context scoreboard of window columns with a write in flight, and kao_sched issues the first beat of a layer only when none of the layer's columns, in any of its beats, is in flight. The beats of a layer then issue in consecutive cycles, so a layer is never split by a stall and the new message is always ready for its first beat. Injection beats enter the scoreboard like layer beats. Each column of the scoreboard has a 4-bit count that is loaded with ``W - 1`` when a beat that writes it leaves stage 0 and then counts down to zero. A column is in flight while its count is not zero or its beat is in stage 0. A layer without an unmasked edge has no columns but still reads and writes its message word, so it is held while any beat of its context is in flight, as if it conflicted with every column of the context. The count is loaded from the current W, so W must not change while beats are in flight. It changes only when an image loads.

Passes do not wait for the context to drain. Every pass starts at a point where no write of the context that is still in flight can change a posterior:

* A solution pass starts in the cycle after the converged verdict. Every layer write of the context that reaches write-back after the verdict is dropped.
* An injection or capture pass after an unconverged leg starts after the verdict of the leg's last iteration, and that iteration's last write is the last write of the leg.
* An injection pass after a solution pass follows it directly. The solution pass only reads, and because write-back is in order, every dropped layer write lands before the first injection write clears the drop flag.

The assertion ``ColumnHazard`` in kao_sched_board checks every issued beat, passes included, against the age of the last write of each column it reads, with the writes dropped after a converged verdict left out.

Two consecutive layers of one context never share a column in the layer order, and dependent layers are 3 layers apart. At the full size (3-beat layers, both contexts alternating) the distance between dependent layers is 18 cycles, and ``W + 3 - 1 = 17`` cycles after the first beat of a layer its last write has been done, so a full iteration over both windows takes 96 cycles without a stall.

A context never has more than two iterations in flight. kao_sched does not issue the first beat of iteration ``i + 2`` before the verdict of iteration ``i``. This lets kao_conv keep two flag sets per context, selected by ``iter_tag``.

Convergence and write drop
--------------------------

kao_conv clears the flag set of an iteration when the iteration's first beat reaches stage 6. It accumulates, per layer, the parity of every beat and records a failure at the layer's last beat. At write-back it records any flip. At the write event of the beat marked ``iter_last`` it gives the verdict, which kao_sched sees in the next cycle. A converged verdict sets the context's drop flag at the same edge, so the next write-back of the context is already dropped. The drop flag clears when an injection beat of the context reaches write-back. Verdicts of a context whose drop flag is set are not reported.

kao_conv also scores every iteration with the number of failing lanes summed over its layers, 0 to ``16 * Z`` (``ScoreW`` = 11 bits at 64 lanes). Lanes at or above Z arrive as 0. The count of a layer is formed in three register stages after its last parity event: eight-lane group counts (stage 7), the layer count (stage 8) and the add into the score of the flag set (stage 9). The score clears with the flag set. The verdict at stage W (13 or later) carries the score as ``verdict_score_o``, so the verdict timing is unchanged. A converged verdict always has score 0.

The iteration issued ahead of a converged verdict is abandoned when the solution pass starts, so its flag set is disarmed and never reaches a verdict. At the first injection write-back after the converged verdict (the one that clears the drop flag), kao_conv therefore arms both flag sets of the context again. That write-back comes before the first parity event of the next leg. The first injection beat, issued in cycle ``t``, writes back in cycle ``t + W`` (at most ``t + 16``), and the first layer of the next leg reaches stage 6 in cycle ``t + 18`` at the earliest, because the injection pass is 12 beats long.

Passes
------

A pass is 12 consecutive beats, one per block column ``j``. The beat of column ``j`` reads bank ``s`` at address ``ctx * 12 + j`` for every slot, which holds window round ``q = (s - bank_j) mod 8``. Slots of columns that do not exist are marked invalid. The kinds are:

* Injection: writes ``Lambda`` (leg 0) or the restart value (``restart`` set, strength set ``set``) at stage W. A beat with ``corr`` set (phase 2) writes ``Lambda1`` on every slot lane whose conditioning bit is 1 and ``Lambda`` elsewhere. The conditioning bits reach kao_post on ``inj_cond_i`` in stage 1 beside ``inj_prior_i`` and ``inj_prior1_i``, one bit per slot and lane in slot (bank) order. With ``corr`` clear they are ignored, and kao_top holds them at zero until a conditioning store drives them.
* Solution: sends the hard decisions to kao_relay, which adds the weight, writes the candidate store and selects at the end.
* Capture: like a solution pass, but its result becomes the committed hard decision. It is issued only for a window without a solution whose last leg is committed (see Fallback).

An injection pass of a restart leg can also carry ``fallback``. Its beats then send the hard decisions of the bank data, which is the posterior ``M`` at the end of the previous leg before injection, to kao_relay. The pass takes no extra beats and keeps its injection column order.

Solution and capture passes take the columns in ascending order, because kao_relay expects its hard decisions that way. An injection pass first takes the columns of the same-round entries of row 0 (row 1 when row 0 has no beats), which are the columns of the first layer of an ordinary window, and then the other columns, each group in ascending order. The first layer of the leg can then start before the last injection write has landed. kao_sched_steer derives the order from the base table (see Slot steering).

kao_relay takes each hard-decision beat through three stages before its word lands in the candidate store. The bank of the beat's column is looked up in stage 1 from the issued beat, the slots are rotated into round order and registered in stage 2, and the word is encoded and written in stage 3. The weight runs beside the write in stages 2 to 5. The selection is made in stage 6 of the pass's last beat, and the best pointer and ``solve_done`` change in stage 7, so ``solve_done`` comes 7 cycles after the issue of the last beat. The last write of a pass lands 4 cycles before its store can become the best, and no commit read of a context can come before its window result, which waits for ``solve_done``. The assertions ``CandidateIsBest``, ``SwapDuringWrite`` and ``ReadDuringWrite`` in kao_relay check that a write never goes to the best store and never shares its cycle with a swap or a commit read of its context. Because ``solve_done`` and the commit read latency are unchanged by the write stage, the 96-cycle iteration, the 106-cycle budget, ``ForwardAllowance`` and ``RecordAllowance`` keep their values.

kao_sched decides how a leg ends in the cycle its solution pass is granted, so the injection pass of the next leg follows the solution pass without a gap. It counts the solution, capture and fallback passes whose ``solve_done`` is still to come, and presents the window result only once that count is zero. For a leg that ends converged, the watermark and the deadline are sampled in that cycle.

Fallback
--------

A window that ends without a solution commits the end-of-leg hard decision of its completed leg with the lowest score. kao_sched classifies every leg as it ends. A leg that ends on its cap, also when a cut arrives at that boundary, has completed. A leg halted by a cut before its cap is cut, and a restart leg can be cut before its first iteration once its injection pass has been granted. Leg 0 is never cut before its first iteration. The score of a completed leg is the score of its last verdict.

Each context keeps a fallback flag and the score of the held fallback, both cleared when a window is taken. When a completed leg ends without a solution in the window and another leg starts, kao_sched compares the leg with the held fallback. The leg is kept when no fallback is held or its score is strictly lower, so the earlier leg wins a tie. The injection pass of the next leg is then issued with ``fallback`` set. kao_relay writes its hard decisions to the candidate store and swaps the stores at the end of the pass without a weight. Its writes and its ``solve_done`` follow the timing of a solution pass (see Passes).

When the window ends without a solution, kao_sched chooses as follows.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Last leg
     - Committed hard decision
   * - Completed, and no fallback held or its score strictly lower
     - A capture pass of the last leg
   * - Completed with a score equal to or above the held fallback
     - The fallback, without a capture pass
   * - Cut, with a fallback held
     - The fallback, without a capture pass
   * - Leg 0 cut, so no leg completed
     - A capture pass of the final posterior

A cut restart leg is never committed. kao_relay only ever holds a fallback while the window has no solution, so a first solution always replaces it through the ordinary selection. The committed read port returns the store under the best pointer, which is the fallback when the window ends on it.

Slot steering
-------------

The csr image loader places each base entry in the slot ``(bank_j - o) mod 8`` of its beat, so the base table is indexed by row, beat and base slot. At issue, the entries of a layer of window round ``r`` are rotated by ``r`` into physical slots, ``s = (base slot + r) mod 8``. Only the descriptors move. Bank ``s`` feeds datapath slot ``s``, so the datapath has no crossbar. The x shift of an entry is held in lanes (``a * m``).

kao_sched_steer keeps the column set of every beat and row and the injection order in registers. A walk over the 16 beats of the base table refreshes one beat per cycle, and the injection order is ranked one column per cycle in the first 12 steps of the same loop. The registers therefore lag a change of the table or of the row beats.

The loader marks every such change with ``table_update``, which is high for one cycle, in the first cycle that shows the new table or geometry. kao_sched_steer then counts whole walks. The first walk after the update may be partial, the second refreshes every beat, and the third ranks the injection order from row sets that already hold the new table. ``tables_settled`` is set in the cycle after the third walk ends, at most 49 cycles after the update, and is cleared in the update cycle itself. A further update restarts the count, so a table written during a walk is always covered. kao_sched takes a window (``win_ready_o``) only while ``tables_settled`` is set. The assertions ``WindowWhileUnsettled`` and ``BeatWhileUnsettled`` in kao_sched check that no window is taken and no beat is issued before that, and ``SetsSettled`` in kao_sched_steer compares the registers with a parallel decode of the table whenever ``tables_settled`` is set.

If you drive the table or the geometry directly in a testbench, raise ``table_update`` in the first cycle of every change. The assertion ``ChangeHasUpdate`` fails on a change without it. The window then waits for the walks by itself.

Configuration load
------------------

kao_csr_loader streams the image through kao_csr_parser, which follows the image layout, folds the CRC, captures the parameters and the geometry and forwards the table lines, and through kao_csr_checker, which checks each base entry and places it in the base table. A word reaches the checker verdict two cycles after the parser decodes it.

Some state is derived from the tables after their words have been written. The loader does not finish at the verdict of the last word. It waits in a settle phase until every such state has settled, and only then reports the load done, so CFG_DONE, CFG_VALID and IRQ_STATUS.CFG_DONE are set with the derived state complete, wherever the tables sit in the image. A rejected image finishes at once, because nothing runs without CFG_VALID.

.. list-table::
   :header-rows: 1
   :widths: 24 18 30 28

   * - Derived state
     - Unit
     - Complete after
     - Settled when
   * - Column sets and injection order
     - kao_sched_steer
     - Three walks after the last ``table_update``, at most 49 cycles
     - ``tables_settled`` from kao_sched_steer (inside kao_sched) is set
   * - Lane columns
     - kao_csr_parser
     - 64 cycles after the geometry word of the basis
     - No lane fill runs

``table_update`` is raised for the LOAD command, which clears the base table and the geometry, for every base word that the checker places and for every geometry word. Each basis fills its own lane columns, so a geometry word of one basis never cuts the fill of the other short. The loader assertions ``GoodFinishSettled`` and ``UpdateWhileSettling`` check the order of these events.

The other tables need no settle phase. kao_relay writes a prior or strength line in the cycle after the line's last word leaves the parser, and kao_commit writes an observable-mask line in that cycle itself. The last image word is the CRC word, which writes no table, and its verdict comes at least two cycles after the last table word leaves the parser, so every line has been written before the settle phase starts. kao_window, kao_ingress, kao_post and kao_conv read the base table and the geometry directly and keep nothing derived from them.

With the image layout of the specification, the last base word is followed by 578 words and the last geometry word by 611, so every state has settled before the last word arrives and the settle phase lasts one cycle.

The parser decides the word-level checks in its decode stage, from the word and from the parameters and geometry already captured. The phase-2 iteration sum of word 2 adds the caps of the legs below the leg limit and the phase-2 cap in 10 bits. The GEOMETRY check compares the Z geometry word with the captured X sizes. The PAIRING check decodes both partner tables into 12 x 12 relations (X column by Z column) and compares them, so it needs no search over the columns. The partner table is captured into ``geom[basis].partner`` with every column unpaired while the mode is clear, so a unit that reads the table outside correlated mode finds no pairs. The partner word raises no ``table_update``, because the slot steering does not depend on it.

Observing the issue
-------------------

Testbenches can watch the issued beat at ``u_sched.beat_o`` below the ``kao_top`` instance (the net ``beat`` in kao_top). It is a registered ``beat_t`` in the ``clk_i`` domain, holds at most one beat per cycle and is valid in stage 0 of the beat. kao_sched keeps this signal and the meaning of its fields stable.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Condition on ``beat_o``
     - Meaning
   * - ``valid``
     - A beat issues in this cycle, for context ``ctx``
   * - ``valid``, ``kind == BeatLayer``, ``first``, ``iter_first``
     - Context ``ctx`` starts an iteration (the first beat of the first layer of its walk)
   * - ``valid``, ``kind == BeatLayer``, ``last``, ``iter_last``
     - Context ``ctx`` issues the last beat of an iteration
   * - ``valid``, ``kind != BeatLayer``, ``first``
     - Context ``ctx`` starts a pass of kind ``kind``
   * - ``valid``, ``kind == BeatInject``, ``fallback``
     - The injection pass also keeps the end of the previous leg as the fallback

An iteration can start and then be abandoned, when it was issued ahead of the converged verdict of the iteration before it. It is not counted in the window's iteration count.

At the full size (3-beat layers, 8-round windows), with both contexts in their layers and no pass of either context in between, the iteration starts of one context are exactly 96 cycles apart. The kao_sched unit test checks this spacing.

Detector FIFO
-------------

Each basis has a 64-round FIFO. Round ``r`` is loaded into the buffers of windows ``floor(r / 4) - 1`` and ``floor(r / 4)``, where they exist, and is freed once its last load is done. Rounds 0 to 3 have one load, and every later round has two, the last window's rounds included, because the window before the last one always holds them too. Both buffers of a basis load in round order, so rounds are freed in order. The FIFO level is the number of rounds written and not yet freed.

Both FIFOs share one ``kao_ram_1rw`` of 128 words, the instance ``u_ingress.u_fifo`` below kao_top. Round ``r`` of basis ``b`` (X = 0, Z = 1) is at address ``b * 64 + (r mod 64)``. Every word carries SECDED check bits above its detectors, 8 per 64-bit segment:

.. list-table::
   :header-rows: 1

   * - Bits
     - Content
   * - 63:0
     - Detectors of row 0, lane ``l`` in bit ``l``
   * - 127:64
     - Detectors of row 1, lane ``l`` in bit ``64 + l``
   * - 134:128
     - Hamming bits of segment 0 (data bits 63:0)
   * - 135
     - Overall parity of segment 0
   * - 142:136
     - Hamming bits of segment 1 (data bits 127:64)
   * - 143
     - Overall parity of segment 1

In a segment, data bit ``i`` takes the code position of the ``i``-th integer from 3 up that is not a power of two. Hamming bit ``k`` is the parity of the data bits whose position has bit ``k`` set, and the overall bit is the parity of the segment's data and Hamming bits. A reduced-lane build keeps the layout with ``DetW = 2 * Lanes`` data bits and ``secded_check_width(DetW, 64)`` check bits above them.

A round word is written once, from the holding register, when its beat has been accepted and the RAM is free. It is read once for each window buffer that loads it, so rounds 0 to 3 are read once and every later round twice, for windows ``floor(r / 4) - 1`` and ``floor(r / 4)``. A read granted in cycle ``t`` (``fifo_rd_gnt_o``) takes the RAM word at the end of ``t``. The decoder checks and corrects it in ``t + 1``, and the corrected word appears on ``fifo_rd_data_o`` with ``fifo_rd_err_o`` in ``t + 2``, when kao_window writes it into the buffer. The load latency from the grant to the buffer write is therefore 2 cycles, one more than without the check. A window is offered only when neither stage of the load pipeline holds a word for its buffer.

kao_ingress reports every failing read on ``ecc_o`` (unit ``EccIngress``) in cycle ``t + 2``. A word with a single error counts as corrected, and a word with a double error as uncorrectable. ``store`` is ``StoreFifo`` and ``addr`` the RAM address of the round. ``fifo_rd_err_o`` is set with an uncorrectable word, whose data is passed on as read. kao_window then sets ``store_err`` in the descriptor of the window whose buffer took the word. A flip stays in the word until the round is written again 64 rounds later, so when both reads of a round in rounds ``4k + 4`` to ``4k + 7`` fail, windows ``k`` and ``k + 1`` are both flagged. Corrected words are not written back.

Window hand-over
----------------

kao_window offers a window to kao_sched with ``win_valid_o`` once the previous window of the basis has been released and its buffer returned (after its escalation record, if any, has left), the buffer holds every round of the window and the patch and forward of the window before are applied. The skip decision of kao_conv uses ``round_nonzero_o``, which is stable while the window is offered. kao_sched takes the window, runs it, and presents ``win_result_t`` to kao_commit. kao_commit reads the 12 committed hard-decision words from kao_relay, copies the window's frames into the record of its basis (see Frame records), sends 12 patch words (one per column) to kao_window and then releases the window, 15 cycles after it accepted the result, in either mode. kao_window pushes the escalation record when asked, patches the next buffer, adds the residual forward when the window forwards, and returns the released buffer to loading.

A window buffer is never written between hand-over and release. Assertions in kao_window_store check that no FIFO load, patch word or buffer return reaches the buffer of the offered or decoding window.

Window ``k`` always sits in buffer ``k mod 2``. Each buffer keeps its window index, the number of rounds loaded and, in a register of its own, the next round it loads (``4k`` plus the rounds loaded), so the FIFO request compares start from flops. At release the buffer of window ``k`` waits for its escalation record, if any, and then returns as the buffer of window ``k + 2``. The patch walk starts at the same release and patches the buffer of window ``k + 1``. Window ``k + 1`` is offered only after the walk and the return are done.

Store errors
------------

kao_sched keeps a STORE_ERR bit per context. In the cycle in which it takes a window (or skips it), the bit is loaded with the window's ``win_i.store_err``, which kao_window sets when a round loaded into that buffer was read with an uncorrectable error. In every later cycle the bit is set by ``store_err_i`` of its context. The result register takes the bit, ORed with ``store_err_i`` of the same cycle, when it loads the window's result, and after that the bit is no longer read. So a pulse counts for a window from the cycle after its take up to and including the cycle in which its result is loaded:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Pulse of context ``c`` in the cycle
     - Flags
   * - in which a window of ``c`` is taken
     - No window. The pulse comes from a read made before the take.
   * - after the take, up to the load of the result
     - That window
   * - after the load of the result, up to the next take
     - No window
   * - while ``c`` holds no window (idle or loading)
     - No window

A read for window ``k + 1`` is made only after its take, so it never flags window ``k``. The units must therefore report a failing read of a window's decode before its result is loaded. The last reads of a window are the line-store reads of its last layer (``P_old`` in stage W - 3) and the reads of its last solution or capture pass. kao_sched sees the verdict of that beat in W + 1 and loads the result in W + 3 at the earliest, so a pulse that follows its read by at most 6 cycles is always counted. Pass reads end before ``solve_done``, which kao_sched waits for.

A message read can be made by the iteration issued ahead of a converged verdict, which is then abandoned and must flag no window. kao_msg therefore reports a failing read with the ``iter_tag`` of its beat (``store_err_tag_o``), and kao_sched takes these pulses apart from the other units on ``msg_store_err_i`` and ``msg_store_err_tag_i``, together with the drop flags of kao_conv on ``drop_i``. A pulse is handled as follows:

* While the drop flag of its context is set, the pulse is discarded. In that time only the abandoned iteration reads the message store, because the solution and injection passes do not read it and the first iteration of the next leg carries ``zero_msg``.
* Otherwise the pulse sets a held bit of its context and tag.
* At the next verdict of the context, whose tag is the parity of the leg's verdict count, the held bit of that tag is moved into the STORE_ERR bit. The held bit of the other tag, which belongs to the iteration issued ahead, is moved in as well after an unconverged verdict and cleared after a converged one. Both held bits are then clear. A take also clears them.

.. list-table:: Message-store error timing, for a read in stage 0 of a beat issued in cycle ``t``
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycle
   * - Pulse on ``msg_store_err_i`` with the tag
     - ``t + 3``
   * - Verdict of the iteration before, and the drop flag when it is converged
     - ``t_L + W + 1``, where ``t_L < t`` is the issue cycle of that iteration's last beat
   * - STORE_ERR bit set by a held bit
     - The cycle after the verdict that moves it

A beat of the iteration issued ahead can report before or after the verdict of the iteration before it, because ``t + 3`` can fall on either side of ``t_L + W + 1``. A report that comes first is held and then cleared by a converged verdict, and one that comes later finds the drop flag set. A read of an iteration that is kept reaches STORE_ERR at the latest in W + 2 after that iteration's last beat, and the result is loaded in W + 3 at the earliest, so no held error is lost. The assertion ``MsgErrNotHeldAtResult`` in kao_sched checks that no held bit remains when a result loads, and ``MsgErrUnderDropIsAbandoned`` checks that every pulse under the drop flag carries the tag of the abandoned iteration. The message data path and the report of ``ecc_o`` are unchanged, so no stage lies between the issue of a beat and its write-back and the error is still counted and logged.

kao_post needs no tag. Its line-store flags already leave out every beat whose write-back is dropped, and a bank word read by the abandoned iteration is read again by the solution pass of the same leg before the context writes it, so its flag changes no window (see Parity of the engine stores).

kao_commit decides the window's STORE_ERR at the close of its record. It starts from the result's ``store_err`` and ORs in ``rd_err_i`` of every committed-word read and the uncorrectable flag of every mask word of the window's commit read. The close takes the checks of column 11, so an error in the last column's words flags the window itself. The final flags (converged cleared and unconverged set when STORE_ERR is set, escalated when unconverged and ESC_RING_SIZE was not 0 at the accept) go into the record's status beat and, one cycle later, into the release header and ``release_escalate_o``. kao_window takes the forward from that header and kao_csr counts converged, unconverged and forwarded windows from it.

.. list-table:: Commit read timing, in cycles after the read of a column
   :header-rows: 1
   :widths: 40 15 45

   * - Event
     - Cycle
     - Parameter
   * - Committed words and ``rd_err_i`` from kao_relay
     - 1
     - ``RelayLatency``
   * - Patch word to kao_window
     - 2
     - ``RelayLatency + 1``
   * - Corrected mask word registered, ``ecc_o`` of the read
     - 2
     - ``ObsLatency``
   * - Projection of the column, and the close for column 11
     - 2
     - ``ProjectLatency``, the later of the two latencies
   * - Release, after the column 11 read
     - 3
     - ``ReleaseDelay``, the later of the close plus 1 and the last patch word plus 1

``RelayLatency`` is a single localparam of kao_commit. When the relay's read latency changes, only that value changes; the committed words are delayed to the projection, and the close and the release move with it. With a latency of 1 the release is 15 cycles after the accept, as before the check was added, and the record closes in cycle 14 instead of 13. ``ForwardAllowance`` (128) and ``RecordAllowance`` (203) keep their values, because neither the release time nor the accept spacing changes (see Frame records and Patch and forward walk).

``ecc_o`` reports each mask read with a failing check two cycles after the read, with store ``StoreObs`` and the word address ``basis * 12 + col``. It is zero in every other cycle.

Frame records
-------------

kao_commit holds one frame record per basis in flops, so that a window's buffer and its relay store can be released before its frames have left. A record is 3,187 bits:

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Field
     - Bits
     - Content
   * - Status
     - 32
     - The status beat with the final flags of the window, written at the close
   * - First round, last round
     - 16, 2
     - Round number of window round 0, and the last committed window round (0 to 3)
   * - Debug
     - 1
     - The DEBUG sample of the window result
   * - Frame updates
     - 4 x 16
     - The observable update of each committed round
   * - Fault bits
     - 4 x 12 x 64
     - The committed hard decision of window rounds 0 to 3, written only for a debug window

kao_sched samples CTRL.DEBUG for each context in the cycle in which the context's window ends (it enters its result phase), and copies that sample into the ``debug`` field of the result when it loads its result register. That bit alone decides whether the fault bits are copied and the correction beats are sent. kao_commit accepts a result only while the slot of the result's basis is free, and it offers ``record_free_o`` to kao_sched for each basis. kao_sched loads a context's result into its result register only when that slot is free, so a context that waits for its slot never holds the other context's result behind it. Such a context keeps the DEBUG sample of its window's end through the wait. The read of the 12 columns (cycles 1 to 12 after the accept) serves the projection, the patch and the record at once. The fault-bit write enables are decoded one cycle ahead into 48 flops per slot, 96 in all (one per column and round, marked ``keep``), so each enable drives one 64-bit word. The header and the frame updates are written together with the projection of column 11 in cycle 14, which closes the record. The header is written only then because the flags are final only after the checks of the last column (see Store errors). After the reads the commit stays busy for one cycle per status and round beat, as it did when it pushed these beats itself, so it takes the next result 18 cycles after an accept of a window with 4 committed rounds. This keeps the accept times, and with them the deadline cuts, of the operating mode as they were.

The sequencer emits closed records whole, in the order in which they closed, which is the accept order. It starts a record in the cycle after it closes, or in the cycle of the last beat of the record before it, and takes one beat per cycle: the status beat, then for each committed round its round beat and, for a debug record, its 24 correction beats. The correction word is chosen by an AND-OR over both slots with a one-hot beat position, so the select of each word gates only its own 32 bits. A register stage sits between the sequencer and the 16-beat output FIFO, and the slot is free again in the cycle after the sequencer has taken its last beat. With no record ahead, the first beat of a window is valid on the port 18 cycles after the accept, 3 cycles after the release.

A debug record is 101 beats at most. With a consumer that holds TREADY high, a record can wait behind one older record of the other basis, so a slot is free at most 202 cycles after its window was accepted. The older record started no later than that accept, because it was accepted at least 16 cycles earlier and closed 14 cycles after its own accept, or it waited for a record of the first basis that had left before the accept. The record of the window then starts at the older record's last beat, so the close in cycle 14 does not move the bound. A window of the other basis accepted just before that can hold the commit for 18 more cycles, and the next window of the basis cannot be presented earlier than 16 cycles after the accept of the one before, so a window waits at most 203 cycles at commit. After a debug window the deadline of the next window of its basis is charged 203 cycles for each later window (``RecordAllowance``, see Deadline pipeline). An operating-mode record is 5 beats at most. The kao_commit unit test (``commit`` in ``make test-unit``) measures the longest wait at 183 cycles in a directed sequence that places a record behind one of the other basis, and fails on a wait above 203.

The block reports DRAINED only when kao_commit is idle: no read in progress, no release pending, both slots free, the register stage empty and the output FIFO empty. A consumer that holds TREADY low loses no beat. It first fills the FIFO, then stalls the sequencer, and then holds back the results of the basis whose slot is full.

Patch and forward walk
----------------------

The residual forward of the decoding algorithm is linear in the committed hard decision, so it shares the walk of the boundary patch. Write ``h0`` to ``h3`` for the committed words of a column in window rounds 0 to 3, and ``s0`` to ``s3`` for the patched detector words of a row. Each valid base entry of row ``i`` adds one shifted word to row ``i`` of round 0 of window ``k + 1``, and a forwarding window also adds the sum of its own detector rounds:

.. list-table::
   :header-rows: 1
   :widths: 24 28 48

   * - Term
     - Patch only
     - Forwarding window
   * - Offset-1 entry
     - ``shift(h3)``
     - ``shift(h0 ^ h1 ^ h2 ^ h3)``
   * - Offset-0 entry
     - Not walked
     - ``shift(h0 ^ h1 ^ h2 ^ h3)``, or ``shift(h1 ^ h2 ^ h3)`` when round 0 of the row is not a layer of the window
   * - Row syndrome
     - None
     - ``s0 ^ s1 ^ s2 ^ s3``, without ``s0`` when round 0 of the row is not a layer of the window

Round 0 of a row is missing from the iteration order only in the first window, when the basis is not the memory basis or the row's bit of the first-round row mask is clear. A row with zero beats has no entries, and its syndrome sum is forced to zero. Lanes at or above Z are cleared by the shifters and by the lane mask on the syndrome sum.

A window forwards when its final flags say unconverged and not final. kao_window takes this decision from the flags of the release header, which kao_commit fills only after the window's STORE_ERR is known, so a window flagged during its commit read forwards like any unconverged window, and converged, skipped and final windows walk exactly as the patch alone did. The patch words go out during the commit read, before the decision, so the patch word (``patch_word_t``) carries all three sums of a column for every window:

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Field
     - Content
     - Used for
   * - ``boundary``
     - ``h3``
     - Offset-1 entries of a window that does not forward
   * - ``full``
     - ``h0 ^ h1 ^ h2 ^ h3``
     - Every entry of a forwarding window, apart from the case below
   * - ``late``
     - ``h1 ^ h2 ^ h3``
     - Offset-0 entries of a forwarding window whose row has no round-0 layer

kao_window_patch keeps the three words of each of the 12 columns in flops (2,304 per basis). At release, it latches the forward decision, the row sums of the released buffer and the round-0 flag of each row. The released buffer cannot return before that edge, because the return follows the release by at least one cycle. The walk then takes one entry per cycle, lowest table position first, through a select stage (which also picks one of the three words), a y-shift stage and an x-shift stage, and XORs the result into the patch word of its row. The row sums use the apply stage in the first cycle of the walk, before the first entry reaches it. Every write goes to the buffer of window ``k + 1``, which is neither offered nor decoding.

With ``N`` walked entries, the walk is busy for the following number of cycles after the release cycle. Window ``k + 1`` can be offered in the cycle after the walk ends.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Released window
     - Walked entries ``N``
     - Busy cycles
   * - Converged, skipped, final
     - Valid offset-1 entries
     - ``N + 3``, or 0 when ``N`` is 0
   * - Forwarding
     - Every valid entry (at most 48)
     - ``N + 3``, or 2 when ``N`` is 0

A full basis of 48 entries keeps the walk busy for 51 cycles, well within the 128 cycles that the deadline reserves for it (``ForwardAllowance``).

Deadline pipeline
-----------------

A register holds the allowances of the deadline formula for zero, one and two later windows, clipped at zero, once with the share ``DEADLINE / 4 + 128`` and once with ``RecordAllowance`` (203 cycles) added to it. It is loaded from DEADLINE in every cycle, so the add and subtract of the allowance never meet the cycle count in one path.

Each basis keeps the DEBUG sample of the window ahead in a flop of its own (``ahead_debug_q``), which is cleared at RUN. kao_commit drives ``release_debug_o`` with the ``debug`` field of the result it releases, and the flop loads it on the release edge, the same edge on which the window index advances. CTRL.DEBUG does not reach kao_window.

Each basis then forms its deadline in three more register stages: the reference time together with the allowance selected by the flag of the window ahead and the number of later windows, their sum, and the compare with the cycle count. Because the flag and the window index change together, the selected allowance always belongs to the window whose reference it meets. A new DEADLINE value shows in ``deadline_hit_o`` four cycles after it reaches kao_window, and a new window index or number of later windows three cycles after it changes.

The reference of a window that holds ``L`` is the cycle count that ``last_time_q`` stores in the first cycle in which ``L`` is known and its round has arrived. Because ``last_time_q`` is not cleared at RUN, the reference register takes the cycle count directly in that cycle, with its valid bit, so a release in the next cycle is measured from the new time. The latency for CNT_MAX_LATENCY is taken from the same register at the release, and the assertion ``LatencyReferenceValid`` checks that it is valid at every release outside RUN.

Correlated mode
---------------

With ``params.corr_mode`` set, kao_sched runs every window in two phases and kao_relay carries the phase-1 decision (D1) of each window to its partner window of the other basis. With the mode clear, none of the states, stores or signals below is used, and the beats, decisions, counters and timing are those of the block without the mode.

Phases in kao_sched
~~~~~~~~~~~~~~~~~~~

Phase 1 runs as a window runs with the mode clear. Where kao_sched would enter its result state, it enters ``PhaseDeliver`` instead, after any pending ``solve_done`` has arrived. A skipped window passes through ``PhaseWaitDone`` for one cycle first, so that the exchange sees its window index before the delivery starts. On the way into ``PhaseDeliver`` kao_sched decides whether the window must send a token: it must when it was skipped or when its STORE_ERR bit (with ``store_err_i`` of the same cycle) is set.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Work and exits
   * - ``PhaseDeliver``
     - Requests the copy or token from kao_relay and waits for ``xchg_done``. It goes to its result at once when the partner window does not exist. When the partner window has already committed, nothing is delivered and the window goes on as if it had delivered. After a delivery the window goes to ``PhasePartner``, or to its result when it sent a forced token or its phase 1 ended with a cut flag.
   * - ``PhasePartner``
     - Waits until the delivery of the partner window for the same window index is in. A copy starts phase 2. A token, a partner window that commits without delivering, or a partner window that turns out not to exist ends the window.
   * - Phase 2
     - One leg in ``PhaseInject``, ``PhaseLayers`` and ``PhasePass`` with the context's ``corr`` bit set, as described below. Its end goes to ``PhaseWaitDone`` or straight to the result, never to another leg or a capture pass.

In every cycle of ``PhaseDeliver`` (while a delivery is due) and of ``PhasePartner``, a set ``deadline_hit_i`` or ``watermark_hit_i`` ends the window with D1. The flag of each cut that is set in that cycle is ORed into the flags of phase 1. A window cut before its ``xchg_done`` withdraws its request, so its partner receives nothing. The engine clock enable does not count a window in either wait, so the engine clock can stop while both contexts wait.

Phase 2 starts from ``PhasePartner`` by loading the context as for a new leg: the leg count is incremented, the iteration counts and the cut marks of the leg are cleared (the flags of phase 1 stay), and the cap is ``params.corr_cap``. Its injection pass carries ``beat.corr`` with ``restart``, ``set`` and ``fallback`` clear. Because the leg index is not 0, the deadline and the watermark cut it at an iteration boundary as they cut a restart leg, also before its first iteration. A converged phase 2 issues a solution pass with ``beat.corr`` set. kao_relay answers that pass with ``solve_done`` and ``solve_corr``, and the context takes ``solve_corr`` as its CORRELATED bit. A window with that bit set enters its result with converged set and unconverged clear. The phase-2 leg never becomes a fallback.

Exchange bookkeeping
~~~~~~~~~~~~~~~~~~~~

``kao_sched_corr`` keeps, for each receiving context, one delivery slot (valid, copy or token, window index) and the index of the last window that the context committed. Both are cleared by ``run_i``. The partner state that the context state machines see (partner window exists, has committed, delivered a copy, delivered a token) is registered, so it lags the slots and the commits by one cycle. A delivery of context ``c`` sets the slot of the other context when ``xchg_done`` arrives, unless the receiving window has committed by then. The slot of a context is cleared when that context commits the window named in it. A copy therefore stays in the conditioning store until the window that uses it has committed. No copy may write a conditioning store while a phase-2 beat of its context still reads it. A cut can end phase 2 at its first boundary while its injection pass is still being issued, so kao_sched holds the result of a phase 2 in ``PhaseWaitDone`` while a phase-2 pass of the context is in progress or its last beat is in the beat register. The slot is therefore freed only after the last read of the pass.

A context requests a delivery only while the receiving slot is free. This also holds for tokens, which carry no data but must not overwrite an unread delivery. The partner window of window ``k`` exists while the last round of the other basis is unknown, or when that basis has rounds and its last window index is ``k`` or later. Window indices are compared modulo ``2^14``.

The shared rounds sent with a request are the rounds that both windows hold, taken from the window's own round count and, for the other basis, from its last round when that is known (8 rounds otherwise). Round 0 of window 0 is never shared. If STOP arrives between the X and Z beats of a round after the delivery has started, the copy can hold one round that the receiving window does not have. That round has no columns in the receiving window, so it changes no posterior, but the copy can count as non-zero where a model finds it zero.

Handshake
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Signal
     - Direction
     - Meaning
   * - ``xchg_req[c]``
     - sched to relay
     - Registered level, raised while context ``c`` is in ``PhaseDeliver``, its partner window exists and has not committed, and the receiving slot is free. It drops in the cycle after ``xchg_done`` or when the window leaves the state, which cancels the delivery.
   * - ``xchg_token[c]``
     - sched to relay
     - Forces a token (skipped window or phase-1 STORE_ERR). Stable while ``xchg_req[c]`` is set.
   * - ``xchg_shared[c]``
     - sched to relay
     - One bit per window round that both windows hold. Stable while ``xchg_req[c]`` is set.
   * - ``xchg_done[c]``
     - relay to sched
     - One-cycle pulse, only while ``xchg_req[c]`` is set, when the copy or token has been delivered
   * - ``xchg_copy[c]``
     - relay to sched
     - Valid with ``xchg_done[c]``, set for a copy and clear for a token
   * - ``cond_held[c]``
     - sched to relay
     - The conditioning store of context ``c`` holds a copy that its window may still read
   * - ``beat.corr``
     - sched to relay and post
     - Set on the injection and solution passes of phase 2
   * - ``solve_corr``
     - relay to sched
     - Valid with ``solve_done``, set when the phase-2 decision was selected
   * - ``corr_leg_o``
     - sched to csr
     - One-cycle pulse with the first beat of every phase-2 injection pass, for CNT_CORR_LEGS
   * - ``corr_win_o``
     - sched to csr
     - One-cycle pulse when kao_commit accepts a result with ``correlated`` set, for CNT_CORR_WINS

Copy and token in kao_relay
~~~~~~~~~~~~~~~~~~~~~~~~~~~

kao_relay decides between copy and token without reading a store. For every context and physical solution store it keeps 8 flags, one per window round, that tell whether a paired column has a set bit in that round. A solution, capture or fallback pass collects them from its hard decisions and writes them for the candidate store with its last beat. A request sends a copy when ``xchg_token`` is clear and a flag of the best store is set in a shared round. Otherwise ``xchg_done`` follows one cycle after the request with ``xchg_copy`` clear.

A copy takes one receiver column per cycle, in column order 0 to 11. For a paired receiver column ``j`` it reads column ``p(j)`` of the sender's best store, and it reads nothing for an unpaired column:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Cycle after the read
     - Step
   * - 0
     - Read of the sender's best store, through the same port mux as the commit read
   * - 1
     - SECDED check and correction, rounds outside ``xchg_shared`` cleared, an unpaired column set to 0
   * - 2
     - SECDED encode and write of word ``j`` of the receiver's conditioning store

``xchg_done`` comes 16 cycles after the request is raised (12 read cycles, the two pipeline stages and the decision and done cycles). An uncorrectable word in any read of the copy sets ``store_err_o`` of the sender and ends the copy as a token, although its 12 writes have been made. The receiver never reads them, because its slot holds a token. A write is made only while the request is still set, so a cut sender stops writing within a cycle.

Phase-2 reads
~~~~~~~~~~~~~

Every beat of a phase-2 pass reads word ``beat.col`` of the context's own conditioning store in stage 0, and every beat of the phase-2 injection pass also reads the same column of its best store (D1). Both words are corrected in stage 1 and turned into slot order with ``col_bank``. The conditioning word goes to kao_post as ``inj_cond``, which selects ``Lambda1`` in place of ``Lambda`` for every set bit of an injection beat with ``beat.corr``. Outside phase-2 passes ``inj_cond`` is zero. No stage is added between issue and write-back, so W and the 96-cycle iteration are unchanged.

The weights under ``Lambda'`` use the weight pipeline of the solution passes. In stage 2 the bits of a beat are split by the registered conditioning bits: the bits without one are weighed with ``Lambda`` by ``u_weight`` and the others with ``Lambda1`` by a second instance, ``u_weight1``, and the accumulator in stage 5 adds both. The phase-2 injection pass sends no hard decisions, so its D1 word takes their place in stage 2, and the sum of the pass is kept as ``W1'`` of the context instead of reaching a selection. The phase-2 solution pass sums ``W2`` the same way. Its selection swaps the stores when phase 1 found no solution or ``W2 < W1'``, and otherwise keeps D1. It leaves the best weight and the solution flag of phase 1 as they were, and reports the choice with ``solve_done`` as ``solve_corr``. With the mode clear every conditioning bit is zero, so ``u_weight1`` adds zero and the weights are those of the block without the mode.

Conditioning store checks
~~~~~~~~~~~~~~~~~~~~~~~~~

The conditioning store of context ``c`` is the instance ``u_relay.u_corr.g_cond[c].u_store``, 12 words of 576 bits with the layout of a solution store (window round ``q``, lane ``c`` in bit ``64q + c``, check bits 575 to 512). Its reads are reported on ``ecc_o`` with store ``StoreCond`` and address ``16 * c + col``. The copy reads and the phase-2 D1 reads are reported as reads of the solution store, with ``StoreBest`` and the address of the commit read. An uncorrectable word in any of these reads pulses ``store_err_o`` of the reading context (the sender for a copy), two cycles after the read.

SRAM accesses
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Accesses per window
   * - Copy
     - One read per paired column (at most 12) and 12 writes
   * - Token
     - None
   * - Phase-2 injection pass
     - 12 conditioning-store reads and 12 best-store reads, beside the prior reads of any pass
   * - Phase-2 solution pass
     - 12 conditioning-store reads, beside the accesses of any solution pass
   * - Phase-2 iterations
     - As for any iteration (see SRAM access budget)


Time-sliced code blocks
-----------------------

The build parameter ``KAO_BLOCKS`` (``Blocks`` in ``kao_pkg``, 1 to 4) sets the number of code blocks that share the engine. The full-size build has 4 and the simulation default is 4. Block ``b`` owns context ``2b`` for X and context ``2b + 1`` for Z, so ``Contexts`` is ``2 x Blocks`` and a packed array over blocks and bases has the bits of an array over contexts in context order. The top uses this at every boundary between a per-block unit and a shared one.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Instance
     - Shared or per block
   * - ``g_block[b].u_ingress``, ``g_block[b].u_window``
     - One per block, with the block's FIFOs, window buffers, patch, forward, deadlines and escalation records
   * - ``u_sched``, ``u_post``, ``u_cnu``, ``u_msg``, ``u_conv``
     - Shared. The stores deepen by the context index and keep their width
   * - ``u_relay``
     - Shared tables and selection, with a solution and a conditioning store region per context
   * - ``u_commit``
     - Shared commit read and mask table, a frame record slot per context and a frame sequencer and output FIFO per block
   * - ``u_dma``, ``u_csr``
     - Shared, with an escalation queue of two records per context and a register bank per block

Arbitration
~~~~~~~~~~~

kao_sched grants the engine one unit at a time, a layer of a window or a pass. A context requests when its next unit is ready and the context's scoreboard does not hold it back (see Hazards). ``kao_sched_arb`` picks among the requests in round-robin order, starting after the context granted last. The FIFO fill plays no part in the grant, so a block above the watermark waits for its turn like the others and is relieved only by its cuts. The round-robin mask is a register, so the pick in each cycle is one find-first over that cycle's requests, and only the granted unit reaches the slot steering, which exists once. Nothing is added between a beat's issue and its write-back, so the write-back distance ``W`` and the 96-cycle iteration of one block are unchanged. With one block running, the two requesters alternate as the X/Z order of a single block did, and the beats, counters and timing are those of the 1-block build. A second instance of the arbiter picks the context whose result is loaded into the result register, by the same rule as before.

The grant is not registered a cycle ahead of the steering. A registered grant would delay every unit freed by a verdict, a deadline or the watermark in the cycle it arrives, which changes the timing of a single block. The path from the requests through the find-first and the steering into the beat register is therefore the longest in kao_sched, and it is checked by the full-size synthesis.

An eligible context is granted before any other context is granted twice. The arbiter holds this as the assertion ``GrantedWithinOthers``, and ``formal/kao_arb_2.sby``, ``kao_arb_4.sby`` and ``kao_arb_8.sby`` prove it by k-induction at 2, 4 and 8 requesters.

kao_sched is split into ``kao_sched`` (the unit top, the arbiters, the beat register and the result register), one ``kao_sched_ctx`` per context (the window state machine, legs, cuts, phases), ``kao_sched_steer`` (slot steering), ``kao_sched_board`` (scoreboard) and ``kao_sched_corr`` (exchange bookkeeping). RUN of a block clears only its own contexts' exchange state.

Store regions
~~~~~~~~~~~~~

The posterior word of context ``c`` and block column ``j`` sits at address ``c x 12 + j`` of each bank (96 words at four blocks), and the compressed messages of layer ``l`` at address ``c x 16 + l`` (128 words). Each context has its own solution store, one 32 x 576 RAM that holds both the candidate and the best store at words ``16 x s + j``, and its own 12 x 576 conditioning store. A pass of one context, the commit read of another and a copy of a third can meet in one cycle, so contexts never share a one-port RAM. Inside a context the write, the commit read and the copy read never meet, which the assertions ReadDuringWrite, CorrReadDuringWrite and CorrReadMeetsCommit check. The prior, strength and observable-mask tables are shared and addressed by the basis of the context.

Assertions check every access against the context of its beat (``ReadInRegion`` and ``WriteInRegion`` in kao_post and kao_msg, ``StoreWriteOwnContext`` and ``StoreReadOwnContext`` in kao_relay, ``CondWriteFromPartner``, ``CondReadOwnContext`` and ``BestReadOwnContext`` in kao_relay_corr). ``formal/kao_region.sby`` proves the engine's property for kao_post, kao_cnu and kao_msg with free beats at two blocks and 2 lanes, by k-induction at depth 20. ``formal/kao_relay_region.sby`` proves the solution and conditioning store property of kao_relay at the same size, by k-induction at depth 4.

An access is counted for the block of the context it serves, and a table write of the loader for block 0. kao_post charges bank reads to the beat of stage 0, line-store writes to stage 1, the ``R_old`` read to stage ``W - 7``, the ``P_old`` read to stage ``W - 4`` and bank writes to stage ``W``. The assertion ``AccessCounted`` checks that the per-block counts add up to the unit's total.

Deadlines under sharing
~~~~~~~~~~~~~~~~~~~~~~~

Each window keeps its deadline from the arrival of its own last round. kao_window subtracts ``ShareAllowance`` (160 cycles) from its budget for each running block beyond the first, so a window that hits its deadline under full sharing still has time for its last iteration, its final pass and its commit read behind the other contexts' units and reads (see Cuts in the decoding chapter). With one block running nothing changes.

Commit and escalation under sharing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

kao_commit keeps one commit read of the best store and one observable-mask table (24 words, addressed by basis and column) for every block. Each context has its own frame record slot. A window is accepted for commit only when its own slot is free, so a window that waits for its slot never holds the commit read. ``kao_commit_frames`` holds one frame sequencer and output FIFO per block, in order per basis within the block, on the block's own frame port, so a stalled consumer delays only its own block.

kao_dma grants its queue input to one block at a time, round robin, and holds the grant for a whole 8-beat record. While no record streams, the grant moves on by one block per cycle, so a window waits at most ``Blocks - 1`` cycles for it when the queue is idle. ``kao_dma_queue`` is a FIFO of ``EscQueueDepth`` = 2 x ``Contexts`` whole records, two per context, because the last two windows of a basis are timed from the same last round and can both commit unconverged within a few hundred cycles. The syndrome rounds sit in a ``kao_ram_1rw`` with SECDED (128 x 144 at four blocks, 32 x 144 at one block), and the headers and contexts in flops. Four positions, each with a phase bit, walk the entries in order: the head (oldest record not yet answered), the issue position, the filled position and the tail. A record is taken at its first beat when the queue and the ring both have room, and it is dropped and counted for its block otherwise. Both checks use registered counts, so a response in the same cycle frees room only from the next cycle. The writer sends one record at a time on the W channel and launches the next once the last W beat of the previous one is accepted, so up to ``EscQueueDepth`` bursts can wait for their responses. The ring slot of the next record is kept in a register that advances as each record is sent, which keeps an adder over the records in flight off the AW path. Responses free the head in order and advance the producer index. After an SLVERR or DECERR the head is discarded, and the issue position and slot return to the head and the producer index. Launches wait until the writes still in flight have been answered, and their responses are ignored. While an incoming record is written into the queue, reads wait, so W beats can pause for up to 8 cycles. An uncorrectable error in a queued round is known before the record's last W beat. Such a record leaves the slot register where it was, so the next record overwrites it, and its response frees the entry without advancing the producer index and counts a drop for its block. ``idle_o`` of a block is low while a per-block count of queued records is not zero.

kao_csr holds the global map and one ``kao_csr_block`` per block. Every bank, and the global map, loads its own read flop in the setup phase of every access, with zero unless the access is its own, so the access phase only ORs the flops and the bank decode stays out of the setup-phase multiplexer.

Per-block control
~~~~~~~~~~~~~~~~~

Each block has its own CTRL, status, interrupt causes and counters in a register bank of kao_csr. RUN of block ``b`` clears only ``b``'s FIFOs, windows, contexts, record slots, frame FIFO, escalation slots and counters. The start, stop, error or halt of one block changes another block's timing only. A sequence error or no-stall overflow halts its own block until STOP, and a halted block has no eligible context, so it does not hold the engine.

RUN and STOP of a CTRL write are decoded in the setup phase into flops of their own (``run_request_q`` and ``stop_request_q``) and taken in the access phase, because APB holds the address, data and strobes stable through it. The clear of RUN and the last-round load of STOP thus start from a flop. ``stop_o`` is the taken STOP itself, so kao_ingress sets the last rounds at the edge at which the block enters DRAINING, and a LAST_ROUND read whose setup phase follows returns them. A beat accepted in the access phase of the write is still counted as received. DRAINED is not taken before the second DRAINING cycle, which ``stop_q`` (the taken STOP one cycle later) marks.

Stores
------

.. list-table::
   :header-rows: 1

   * - Store
     - Unit
     - Organization
     - Kind
   * - Detector FIFO
     - kao_ingress
     - 128 words x 144 bits (128 data, 16 SECDED check)
     - 1RW SRAM
   * - Window buffers
     - kao_window
     - 2 bases x 2 x 8 rounds x 128 bits
     - flops
   * - Posterior banks
     - kao_post
     - 8 x (24 words x 520 bits), parity included
     - 1R1W
   * - Line stores
     - kao_post
     - 32 words x 4,160 bits (``P_old``) and 32 words x 1,495 bits (``R_old``, compressed per beat), parity included
     - 1R1W
   * - Message store
     - kao_msg
     - 32 words x 3,072 bits, parity included
     - 1R1W
   * - Prior table
     - kao_relay
     - 32 words x 864 bits (768 data, 96 check), 24 used
     - 1RW SRAM
   * - Strength table
     - kao_relay
     - 128 words x 288 bits (256 data, 32 check), 96 used
     - 1RW SRAM
   * - Solution stores
     - kao_relay
     - 2 contexts x 2 x 12 words x 576 bits (512 data, 64 check)
     - 1RW SRAM
   * - Conditioning stores
     - kao_relay
     - 2 contexts x 12 words x 576 bits (512 data, 64 check)
     - 1RW SRAM
   * - Observable masks
     - kao_commit
     - 24 words x 1,152 bits (1,024 data and 128 check bits)
     - 1RW SRAM
   * - Frame records
     - kao_commit
     - 2 x 3,187 bits
     - flops
   * - Base table, geometry, parameters
     - kao_csr
     - 2 x 64 entries and registers
     - flops

Every RAM sits behind ``kao_ram_1rw`` or ``kao_ram_1r1w``. For synthesis an instance above 4,096 bits is built from the ASAP7 fakeram (one-port) and fakeregfile (1R1W) macros.

The prior and strength tables are addressed by concatenated fields, ``{basis, col}`` and ``{basis, set, col}``, so the beat reaches the macro address pins without an adder. Columns 12 to 15 of each block are never written or read. A table line is written in the cycle after its last image word, from the assembled line register, so the address and write enable of a table write come from flops.

A prior word holds both priors of its column, Lambda in its low half and Lambda1 in its high half, so one read of a pass beat gives both. The line register takes image words 0 to 7 of the column into Lambda and words 8 to 15 into Lambda1, and the word is written after word 15. Lambda1 is loaded and checked with the mode clear too. At 64 lanes the word is built from 14 tiles of ``fakeram7_128x64``, the tile that ``kao_ram_1rw`` picks for it, so no other macro is needed.

Observable-mask table
~~~~~~~~~~~~~~~~~~~~~

The table is the instance ``u_commit.u_obs_table`` of kao_top, a ``kao_ram_1rw`` of 24 words. Word ``basis * 12 + col`` holds the masks of column ``col`` (0 to 11) of basis ``basis`` (0 for X, 1 for Z).

.. list-table::
   :header-rows: 1

   * - Bits
     - Content
   * - ``16c + 15 : 16c``
     - Mask ``obs(col, c)`` of lane ``c`` (0 to 63)
   * - ``1024 + 8s + 7 : 1024 + 8s``
     - SECDED check bits of data bits ``64s + 63 : 64s`` (segment ``s``, 0 to 15): Hamming bits in 6 to 0, overall parity in bit 7

A word is written once per column during loading, in the cycle after its last image word, with check bits from ``kao_secded_enc``. It is read only by the commit read, once per column of every committed window: the word of column ``col`` is read in cycle ``col + 1`` after the accept of the window's result, from the basis of that window. The table is never read while the block is loading or idle. A flip therefore shows at the next commit read of the word in its basis and at every one after it, until the next image load rewrites the word.

Parity of the engine stores
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The posterior banks, the two line stores of kao_post and the message store of kao_msg keep even parity above their data in the same RAM word. The parity is formed from the write data in the write cycle, so it adds no RAM access. A read word goes on into the data path as it was read, and its check runs beside it in a stage of its own. The parity of every segment is formed again from the read data, the mismatches are registered in the cycle after the data together with the context and address of the read, and the report is registered one cycle later. No stage lies between the issue of a beat and its write-back, so W, the layer spacing and the 96-cycle iteration are unchanged. A failing word is neither corrected nor rewritten, and decoding goes on.

.. list-table::
   :header-rows: 1
   :widths: 14 17 37 14 18

   * - Store
     - Instance below kao_top
     - Word
     - Address
     - Read
   * - Posterior bank ``s`` (0 to 7)
     - ``u_post.g_bank[s].u_bank``
     - 520 bits. Bits 511 to 0 hold the posteriors in column order, lane ``l`` in bits ``8l + 7`` to ``8l``. Bit ``512 + k`` is the parity of bits ``64k + 63`` to ``64k`` (k = 0 to 7).
     - ``ctx * 12 + col``
     - Stage 0 of every layer beat in each slot with a valid entry, and of every solution, capture and restart injection beat in each slot whose column exists
   * - ``P_old`` line store
     - ``u_post.u_line_post``
     - 4,160 bits. Bits 4,095 to 0 hold the beat's posteriors in column order, slot ``s`` and lane ``l`` in bits ``512s + 8l + 7`` to ``512s + 8l``. Bit ``4096 + k`` is the parity of bits ``64k + 63`` to ``64k`` (k = 0 to 63).
     - Line index of the beat's stage 2
     - Stage W - 3 of every layer and injection beat
   * - ``R_old`` line store
     - ``u_post.u_line_msg``
     - 1,495 bits. Bits 1,471 to 0 hold the beat's old message rows (``edge_line_t``), lane ``l`` in bits ``23l + 22`` to ``23l``. Bit ``1472 + k`` is the parity of bits ``64k + 63`` to ``64k`` (k = 0 to 22).
     - Line index of the beat's stage 2
     - Stage W - 6 of every layer beat
   * - Message store
     - ``u_msg.u_store``
     - 3,072 bits. Bits 3,007 to 0 hold the compressed message (``cmsg_word_t``), lane ``l`` in bits ``47l + 46`` to ``47l``. Bit ``3008 + l`` is the parity of lane ``l``.
     - ``ctx * 16 + layer``
     - Stage 0 of the first beat of every layer that does not carry ``zero_msg``

The line index is 0 after reset and advances by one in every engine clock cycle, modulo 32. A beat writes both line stores at the index that it sees in stage 2 and reads them back at the same index. The injection pass of leg 0 does not read the banks, a slot without a valid entry is not read, and a layer beat with ``zero_msg`` does not read the message store, so none of these is checked.

Both units report on ``ecc_o`` (``ecc_report_t``) and ``store_err_o``. The report is all zero in a cycle with no failing word.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Signal
     - Value
   * - ``ecc_o.corrected``
     - Always 0, because parity corrects nothing.
   * - ``ecc_o.uncorrectable``
     - The number of failing words whose report is due in this cycle, 0 to 10 in kao_post (8 banks and both line stores) and 0 or 1 in kao_msg.
   * - ``ecc_o.store``
     - ``StorePost``, ``StoreLinePost``, ``StoreLineMsg`` or ``StoreMsg`` for the word described. When several words fail in one cycle, kao_post describes the lowest failing bank, else the ``P_old`` word, else the ``R_old`` word.
   * - ``ecc_o.addr``
     - The address of the table above in bits 4 to 0. For a bank word, bits 11 to 9 hold the bank number ``s``. All other bits are 0.
   * - ``store_err_o[c]``
     - High for one cycle when a failing read that flags context ``c`` is due. Several failing reads due in one cycle give one pulse. kao_sched decides whether a pulse of kao_msg flags the window (see Store errors).
   * - ``store_err_tag_o``
     - kao_msg only. The ``iter_tag`` of the beat whose failing read ``store_err_o`` reports, and 0 in every other cycle.

The report of a read is due in the following stages of the beat that made it.

.. list-table::
   :header-rows: 1

   * - Read
     - Data
     - Mismatch registered
     - ``ecc_o``
     - ``store_err_o``
   * - Bank, stage 0
     - 1
     - 2
     - 3
     - 3
   * - Message, stage 0
     - 1
     - 2
     - 3
     - 3
   * - ``R_old``, stage W - 6
     - W - 5
     - W - 4
     - W - 3
     - W + 1
   * - ``P_old``, stage W - 3
     - W - 2
     - W - 1
     - W
     - W + 1

A failing read flags the context of the beat that made it, unless the beat belongs to an abandoned iteration. Every word is checked whole, also where the beat does not use the data: in lanes at or above Z (a segment spans eight lanes), in the ``P_old`` slots without a valid entry and in the ``R_old`` rows of lanes at or above Z. A layer beat whose write-back is dropped belongs to the iteration issued ahead of a converged verdict. Its line-store reads are counted in ``ecc_o`` but flag no context, because its line-store words reach nothing but the dropped write. The drop is known in stage W, which is why the line-store flags come in W + 1. Its message read pulses ``store_err_o`` of kao_msg with its tag, and kao_sched discards that pulse (see Store errors). Its bank reads do pulse ``store_err_o`` of kao_post. Every bank word that they read is read again by the solution pass of the same window before the context writes it, so the window is flagged by that pass in any case. A model that checks the flags can therefore treat every read of an abandoned iteration as one that feeds no window.

Every check register is reloaded in every engine cycle. The last flag of a beat is due in W + 1 and the engine clock runs at least 4 cycles past the last write-back, so ``ecc_o`` and ``store_err_o`` of both units are zero whenever the engine clock stops. The assertion ``EngineReportsIdle`` in kao_top checks this on ``clk_i``.

The parity widens the words, which changes the macro tiling of ``kao_ram_1r1w``. The wrapper still picks the 32x46 register file for every store at 64 lanes.

.. list-table::
   :header-rows: 1

   * - Store
     - Tiles without parity
     - Tiles with parity
     - Control copies
   * - Posterior banks
     - 8 x 12
     - 8 x 12
     - 1 each
   * - ``P_old`` line store
     - 90
     - 91
     - 7 (6 without parity)
   * - ``R_old`` line store
     - 32
     - 33
     - 3
   * - Message store
     - 66
     - 67
     - 5

The four stores take 187 tiles in place of 184. In the 1-lane top the ``P_old`` word of 65 bits moves from one 64x64 tile to two 32x46 tiles, and the other three stores keep one tile each. The macro threshold scales with the lane count like the word widths, so these stores are built from macros at every lane count, and none of them is a flop store left without protection.

Error injection
~~~~~~~~~~~~~~~

The simulation models of ``kao_ram_1rw`` and ``kao_ram_1r1w`` have a backdoor task that flips stored bits:

.. code-block:: systemverilog

   task automatic flip(input int unsigned address, input logic [Width-1:0] mask);

It XORs ``mask`` into the word at ``address``, check bits included, and the next read of that word returns the flipped word. A later write of the word removes the flip. You call it by hierarchical path from the testbench, for example ``u_dut.u_ingress.u_fifo.flip(address, mask)`` below the kao_top instance ``u_dut``. The word changes at once, so call it away from a rising clock edge (at the falling edge, for example) to avoid a race with an access of the same word. Two calls in one time step both take effect. An address at or past the depth stops the simulation with a fatal error.

A second task flips a single bit:

.. code-block:: systemverilog

   task automatic flip_bit(input int unsigned address, input int unsigned index);

It inverts bit ``index`` of the word at ``address`` and follows the same rules, and a bit index at or past the width is fatal as well. Verilator inlines a task at every call site, and a call of ``flip`` on a wide store copies and XORs the whole word there. Use ``flip_bit`` where a testbench has many call sites or wide stores, to keep the generated model small.

.. list-table::
   :header-rows: 1

   * - Build
     - Defines
     - RAM models
     - ``flip`` and ``flip_bit``
   * - Behavioral (top-level testbench and the unit tests)
     - none
     - flop arrays in the wrappers
     - in every instance
   * - Macro simulation (``ram_asap7``, ``msg_asap7``)
     - ``KAO_ASAP7``
     - macro models of ``dv/unit/asap7`` above the macro threshold, flop arrays below it
     - none
   * - Synthesis and elaboration
     - ``SYNTHESIS``, ``KAO_ASAP7``
     - ASAP7 macros
     - none

Both tasks are compiled only outside ``SYNTHESIS`` and ``KAO_ASAP7``, so the product contains no injection logic.

Relay store checks
~~~~~~~~~~~~~~~~~~

Every word of the kao_relay RAMs carries SECDED check bits above its data, 8 check bits per 64 data bits (``kao_secded_enc`` on the write data, ``kao_secded_dec`` on the read data). The check bits of segment ``s`` (data bits ``64s`` to ``64s + 63``) are check bits ``8s`` to ``8s + 7``, the Hamming bits followed by the overall parity bit. A single flip in data or check bits is corrected, and two flips in one segment are uncorrectable. The words below are those of the 64-lane build.

.. list-table::
   :header-rows: 1
   :widths: 16 34 10 40

   * - Store
     - Instance below kao_top
     - Words
     - Word layout
   * - Prior table
     - ``u_relay.u_prior``
     - 32
     - Lambda of lane ``c`` in bits ``6c + 5`` to ``6c`` and Lambda1 of lane ``c`` in bits ``384 + 6c + 5`` to ``384 + 6c`` (12 segments, 6 for each), check bits 863 to 768
   * - Strength table
     - ``u_relay.u_strength``
     - 128
     - Strength of lane ``c`` in bits ``4c + 3`` to ``4c`` (4 segments), check bits 287 to 256
   * - Solution stores of context ``c``
     - ``u_relay.g_context[c].u_store``
     - 32
     - Hard decision of window round ``q``, lane ``c`` in bit ``64q + c``, so segment ``q`` is round ``q``. Check bits 575 to 512

The RAM word address and the address reported in ``ecc_o.addr`` are:

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Store
     - RAM word address
     - ``ecc_o.addr``
   * - Prior table
     - ``16 * basis + col``
     - the RAM word address
   * - Strength table
     - ``64 * basis + 16 * set + col``
     - the RAM word address
   * - Solution stores
     - ``16 * k + col``
     - ``32 * c + 16 * k + col``

``col`` is the block column (0 to 11, words 12 to 15 of each block are never used), ``basis`` is the context, ``set`` is the strength set, and ``k`` is the physical store. The two stores of a context swap roles whenever a pass is taken, and ``best_ptr_q[c]`` names the store that holds the best word. Only the best store is ever read, so a report of a solution store always names ``StoreBest``, and bit 4 of its address tells you which physical store was read.

Reads
^^^^^

You can predict the reads of a flipped word from the pass schedule. A flip stays in the word and is counted again at every read until the word is written.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Word
     - Reads
   * - Prior ``(basis, col)``
     - One read in stage 0 of every pass beat of that column and context: every injection pass (leg 0 and restart legs, with or without ``fallback``), every solution pass and every capture pass. Layer beats never read it. The table is written only while an image loads.
   * - Strength ``(basis, set, col)``
     - One read in stage 0 of every injection-pass beat of that column in a restart leg that uses the set (leg ``n`` uses set ``(n - 1) mod 4``). Leg 0 never reads the table.
   * - Solution store ``(c, k, col)``
     - One read by the commit read of every window of context ``c`` while ``k`` is the best store, skipped windows included. The commit read takes the 12 words of the store in column order, one per cycle. Passes never read the solution stores. A solution, capture or fallback pass writes all 12 words of the candidate store (each in stage 3 of its beat) before a selection can make it the best, so a flip in the candidate store is overwritten before it is read.

Timing
^^^^^^

The prior and strength words are corrected inside the existing read stage, and the committed word is corrected inside the existing commit read cycle, so every latency is unchanged:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Read
     - Latency
   * - Injection operands (``inj_prior_o``, ``inj_prior1_o``, ``inj_strength_o``)
     - Corrected words in stage 1, registered by kao_post in stage 1 as before. W and the layer spacing are unchanged.
   * - Solution-pass priors
     - Corrected word in stage 1, registered in ``prior_s2_q`` for the weight in stage 2 as before
   * - Commit read (``rd_i`` to ``rd_data_o`` and ``rd_err_o``)
     - One cycle, as before. The decoder follows the store select, so one decoder serves the four stores.

These paths were timed with a module-level mapping onto the slow-corner cells (``syn/kao_fanout.tcl``, see README) followed by OpenSTA with the slow-corner libraries (``syn/kao_unit_sta.tcl``), an ideal 1,876 ps clock, no wire load and zero port delays. The figures are before placement.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Path
     - kao_relay (ps)
     - Next unit (ps)
     - Slack (ps)
   * - Prior macro to ``inj_prior_o``, then kao_post_fwd to its operand registers (8 lanes)
     - 916
     - 532
     - 428
   * - Prior macro to ``inj_prior1_o``, then kao_post_fwd to ``prior1_q`` (8 lanes)
     - 902
     - 73
     - 901
   * - Commit read macro to ``rd_data_o``, then kao_commit to its record registers
     - 1,072
     - 509
     - 295
   * - Store select to ``rd_err_o``
     - 1,051
     -
     -
   * - Column bank lookup to ``round_slot_q``, with setup
     - 567
     -
     - 1,309
   * - ``hard_i`` through the rotation to ``write_word_q``, with setup
     - 471
     -
     - 1,405
   * - ``write_word_q`` through the encoder to the store macro write data, with setup
     - 1,003
     -
     - 873
   * - Prior macro to ``prior_s2_q``, with setup
     - 968
     -
     - 908

Of the 916 ps to ``inj_prior_o``, the macro access takes 218 ps, the hold multiplexer of the wrapper about 90 ps and the decoder the rest. The kao_commit figure is that of the unit before its own store checks, so the logic that kao_commit places between ``rd_data_i`` and a register must stay within about 780 ps. In this mapping the six instances are built from 55 tiles of ``fakeram7_128x64`` (14 for the prior table, 5 for the strength table and 9 for each solution store). The Lambda1 half of the prior word adds 7 tiles and leaves the read paths as they were, because each segment is decoded on its own. The ``Lambda1`` select of kao_post_fwd sits in stage 2 beside the restart arithmetic, whose path from ``strength_q`` stays the longest of the stage.

Reports
^^^^^^^

Up to three words are checked in one cycle: a prior word, a strength word and the committed word. In correlated mode a conditioning word and a best-store word of each context (a copy read or a phase-2 D1 read) are checked as well, after these three in the order of the report. ``ecc_o`` is registered and appears two cycles after the read request, that is, in stage 2 for a pass beat. A word counts once, as uncorrectable when any segment is uncorrectable and otherwise as corrected when any segment was corrected. The store and address name an uncorrectable word before a corrected one, and otherwise the first in the order prior, strength, solution store. The data used is always the corrected word, or the word as read when it is uncorrectable.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Port
     - Meaning
   * - ``ecc_o``
     - Counts, store and address of the words checked in the cycle before, all zero when no word failed
   * - ``store_err_o[c]``
     - A one-cycle pulse, together with ``ecc_o``, for an uncorrectable prior or strength word read by a pass beat of context ``c``, and in correlated mode for an uncorrectable word that context ``c`` reads from a conditioning store or for its copy or phase-2 D1
   * - ``rd_err_o``
     - An uncorrectable committed word, valid with ``rd_data_o``

Every table read is made by a pass beat, so every uncorrectable table word raises ``store_err_o`` for the context of the beat. The commit read raises only ``rd_err_o``, and kao_commit decides the window flag from it. A skipped window reads its store but commits zeros, so an uncorrectable word read for it is counted in ``ecc_o`` and raises no ``rd_err_o``. From reset until the first selection of a context, its best store is store 0, which no pass has written yet, so the RAM still holds its power-up content. The commit read of a skipped window in that time is therefore not checked and never reported.

Control fan-out
---------------

Before placement no net is buffered, and Yosys merges equal gates and equal flops, so a control that reaches many macros must be replicated in a form that synthesis keeps.

``kao_ram_1r1w`` splits its tile columns into groups of at most 15 macro pins per control and gives every group its own read-valid flop. Either of two parameters also gives every group its own copy of the read and write enables and addresses, so that a copy drives at most 16 loads (15 macro pins and the read-valid flop).

.. list-table::
   :header-rows: 1
   :widths: 18 32 22 28

   * - Parameter
     - Copy per group
     - Controls taken
     - Used by (copies at 64 lanes)
   * - ``RegisterControl``
     - Flops with reset, marked ``keep``
     - One cycle before the access
     - Line stores of kao_post (7 for ``P_old``, 3 for ``R_old``)
   * - ``BufferControl``
     - One ``BUFx4_ASAP7_75t_R`` per control bit, marked ``keep``
     - In the access cycle
     - Message store of kao_msg (5)

Synthesis merges flops that share their input and folds a plain assignment or a gate equal to another one back into one net. The registered copies and the read-valid flops are therefore marked ``keep``, and the buffered copies are instantiated library cells, which Yosys leaves in place. The write data stays in the access cycle in both modes. Set at most one of the two parameters. Connect ``rst_ni`` when you set ``RegisterControl``, because the input defaults to high. A wrapper on flops, or with neither parameter set, passes its controls through as one copy.

The message store is one ``kao_ram_1r1w`` with ``BufferControl`` set. At 64 lanes it takes 67 tiles of the 32x46 register file in 5 groups of up to 14 tiles. kao_msg receives the beat in the access cycle, so it cannot use ``RegisterControl``, which needs the address a cycle earlier. The read happens in stage 0 and the data arrives in stage 1.

The port enable of ``kao_reset_sync`` is a flop that only sets, when the second synchronizer stage is high. It opens on the same edge as ``sync_q[2]`` but has a different input, so Yosys does not merge the two and the handshake outputs stay off the reset net.

kao_sched registers the issued beat once per consumer, and every copy is marked ``keep``. ``beat_o`` drives kao_relay and is the copy that testbenches watch, ``beat_post_o`` drives kao_post and ``beat_msg_o`` drives kao_msg. A fourth copy stays inside kao_sched for the scoreboard and the engine clock enable. The copies take the same input and hold the same beat in every cycle, which the assertion ``BeatCopiesEqual`` checks. The unit register ``unit_q`` is marked ``keep`` too, because its ``ctx`` and ``kind`` flops share their input with the copies and a merged flop would put the steering logic on the net of a consumer. kao_post has a single beat input, so its copy still drives every load of the beat inside kao_post.

SRAM access budget
------------------

The counter CNT_SRAM counts every read or write enable of every RAM wrapper instance, one per instance per cycle. The budget is fixed from the schedule before any measurement. A full-size round per basis costs one FIFO write and two reads, and a window of 4 committed rounds costs, per iteration, 48 beats of 8 bank reads, up to 8 bank writes and 4 line-store accesses (a write and a read in each of the two line stores), and 2 message accesses per layer, plus 12-beat passes. The injection pass of a restart leg that keeps a fallback adds 12 solution-store writes. At p = 0.1 % with at most 3 iterations and 1 leg per window on average the budget is:

.. list-table::
   :header-rows: 1

   * - Item
     - Accesses per round (both bases)
   * - FIFO (1 write, 2 reads per basis)
     - 6
   * - Iterations (3 per window, 2 windows per 4 rounds): 48 beats x 20 + 16 layers x 2
     - 1,488
   * - Passes (injection, solution) and commit
     - 210
   * - Fallback (12 solution-store writes per leg, at most 1 leg per window)
     - 6
   * - Budget
     - 2,000

The items add up to 1,710 accesses per round. The performance target is that SRAM accesses per round stay below the budget at p = 0.1 %.
