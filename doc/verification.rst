Verification
============

The block is verified against one bit-exact transaction-level reference model written in SystemVerilog classes from the decoding and interface chapters, by engineers who did not read the RTL. The testbench runs under Verilator with every assertion enabled. Expected values come from the model, from NumPy tools that build the codes, images and stimulus, or from checks that need no model (the round-order and syndrome invariants).

Environment
-----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Component
     - Function
   * - Control system
     - Sends measurement rounds from a case file at 533-cycle pacing with random jitter and pauses, ends with the readout beat or a STOP, and injects sequence errors on request
   * - Host memory
     - AXI4 subordinate with random latency and random ready on every channel, SLVERR or DECERR on chosen read beats and write responses, and AXI rule checks
   * - Firmware
     - APB tasks for image load, ring, watermark and deadline set-up, RUN, STOP and drain, and counter reads
   * - Frame consumer
     - Random TREADY, windows collected per basis
   * - Scoreboard
     - Compares every window with the model and checks the invariants below
   * - Watchdog
     - Ends every test with a failure after its cycle limit

The three invariants of the block are checked as follows:

* Each round enters and leaves exactly once, in order, per basis: the scoreboard checks that the round tags of each basis run from 0 to ``L`` without gap or repeat.
* Every converged window's correction reproduces its patched syndrome: in debug mode the scoreboard recomputes the syndrome from the correction beats and the code alone.
* A window buffer is never written while it decodes: an assertion in kao_window.

The NumPy tools in ``dv/py`` build bivariate-bicycle codes ([[72,12,6]] and [[108,8,10]]) and a hypergraph-product code from cyclic shifts, the space-time phenomenological detector error model, a full-size synthetic quasi-cyclic model (Z = 64, 2 rows of 24 entries per round), images with their CRC and deliberately faulty images, and the stimulus from fixed seeds. ``dv/py/gen_cases.py`` regenerates every case in ``dv/tests/cases``.

Test plan
---------

``make test`` runs every test below with a fixed named seed. Unit tests cover the shifter, the RAM wrappers and the check-node unit, which has its own testbench against an independent model.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Purpose
   * - ``smoke_bb72_x``
     - [[72,12,6]] code, memory basis X, many windows on both bases, readout round
   * - ``bb72_z``, ``bb108``, ``hgp``
     - Memory basis Z, the [[108,8,10]] code and a hypergraph-product code
   * - ``full_size``
     - Synthetic Z = 64 image with 3-beat layers; reports cycles per iteration over both windows against 96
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
   * - ``nostall_overflow``
     - No-stall mode with a full FIFO
   * - ``seq_err``
     - Every kind of sequence error, readout in the wrong basis and without TLAST
   * - ``bad_images``
     - Each image error code, a read error response during the fetch, RUN refused afterwards
   * - ``dma_errors``
     - Write error responses, a full ring, long host latency, records compared with the model
   * - ``reset_mid_traffic``
     - Reset during an image fetch with read bursts in flight, and during decoding with an escalation write in flight, a frame beat waiting and a syndrome beat offered. Both resets fall inside the access phase of an APB write, which must have no effect. After each release an APB write on the third edge must take effect, the registers must read their reset values and no AXI request or stream activity may follow. A normal run follows
   * - ``round0_before_run``
     - Round 0 offered from the first edge after a reset release. TREADY must stay low through the image load, and the beat, taken after RUN, must open a normal run as round 0
   * - ``long_run``
     - Several hundred rounds at low noise, no backpressure, FIFO level checked every round
   * - ``commands``
     - LOAD while running, RUN without an image, STOP while draining and the other collisions of the interface chapter
   * - ``flip_after_converge``
     - A window in which the model flips a hard decision in the iteration after convergence
   * - ``hgp_cascade``
     - A window that fails and spoils the boundary patch of the windows after it
   * - ``stop_flush_deadline``
     - Rounds 0 to 9, STOP 20 rounds later. Windows 1 and 2 must not be cut by their deadline after one iteration
   * - ``last_windows_deadline``
     - Readout round ``4K + 3`` with hard last windows. Every window must commit within 4,264 cycles of its last round
   * - ``fifo_last_window``
     - ``L = 11`` with a slow window 0, so rounds 8 to 11 must wait in the FIFO for window 2
   * - ``round_wrap``
     - 65,600 all-zero rounds at fast pacing, so round numbers wrap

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
* a window ending at the last round, of each length from 1 to 8 rounds (the final window holds 1 to 4, the one before it 5 to 8),
* FIFO full, overflow, every sequence error kind, every image error code,
* an escalation record written, dropped for a full queue and for a full ring, and a write error.

Results
-------

Every test of the plan passes in ``make test``, with all block assertions on. The unit tests of the shifter, the RAM wrappers (behavioral and macro models), kao_cnu (against its independent model), kao_ingress, kao_window, kao_sched, kao_post, kao_relay, kao_conv, kao_commit, kao_csr and kao_dma pass as well. The reference model has its own self-test (``dv/model/kao_model_selftest.sv``), and ``dv/py/check_model.py`` compares it with a second bit-exact decoder in NumPy on every case.

.. list-table:: Figures measured by ``make test``
   :header-rows: 1

   * - Test
     - Figure
     - Customer figure
   * - ``full_size``
     - 108.4 engine-active cycles per iteration over both windows, passes included (debug mode)
     - 96 cycles per iteration
   * - ``full_size_rate``
     - 104.9 engine-active cycles per iteration over both windows in the operating mode, 96 cycles between iteration starts on all 30 steady-state intervals checked
     - At most 106 engine-active cycles per iteration, 96 in steady state
   * - ``long_run`` (300 rounds, p = 0.1 %, [[72,12,6]])
     - 484 RAM accesses per round, engine active 12.7 % of cycles, no backpressure, largest commit latency 430 cycles
     - Budget 2,000 per round, at most 25 %
   * - ``last_windows_deadline``
     - Largest commit latency 3,678 cycles after a window's last round
     - 4,264 cycles

The steady-state rate of 96 cycles per iteration (3-beat layers, both contexts, no idle issue cycle) is checked by the kao_sched unit test and, at the top level, by ``full_size_rate`` on every interval between iteration starts of a context in which both contexts run full iterations. Iteration starts are taken from ``beat_o`` of ``kao_sched`` (``valid``, kind ``BeatLayer``, ``first`` and ``iter_first``), which ``watermark_leg`` and ``mixed_beats_z`` also watch.

``make coverage`` builds the top-level testbench with line, branch and cover-point counters, with assertions on, and runs every top-level test on it with its own seed. Each test gets its verdict there exactly as in ``make test``, and a test listed as a known issue is reported without failing the target, so ``make ci`` runs the top-level tests only in this build. The databases of the passing tests are merged. The target requires 90 % of the RTL's lines and of its branches, after the exclusions in ``dv/coverage/exclusions.txt`` (each with its reason), and a hit on every cover point of the test plan. It ends with one line that gives the verdict, both figures, the cover points hit and the test count. Before the unit splits it measured 99.92 % of the RTL's lines (1,236 of 1,237) and 98.90 % of its branches (632 of 639), with 57 of the 62 cover points hit and all 25 top-level tests passing. After the splits, with 34 top-level tests, the run printed 99.25 % of the lines and 98.13 % of the branches. The report of that run's database with the exclusions as they stand now (an elaboration-time CRC function and a second scan bypass added) gives 99.92 % of the lines (1,330 of 1,331) and 98.84 % of the branches (681 of 689), with 61 of the 62 cover points hit. The Overflow cover point was missed because ``nostall_overflow`` failed and was left out of the merge. The functions of ``kao_pkg`` and ``kao_post_pkg`` are not counted, because Verilator puts no coverage points in package functions, and the report names both files. With ``JOBS=2`` on a shared machine that other jobs loaded to about three times its cores, it took 30 minutes, of which the testbench build took 16. It used 13.5 minutes of processor time.

The mutant table ``dv/mutants/table.tsv`` holds 30 deliberate test bugs. They are one-line faults on RTL lines drawn once with ``shuf`` across the units by ``dv/mutants/draw.py``, 15 in control logic and 15 in the datapath, each made by one operator from a fixed list. Each row gives the line's old and new text and the test that must catch it. ``make mutants`` first checks that the old text of every row is still in its file, then runs each named test once without a mutant, and then applies each mutant to a copy of the tree and runs its test, ``JOBS`` at a time, with the C++ objects cached by ccache. Only a failing test kills a mutant, the testbench's cycle watchdog included. A build error, old text that is gone or found more than once, and the wall-clock limit of 1,800 s are not kills, and they fail the target like a survivor. A survivor passes only with a waiver and its reason in the table, and at most two rows can be waived. A row can instead name an eqy proof in its test column (``eqy:<script>``). The runner then copies the unchanged RTL into ``gold/rtl`` of the mutant tree, runs the script there and passes the row only when eqy reports PASS. Row 32 (kao_cnu, the reset value of ``acc_valid_q`` set to 1) is proved equivalent this way by ``dv/mutants/kao_cnu.eqy`` at 2 lanes. Both designs start from their reset values and the reset input stays free afterwards. The stage 7 flops and the edge flags are left unmatched, so the reset state of stage 7 is carried into the partitions that read it, and property-directed reachability (abc pdr) closes them. On a scratch copy the same script found a difference for three changes that are not equivalent (the reset value of ``out_valid_q``, the reset values of ``acc_valid_q`` and ``acc_last_q`` together, and ``edge_valid_d`` without its clear on the first beat), so it can fail. It proved the reset value of ``acc_last_q`` alone equivalent, as expected, because ``final_valid_q`` also needs ``acc_valid_q``. Row 34 (kao_dma, the reset value of ``abort_q`` set to 1) is proved equivalent by ``dv/mutants/kao_dma.eqy`` at 2 lanes in the same way. Both designs sit in one harness, which drops read beats until the first read burst after reset is issued, as an AXI4 subordinate must. The harness presents the read address valid one cycle late, because eqy cuts every matched net and a cut at that port would hide the burst launch from the harness. A difference on that port still shows one cycle later. Without the read beat rule the script fails on ``img_valid_q``, because a beat that arrives with no burst outstanding passes through the RTL but is dropped by the mutant. It also fails on rows 9 and 25, which change the logic of kao_dma. Inside ``make ci``, a unit test that passed in the test-unit step of the same run, after the last edit under ``rtl`` and ``dv``, is not run again without a mutant. The runner prints the reused verdict and the folder it came from, and it runs the test unchanged whenever the result is missing, failed, older than the run or older than a source file. ``make mutants`` on its own always runs every test unchanged first. The unit testbenches are compiled with light C++ optimisation (``UNIT_OPT`` in ``dv/tests.mk``, ``-O1`` and ``-O0`` for the slow code), in test-unit and in every mutant run alike, because each unit test runs for about a second while its build takes minutes. The runner starts the rows of the slowest tests and proofs first (kao_csr, then the kao_dma proof and kao_sched) and the short ones last. After an edit moves drawn lines unchanged, ``dv/mutants/run.py --follow`` updates their file and line numbers. When the unit splits moved drawn lines unchanged, their rows followed them (rows 4, 14 and 20 into kao_csr_parser, 21 and 29 into kao_csr_checker, 18 and 22 into kao_post_pkg). Rows 7, 10, 17 and 27 left the table because the splits rewrote their lines, and rows 31 to 34 were drawn to replace them (``draw.py --count 4 --seed 20261221``), two in control logic and two in the datapath.

Before the splits, ``make mutants`` with ``JOBS=2`` passed every one of the eight tests without its mutant and killed rows 1 to 3 (row 1 by a kao_cnu assertion, row 3 by the kao_window watchdog) before it was stopped for the splits. After the splits, the rows that had moved into new files or survived (5, 18 and 22) and the four new rows (31 to 34) were run with ``JOBS=2``. Rows 18, 22, 31 and 33 were killed, and rows 5, 32 and 34 survived. Row 5 is waived in the table, and rows 32 and 34 are now proved equivalent by eqy. The other 23 rows have not been run since the splits.

``make formal`` runs every proof file ``formal/kao_*.sby``, each with a limit of 900 s, and reports a proof in BMC mode as bounded only, with its depth. There are six SymbiYosys proofs, described in ``formal/README.md``: the R_new FIFO of kao_post (k-induction, depth 16), the detector FIFO of kao_ingress at a reduced size of 2 lanes and 8 rounds (k-induction, depth 12), the AXI4 rules of kao_dma (k-induction, depth 24) and its write progress (bounded, depth 60), and buffer ownership in kao_window (k-induction, depth 3 at 2 lanes, twice). The second kao_window proof found that a release arriving while the previous buffer of the basis still waited to return (behind its escalation record) overwrote that return. kao_window now holds the next offer until the return is done. The kao_dma proof also showed that a fetch start in the cycle of a burst launch counted a burst that was never issued. That launch is now suppressed. Neither case showed in the top-level tests. All six passed with ``JOBS=2`` on the loaded shared machine before the unit splits, when the two kao_window proofs took 11.5 minutes each (3.3 minutes of processor time each) and the four others 4 minutes together. After the splits all six passed again, one at a time, in 13 minutes and 3.5 minutes of processor time, with the kao_window proofs still bounded at depth 20. The kao_window proofs by k-induction, merged after that, passed two at a time in 3.5 and 5 minutes (165 s and 249 s of processor time).

Targets
-------

``make targets`` measures the customer's three targets on the top-level testbench, outside CI. It builds the testbench in ``$(BUILD_DIR)/test/tb`` when needed, runs 16 experiments from RUN to STOP, at most ``TARGETS_JOBS`` (3 by default) at a time, and prints each figure against its target, followed by a summary with one line per target. While it runs, it reports every experiment as it starts and ends, and once a minute the round each running simulation has reached. The command exits with an error when a target is missed or could not be measured.

.. code-block:: sh

   make targets BUILD_DIR=build JOBS=2 TARGETS_JOBS=3

Every experiment of the table below has its own named seed. It uses the seed for its image (bank placement and restart strengths), the seed plus 1 for its faults and the seed again for the testbench (pacing jitter, host memory). Each figure is taken over 20,000 rounds in eight experiments of 2,500 rounds, four in each memory basis. Every experiment counts, and none is rerun or left out. A testbench failure in an experiment fails the run, but its figures at the ports and counters still count.

.. list-table:: Experiments
   :header-rows: 1

   * - Experiments
     - Code
     - Memory basis
     - p
     - Targets
   * - ``p3_bb72_x_3001`` to ``3004``
     - [[72,12,6]]
     - X
     - 0.3 %
     - 1 and 2
   * - ``p3_bb72_z_3101`` to ``3104``
     - [[72,12,6]]
     - Z
     - 0.3 %
     - 1 and 2
   * - ``p1_bb72_x_1001`` to ``1004``
     - [[72,12,6]]
     - X
     - 0.1 %
     - 3
   * - ``p1_bb72_z_1101`` to ``1104``
     - [[72,12,6]]
     - Z
     - 0.1 %
     - 3

The stimulus is the phenomenological space-time model of ``dv/py/kao_dem.py``. In every round each lane of the two data blocks and of the measurement column of each basis flips independently with probability p, and the experiment ends with a readout round in its memory basis. The testbench sends one round every 533 cycles with a jitter of up to 40 cycles either way, keeps the frame consumer ready, runs without debug mode and frees escalation ring slots as firmware would. The reference model checks every window, and every block assertion is on.

The figures are computed as follows:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Target
     - Figure
   * - 1, backpressure
     - CNT_BACKPRESSURE summed over the p = 0.3 % experiments, and the cycles in which the testbench held TVALID without TREADY. Both must be 0.
   * - 1, latency
     - For every window of both bases, the cycles from the accepted beat of its last round (round ``min(4k + 7, L)`` of its basis) to its accepted TLAST beat on the frame stream. At most ``floor(0.001 n)`` of the ``n`` windows may exceed 2,132 cycles, and none may exceed 4,264.
   * - 1, cross-check
     - In each experiment, the largest port latency measured from the block's own reference (for the last windows of the other basis, the readout beat, from which the block learns their last round) must lie within 32 cycles of CNT_MAX_LATENCY. The 32 cycles allow for the frame path between the commit and TLAST.
   * - 2
     - A trial is one experiment in its memory basis. Observable ``i`` fails when the XOR of bit ``i`` of every round beat's frame update differs from the XOR of bit ``i`` of the observable masks of every sampled fault. The floating-point model ``dv/py/kao_float.py`` decodes the same samples with the same windows, layer order, legs, iteration caps, boundary patch and solution selection, with real priors ``log((1 - p) / p)`` and no quantization. The hardware count must lie inside ``n`` times the 95 % Wilson score interval of the model's failure count at the same ``n`` trials.
   * - 3
     - CNT_ENGINE over CNT_CYCLES, and CNT_SRAM over CNT_ROUNDS, each summed over the p = 0.1 % experiments. CNT_ROUNDS includes the readout round.

The summary also gives, not as a target, the failures per committed window (rounds ``4k`` to ``4k + 3``) in both bases against the same kind of interval. These are many more trials, but they are not independent, because a window that fails spoils the boundary patch of the windows after it.

``TARGETS_CODES="bb72 bb108"`` adds the same experiments on the [[108,8,10]] code, with seeds 3201 to 3204 and 3301 to 3304 at p = 0.3 % and 1201 to 1204 and 1301 to 1304 at p = 0.1 %. ``TARGETS_ROUNDS`` and ``TARGETS_EXPERIMENTS`` change the length and number of experiments for a quick check, and the summary then states that its figures are not the target measurement. ``make targets-score`` scores the experiments in ``$(BUILD_DIR)/targets`` again without running them. Every experiment folder holds its stimulus, the testbench log (``run.log``), the observations the test writes (``hw.txt``) and the model's frames (``float.txt``), and ``summary.txt`` holds the printed figures.

The first complete pass ran on the RTL and testbench of commit f0436f0 with ``make targets BUILD_DIR=build JOBS=2 TARGETS_JOBS=3``, and was scored again with ``make targets-score`` after the scoring change of commit 67a38a3. It took 71 minutes, the testbench build included, on a machine shared with other jobs.

.. list-table:: Figures measured by ``make targets`` (commit f0436f0)
   :header-rows: 1
   :widths: 22 48 20 10

   * - Target
     - Measured
     - Customer figure
     - Result
   * - 1, backpressure at p = 0.3 %
     - CNT_BACKPRESSURE 0 in all eight experiments, and the stream never waited
     - 0
     - Met
   * - 1, latency at p = 0.3 %
     - 9,995 of 10,008 windows (99.870 %) within 2,132 cycles, 13 above, 99.9th percentile 2,309 cycles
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
     - 21.50 % (2,294,217 of 10,669,892 cycles)
     - At most 25 %
     - Met
   * - 3, SRAM accesses at p = 0.1 %
     - 807.8 per round (16,161,549 over 20,008 rounds)
     - Below 2,000
     - Met

Two of the sixteen experiments failed their testbench checks on one window each (see the known issues), so the pass as a whole failed. Their figures are included above. In the other fourteen, every window matched the reference model.

Half of the windows at p = 0.3 % (5,055 of 10,008) and 1,357 of 10,008 at p = 0.1 % ended unconverged. Every one of them is next to another unconverged window of its basis. Once a window fails, its boundary patch leaves a syndrome that the following windows of the basis cannot resolve either, and each of them runs every leg to its cap. The floating-point model shows runs of the same kind on the same samples (4,536 unconverged windows at p = 0.3 %), so they come from the decoding algorithm rather than from the RTL. They also account for most of the engine activity at p = 0.1 %, which is concentrated in the three experiments with such runs.

All 13 windows above 2,132 cycles are among the last two windows of a basis at the end of an experiment, each unconverged after 28 iterations in three legs. For six of them, in the basis other than the memory basis, the count includes the round that passes before the readout beat tells the block which round was the last. Because the 20,000 rounds are split into eight experiments, the pass has eight experiment ends where one 20,000-round experiment would have one.

Known issues
------------

This list is updated with every landing.

* ``make targets`` at commit f0436f0 missed two of the customer's targets (see Targets). At p = 0.3 %, 13 of 10,008 windows committed more than 2,132 cycles after their last round, where 10 are allowed. All 13 were last windows of an experiment inside a run of unconverged windows. The hardware's logical failure count lay outside the floating-point model's 95 % interval for 8 of 24 observables. With the runs of unconverged windows, an observable fails in about half of the 2,500-round experiments, in the model and the hardware alike, and four experiments per observable give a coarse interval. The hardware matched the bit-exact reference model in every window of 14 of the 16 experiments, so in those the difference from the floating-point model comes from the fixed-point arithmetic and not from the RTL.
* Once a window ends unconverged, the following windows of its basis usually end unconverged too, each after every leg has run to its cap, until the experiment ends. The floating-point model does the same on the same samples. This is the largest contributor to the latency tail and to the engine activity in ``make targets``.
* In two experiments of ``make targets`` at commit f0436f0, the RTL ran one iteration more than the reference model in one converged window with two legs, and the testbench failed. In ``p3_bb72_x_3004`` ([[72,12,6]], memory basis X, p = 0.3 %, seed 3004) window 49 of basis Z gave the status beat 0x02404031 where the model expects 0x02403031 (4 iterations against 3). In ``p3_bb72_z_3102`` (memory basis Z, seed 3102) window 616 of basis X gave 0x02406268 against 0x02405268 (6 against 5). The bit-exact NumPy decoder agrees with the model on the first window. Both experiments were run again alone on the testbench and RTL of commit 5669544, which includes the later change to arm the convergence flags of a context at its first injection write after a converged verdict, and passed there with every window matching the model.
* The 20,000-round run of design review finding 2 is not in the suite for the same reason. Long runs are covered by ``round_wrap`` (65,600 all-zero rounds at fast pacing) and ``long_run`` (300 rounds).
* ``full_size_rate`` fails. It measures 106.9 engine-active cycles per iteration over both windows against the budget of 106 (2,132 cycles for 20 iterations). Its X windows run all 8 legs and its Z windows up to 8, and the passes and the cycles around them count as engine cycles. The steady state between passes holds 96 cycles on all 32 intervals that the test checks, so the excess lies around the passes.
* ``round0_before_run`` fails. A round-0 X beat that waits on the stream from before RUN is taken as round 0 two cycles after the edge that ends the RUN write. In the cycle between, TVALID is high and TREADY low, and CNT_BACKPRESSURE does not count it (the test counts 1 cycle, the counter reads 0). The interface chapter has the state RUNNING from the end of the RUN write, lets TREADY fall in RUNNING only for a full FIFO, and counts every cycle with TVALID high and TREADY low from RUN.
* ``nostall_overflow`` fails. The block assertion SynReadyNoStall fires at simulation time 2,531,662 ps (cycle 1,349), right after the RUN write with CTRL.NOSTALL set and before the stream starts. The same RTL holds TREADY low in the first cycle after RUN (see ``round0_before_run``), which is the likely cause. The interface chapter keeps TREADY high in no-stall mode.
* ``round0_before_run`` fails. A round-0 X beat that waits on the stream from before RUN is taken in the first cycle after the RUN write, and the block sets STATUS.SEQ_ERR and HALTED on it, so nothing of the run is decoded. The interface chapter keeps TREADY low outside RUNNING and takes the first beat after RUN as round 0, so the beat must open the run.
* Coverage, formal proofs and mutants are not part of CI yet. ``make coverage`` fails because five cover points are never hit: 1-beat X layers, 2-beat and 4-beat Z layers (``mixed_beats`` puts its 4-beat and 2-beat rows in X only), a later solution that strictly beats the first (later legs only tie in the current cases), and the watermark crossing during a restart leg (both watermark cuts in ``backpressure`` start with the FIFO already above the watermark). ``mixed_beats_z`` and ``watermark_leg`` were added for these five points. On the coverage build (``coverage-build`` of ``dv/coverage/coverage.mk``), run for these two tests alone, ``mixed_beats_z`` hit LayerX1Beat 1,012 times, LayerZ2Beats 1,756, LayerZ4Beats 1,711 and SecondSolutionWins 3 times, and ``watermark_leg`` hit WatermarkInRestartLeg 4 times. The whole ``make coverage`` has not been run with them yet. ``make formal`` passes its proofs only as bounded checks for kao_window, whose ownership property did not close by induction.
* Three mutants survive their unit tests. Row 5 (kao_window, ``<`` to ``<=`` in a wrap-safe round compare) differs only at half the round range, which the 64-round FIFO never reaches, and needs an equivalence proof. Row 7 (kao_window, a patch-walk valid flag set at RUN) is not seen because the kao_window test runs one experiment per reset. Row 18 (kao_post, negative saturation to +127) is not seen because the kao_post test never drives a posterior or Q below -127. Each needs a new test or a proof.
* CI (``bash .ci/run``) took about 8 minutes from a clean clone on an 8-core machine, and 26.5 minutes while other jobs shared it, against the aim of ten minutes. Most of it is Verilator building the top-level testbench and the kao_csr and kao_cnu unit testbenches, which will weigh more on a 2-core machine.
* ``full_size_rate`` fails. It measures 106.9 engine-active cycles per iteration over both windows against the budget of 106 (2,132 cycles for 20 iterations), Its X windows run all 8 legs and its Z windows up to 8, and the passes and the cycles around them count as engine cycles. The steady state between passes holds 96 cycles on all 32 intervals that the test checks, so the excess lies around the passes.
* ``round0_before_run`` fails. A round-0 X beat that waits on the stream from before RUN is taken in the first cycle after the RUN write, and the block sets STATUS.SEQ_ERR and HALTED on it, so nothing of the run is decoded. The interface chapter keeps TREADY low outside RUNNING and takes the first beat after RUN as round 0, so the beat must open the run.
* ``make coverage`` fails, and with it ``make ci``. After the unit splits, ``nostall_overflow`` fails on the SynReadyNoStall assertion of kao_top and ``round0_before_run`` on its backpressure count (CNT_BACKPRESSURE 0), so neither is merged and the Overflow cover point is not hit. ``mixed_beats_z`` and ``watermark_leg`` now hit the four cover points that were missed before the splits. Some proved properties have no concurrent SVA counterpart run in Verilator yet (listed in ``formal/README.md``).
* Row 32 of the mutant table (kao_cnu, the reset value of ``acc_valid_q`` set to 1) survives its unit test and is proved equivalent by eqy at 2 lanes, not at the full 64. Row 5 (kao_window, ``<`` to ``<=`` in a wrap-safe round compare) also survives, and is waived because the kao_window proof shows by k-induction that the compared difference never equals half the round range (``free_compare``), where alone the two operators differ. Row 18, which survived before the splits, is now killed by the negative saturation test of kao_post. Row 7 (a patch-walk valid flag set at RUN), which also survived, left the table when the kao_window split rewrote its line. The same fault on ``select_valid_q`` in kao_window_patch is not in the table.
* ``make ci`` with coverage, formal and mutants has not been run start to finish. Each new target was run on its own with ``JOBS=2`` on a shared 8-core machine that other jobs loaded to two to three times its cores. ``make coverage`` took 30 minutes (13.5 minutes of processor time, 16 minutes of wall time for the testbench build). ``make formal`` took 13 minutes after the splits, one proof at a time, for 3.5 minutes of processor time. In ``make mutants`` the eight tests without a mutant took 25 minutes two at a time, and a mutant took from 24 s (kao_dma) to 6.5 minutes (kao_window). Scaled by that load, ``make ci`` is estimated at about 25 minutes on an idle 8-core machine and about an hour on 2 cores, against the aim of half an hour. Most of the excess on 2 cores is ``make mutants``, in which Verilator rebuilds the kao_csr and kao_cnu testbenches for each of their rows, and the unit testbench builds. Later, with the light unit builds, ``make mutants`` with ``JOBS=3`` on its own passed all 30 rows on the merged tree in 19 minutes (1,135 s, 43 minutes of processor time) while another mutant run shared the machine. It killed 27 rows, proved rows 32 and 34 equivalent and passed row 5 on its waiver. The eight unchanged runs took from 25 s (kao_commit) to 172 s (kao_csr), apart from kao_dma at 4 s, whose objects ccache still held from earlier runs. A mutant took from 5 s (kao_dma, also from the cache) to 299 s (kao_csr), and the kao_dma proof took 180 s. Inside ``make ci`` the eight unchanged runs are skipped when test-unit passed them, and ``make ci`` as a whole has not been run with these changes.
* Timing at 533 MHz is not met. A first synthesis of the full block in ASAP7 (the steps of ``make synth``, run by hand on the RTL before the last fixes: 1,172,420 cells, 184,353 um2 with macros) gave a worst setup slack of -88.2 ns at the slow corner and -40.6 ns at the fast one, and a fast-corner hold slack of -2.0 ps before hold repair. The worst path runs from ``test_en_i`` through the reset multiplexer to ``pready_o``, which kao_csr drives from the synchronized reset (19,846 loads). Next come 1,999 endpoints at -7.9 ns in stage W - 1 of kao_post, where one line-store valid flop selects 4,140 bits and the flip detection is a serial OR chain after the adder and saturation. kao_msg alone misses by 320.6 ps on an unregistered access count. Part of the figures is unbuffered pre-placement fan-out, but the three structures need RTL changes (a registered ``pready_o``, a replicated valid and a registered line-store output with an OR tree for ``flip``, a registered access count).
* ``make pnr`` took kao_ingress and kao_conv to routing with no DRC and no negative setup or hold slack at either corner. kao_sched did not finish routing in the session, and the other units were not run. The ``make synth`` and ``make pnr`` targets themselves were not run start to finish.
* Concurrent assertions that use ``$past`` or ``|=>`` in the gated engine clock domain misfired in Verilator across gated-off periods and resets, although the outputs were correct. Those checks are written with shadow flops on the module's own clock and reset instead.
