Release notes
=============

Each release is listed with its changes and the figures that were measured on it, each with the commit that it was measured on. The figures of the release in hand are in the Measured results table of the README, and the open issues are at the end of the verification chapter.

Release 1.4
-----------

Release 1.4 (VERSION 0xN0010004, with the block count N in bits 31 to 28) lets up to four code blocks of one code share the engine by time-slicing, with the block count set at build time by ``KAO_BLOCKS`` (1 to 4). Each block has its own syndrome and frame streams, FIFOs, windows and a register bank at 0x100 × (b + 1) that holds its CTRL, STATUS, interrupt causes, FIFO_LEVEL, LAST_ROUND and counters, with CNT_ENGINE_BLOCK counting the engine cycles of its contexts. The global map keeps the configuration, the escalation ring, the shared settings, the store checks and a summary bit per block in IRQ_STATUS. LOAD is refused while any block runs, and RUN and STOP act on one block. The engine is granted round robin between the eligible contexts, whatever their FIFO fill, and a window's deadline budget is 160 cycles shorter for each running block beyond the first. The escalation header carries the block index in bits 57 and 58, and ECC_LOG carries the context of the read. With one block, decisions, beats, counters and timing are those of release 1.3, except where the mends below change them. The escalation queue now holds two records per context and writes them with up to as many bursts outstanding, so the ring writes of one block follow a different order of addresses and responses, and fewer records are dropped.

The commit read of a skipped window before the first selection of its context since reset is no longer checked. After reset every context's best pointer is 0 and passes write only the candidate store, so that read met a best-store word that no pass had written, and kao_relay_check reported an uncorrectable error in clean runs of several blocks. A flag per context is now set at its first selection and cleared only by reset. The read itself still happens, so the SRAM counts are unchanged. Release 1.3 has the same fault (82 such reads in ``all_zero`` at one block).

These faults of release 1.3 or of the first build of release 1.4 are mended, and each has a test that failed before the mend:

* A priority group for the blocks above the watermark could take every grant while other blocks each held a round in their FIFOs, so a window of a block below the watermark committed 1,173 cycles after its deadline where 699 are allowed, and with FIFO_WMARK 1 up to 4,816 cycles after its deadline reference. The group is removed (``blocks_wmark_zero``, ``blocks_wmark_stagger``).
* In correlated mode a window whose phase 1 was cut could still run phase 2 when the cut condition had gone by the time it waited for its partner, so its status beat no longer fixed the point of the cut. Such a window now delivers its copy or token and commits D1 with the flags of phase 1 (``corr_cut_no_phase2``).
* A layer with no unmasked edge had no columns in the scoreboard, so the next iteration could read its message word before the write of the iteration before, which raised a parity error in a clean run. Such a layer is now held while any write of its context is in flight (``empty_layer_msg``, ``empty_layer_msg_cap6``, ``empty_row_msg``).
* CNT_MAX_LATENCY could take the last-round time of the previous run, or the time since reset, when a window was released in the cycle after STOP made its last round known (``stop_latency_sweep``).
* LAST_ROUND read 0 in the access right after a STOP write, because kao_ingress took STOP one cycle after the block entered DRAINING. STOP now sets the last rounds at the edge that ends the write (``stop_last_round_read``).
* The port delays of the SDC are referenced to a virtual clock for the external flops, with one latency for the setup and the hold checks alike, in place of an early input budget that took the launch flops to sit on the block's tree for hold only.

The interface chapter had given STATUS.BACKPRESSURE, its interrupt and CNT_BACKPRESSURE for every cycle with TVALID high and TREADY low, and for a full FIFO without a waiting beat. It now gives what the block reports, a beat held back by a full FIFO in RUNNING, and the RTL is unchanged by that correction.

``make pnr`` now lays out every unit of the 1-lane top at two blocks on its own, because the whole top is past 40,000 cells and its detailed routing needs more memory than a 24 GB machine has. ``PNR_SCOPE=top`` keeps the layout of the whole top, so the commands of the earlier releases need that setting now, and ``PNR_BLOCKS`` defaults to 2. The final report reads the worst IR drop of each supply in the form that this OpenROAD prints, and a layout also fails on a port without both delays. The full-size synthesis, the 2-block layout through global routing and the gate-level runs of its netlists were measured on commit 34bc027, and the README gives them. The targets have not been measured on this release yet.

Release 1.3
-----------

Release 1.3 (VERSION 0x0001_0003) added correlated X-Z decoding for Y faults. In correlated mode each window decodes in two phases, and phase 2 lowers the prior to Lambda1 on the columns whose partner the other basis set. The configuration image became version 2 (9,808 bytes), with the mode bit, the phase-2 cap, a partner table per basis and Lambda1 beside every prior, and the checker rejects PAIRING, PARTNER and GEOMETRY faults when the mode is set. The status beat's window index narrowed to 10 bits, with CORRELATED in bit 10 (escalation header bit 56), and CNT_CORR_LEGS and CNT_CORR_WINS were added. A message read of an abandoned iteration no longer flags its window, the solution-store write of kao_relay was registered, and the early input budget of the SDC fixed the hold failure of the 1-lane layout of release 1.2. With the mode clear, decisions, round beats, counters and timing are those of release 1.2. The closure runs used the RTL of commit d3960bb.

.. list-table:: Figures of release 1.3
   :header-rows: 1
   :widths: 34 40 10 16

   * - Figure
     - Value
     - Commit
     - Measured by
   * - Engine-active cycles per iteration over both windows, operating mode
     - 105.0, with 96 cycles between iteration starts on all 30 intervals
     - d010848
     - ``make coverage`` (``full_size_rate``)
   * - Engine-active cycles per iteration over both windows, debug mode
     - 103.2
     - d010848
     - ``make coverage`` (``full_size``)
   * - Engine-active cycles per iteration over both windows, correlated mode with phase 2 in both bases
     - 105.98 (12,400 cycles for 234 iterations), with 96 cycles between iteration starts on all 36 intervals
     - d010848
     - ``make coverage`` (``corr_full_rate``)
   * - Largest commit latency of the last windows
     - 3,587 cycles
     - d010848
     - ``make coverage`` (``last_windows_deadline``)
   * - Largest commit latency in correlated mode, late readout
     - 3,562 cycles, and 3,588 at the reset DEADLINE with the last-round flag set
     - d010848
     - ``make coverage`` (``corr_late_readout``, ``corr_deadline_share``)
   * - Longest run of unconverged windows, 2,500 rounds at p = 0.3 %
     - 1 in each basis
     - d010848
     - ``make coverage`` (``cascade_stream``)
   * - Line and branch coverage, cover points
     - 99.23 % and 99.50 %, 108 of 108 cover points, all 123 top-level entries passing
     - 364682d
     - ``make coverage``
   * - CI
     - Every step passed, with 12 proofs and 84 mutant rows (77 killed, 5 proved equivalent, 2 waived). 2,997 s on 2 cores (commit 54bab43) and 1,364 s on 5 to 8 cores (commit 364682d)
     - 364682d
     - ``bash .ci/run``
   * - Full-size top
     - 2,008,645 cells, 293,755 um2, 368 macros. Setup +334.4 ps at WC and +935.3 ps at BC, hold +48.5 ps at WC and -1.6 ps at BC before hold repair
     - d3960bb
     - ``make synth``
   * - Area of correlated mode, against commit 2be7bd6
     - 105,021 cells and 21,298 um2 (7.8 %), of which 6,950 um2 are the two conditioning stores
     - d3960bb
     - ``make synth``
   * - Full-size top with the registered relay write path, before the RTL of correlated mode
     - Setup +549.0 ps at WC, against +76.7 ps in release 1.2
     - 2be7bd6
     - ``make synth``
   * - 1-lane top after global routing
     - 85,369 cells after synthesis, 17,118 um2 at 43 % utilization, no overflow, both grid checks passed. Setup +62.8 ps at WC and +687.0 ps at BC, hold +53.8 ps at WC and +20.0 ps at BC
     - d3960bb
     - ``make pnr PNR_LANES=1 PNR_STOP=grt``
   * - 1-lane top after global routing, early input budget and hold margin, before the RTL of correlated mode
     - Setup +113.8 ps at WC, hold +20.1 ps at BC
     - 55821f8
     - ``make pnr PNR_LANES=1 PNR_STOP=grt``
   * - Netlists after synthesis and after global routing of the 1-lane top
     - Reset, operating run, debug-mode run and correlated run from X in Icarus pass, and ``long_run`` passes in Verilator with the cell models
     - d3960bb
     - ``make gate PNR_LANES=1 GATE_STAGES="grt synth"``, with ``GATE_DEBUG=1`` and ``GATE_CORR=10``
   * - Benefit of correlated mode, bb72 at p = 1.5 %
     - Failed in 61 of 800 trials with the mode set (X 31, Z 30) and in 155 of 800 with it clear (X 77, Z 78). Every observable of each basis failed less often with the mode set (10 to 18 times against 24 to 44). The bit-exact model gave X 29 and 77, Z 30 and 78
     - d3960bb
     - ``make targets-benefit``, ``make targets-benefit-model``

Detailed routing of the 1-lane top was not attempted, because it needs more memory than the 24 GB of the build machine, so no routed netlist of this release exists.

``make targets`` met every figure for the three codes in both modes. With the mode clear every figure equals that of release 1.2. The correlated runs set a phase-2 cap of 10 on Y-correlated noise, and in their target 2 the block's observable flips equal those of the floating-point model in all 2,400 trials.

.. list-table:: Performance targets of release 1.3 (commit d3960bb)
   :header-rows: 1
   :widths: 28 14 19 19 20

   * - Figure
     - Target
     - bb72
     - bb108
     - hgp
   * - Backpressure at p = 0.3 %, either mode
     - 0
     - 0
     - 0
     - 0
   * - Windows committed within 2,132 cycles at p = 0.3 %, either mode
     - at least 99.9 %
     - 20,002 of 20,002
     - 20,002 of 20,002
     - 20,002 of 20,002
   * - Largest commit latency at p = 0.3 %, mode clear
     - at most 4,264
     - 1,234 (end windows 524)
     - 1,448 (end windows 592)
     - 1,452 (end windows 524)
   * - Largest commit latency at p = 0.3 %, correlated mode
     - at most 4,264
     - 1,706 (end windows 730)
     - 2,041 (end windows 1,036)
     - 2,041 (end windows 1,083)
   * - Observables inside the model's 95 % interval at p = 0.3 %, either mode
     - all
     - 24 of 24
     - 16 of 16
     - 32 of 32
   * - Engine-active fraction at p = 0.1 %, mode clear
     - at most 25 %
     - 9.78 %
     - 11.66 %
     - 11.25 %
   * - Engine-active fraction at p = 0.1 %, correlated mode
     - at most 25 %
     - 12.60 %
     - 15.66 %
     - 15.03 %
   * - SRAM accesses per round at p = 0.1 %, mode clear
     - below 2,000
     - 423.1
     - 522.2
     - 499.5
   * - SRAM accesses per round at p = 0.1 %, correlated mode
     - below 2,000
     - 559.0
     - 704.5
     - 672.5
   * - Windows that ran phase 2 and that committed its decision, target 1 (of 20,002)
     - none
     - 15,645 and 32
     - 18,092 and 33
     - 17,660 and 372
   * - The same, target 3 (of 20,002)
     - none
     - 6,810 and 3
     - 9,416 and 5
     - 8,815 and 36

The mode-clear figures were measured by ``make targets TARGETS_CODES="bb72 bb108 hgp"`` and the correlated ones by the same command with ``TARGETS_CORRELATED=10``.

Release 1.2
-----------

Release 1.2 (VERSION 0x0001_0002) added store protection. SECDED per 64 data bits protects the detector FIFOs, the solution stores and the prior, strength and observable-mask tables, and even parity protects the posterior banks, the two line stores of kao_post and the message store, with the check bits in the same word as the data. Corrected errors are counted in CNT_ECC_CORR, and uncorrectable ones in CNT_ECC_UNCORR with the reading window flagged STORE_ERR, both logged in ECC_LOG with their interrupts. A window that both cuts end at one iteration boundary carries both cut flags, the readout beat may come up to 613 cycles after the first beat of the last syndrome round, the DEADLINE reset value became 3,420 cycles, and the debug allowance follows the DEBUG sample of the window ahead. The closure runs used the RTL of commit cae7f26.

.. list-table:: Figures of release 1.2
   :header-rows: 1
   :widths: 34 40 10 16

   * - Figure
     - Value
     - Commit
     - Measured by
   * - Performance targets of the three codes
     - Every figure met, with the values of the mode-clear column of release 1.3
     - cae7f26
     - ``make targets TARGETS_CODES="bb72 bb108 hgp"``
   * - Engine and latency figures of the top-level tests
     - Those of release 1.3
     - 70ea210
     - ``make coverage``
   * - Line and branch coverage, cover points
     - 99.38 % and 99.43 %, 89 of 89 cover points, all 82 entries passing
     - 70ea210
     - ``make coverage``
   * - CI
     - Every step passed, in 1,118 s on 6 cores, and in 2,485 s on 2 cores on commit f8f45cf
     - 70ea210
     - ``bash .ci/run``
   * - Full-size top
     - 1,903,939 cells, 272,334 um2, 343 macros. Setup +76.7 ps at WC and +960.5 ps at BC, hold +48.5 ps at WC and -1.6 ps at BC before hold repair
     - cae7f26
     - ``make synth``
   * - 1-lane top after global routing
     - 79,615 cells after synthesis, 15,753 um2 at 43 % utilization, no overflow, both grid checks passed. Setup +0.3 ps at WC. Hold failed by -11.8 ps at WC and -31.7 ps at BC on the AXI4 inputs of kao_dma
     - cae7f26
     - ``make pnr PNR_LANES=1 PNR_STOP=grt``
   * - Netlist after global routing
     - Reset and operating run from X in Icarus pass, and ``long_run`` passes in Verilator with the cell models
     - cae7f26
     - ``make gate GATE_STAGES=grt PNR_LANES=1``

The store protection adds 14,084 um2 (5.5 %) and 35 macros to the full-size top of release 1.1. Its worst setup path ran through the SECDED encoder of the relay solution stores, which release 1.3 registered.

Release 1.1
-----------

Release 1.1 contained the RTL of every unit, the register header, the specification, the testbench with its bit-exact reference model, the NumPy tools, the tests and the make targets for every check and for the ASAP7 flow. It added the best hard decision and the residual forward for windows that end without a solution, the last-round flag in the syndrome TUSER (now 19 bits), the deadline allowance of the last windows and CNT_FORWARDS. A window that fails no longer makes the windows after it fail. Every top-level test also passed with seeds other than its own (561 pairs of test and seed on commit da134db), except ``backpressure`` with seeds 1001 and 1004, which became the entry ``backpressure_1004``.

.. list-table:: Figures of release 1.1
   :header-rows: 1
   :widths: 34 40 10 16

   * - Figure
     - Value
     - Commit
     - Measured by
   * - Performance targets of the three codes
     - Every figure met, with latencies 2 cycles shorter than in release 1.2 (bb72 1,232, bb108 1,446, hgp 1,450 cycles)
     - cda9940
     - ``make targets TARGETS_CODES="bb72 bb108 hgp"``
   * - Engine-active cycles per iteration over both windows
     - 104.3 in the operating mode and 103.0 in debug mode, 96 cycles between iteration starts
     - 98fbe62
     - ``make test`` (``full_size_rate``, ``full_size``)
   * - SRAM accesses and engine activity, 300 rounds at p = 0.1 %
     - 479 per round, 11.1 % of cycles
     - 98fbe62
     - ``make test`` (``long_run``)
   * - Largest commit latency of the last windows
     - 3,667 cycles
     - 98fbe62
     - ``make test`` (``last_windows_deadline``)
   * - Longest run of unconverged windows, 2,500 rounds at p = 0.3 %
     - 1 in each basis, against 26 in X and 363 in Z before the residual forward
     - 98fbe62
     - ``make test`` (``cascade_stream``)
   * - Largest TLAST latency with DEBUG changed around the deadlines of the last windows
     - 4,179 cycles
     - 89bcb4a
     - ``make test`` (``debug_clear_deadline``)
   * - Line and branch coverage, cover points
     - 99.93 % and 99.24 %, 75 of 75 cover points
     - 635d314
     - ``make coverage``
   * - CI
     - Every step passed but ``make mutants``, which failed on one row whose line had moved. The row was moved with its line and then killed
     - 635d314
     - ``bash .ci/run``
   * - Full-size top
     - 1,833,413 cells, 258,250 um2, 308 macros. Setup +527.2 ps at WC and +975.7 ps at BC, hold +47.7 ps at WC and -2.0 ps at BC before hold repair
     - 366b91b
     - ``make synth``
   * - 1-lane top after global routing
     - 14,361 um2 at 43 % utilization, no overflow, both grid checks passed. Setup +103.76 ps at WC, hold +13.39 ps at BC
     - da134db
     - ``make pnr PNR_LANES=1``, run as far as detailed routing
   * - Netlists after synthesis and after global routing
     - Reset, operating run and debug-mode run from X in Icarus pass, and ``long_run`` passes in Verilator with the cell models
     - cda9940, da134db
     - ``make gate PNR_LANES=1``

Detailed routing of the 1-lane top did not finish, because it needs more memory than the machine had. The only complete routing (commit d602327, an older RTL) left 6 router DRC violations and 18 instances without a VDD connection.

Release 1.0
-----------

Release 1.0 decoded without the best hard decision and the residual forward, so a window that failed left a boundary patch that the windows after it could not resolve either. Its targets were measured with an earlier protocol of eight 2,500-round experiments per noise rate (seeds 3001 to 3004, 3101 to 3104, 1001 to 1004 and 1101 to 1104) and once with one 20,000-round experiment per memory basis. Two targets were missed in each.

.. list-table:: Targets of release 1.0 on bb72 (commit 8b9f6be), measured by ``make targets``
   :header-rows: 1
   :widths: 30 35 35

   * - Figure
     - Eight 2,500-round experiments
     - One 20,000-round experiment per basis
   * - Backpressure at p = 0.3 %
     - 0
     - 0
   * - Windows committed within 2,132 cycles at p = 0.3 %
     - 99.870 % (13 above where 10 are allowed), missed
     - 99.995 %
   * - Largest commit latency at p = 0.3 %
     - 2,815 cycles
     - 2,475 cycles
   * - Observables inside the model's 95 % interval
     - 16 of 24, missed
     - 8 of 24, missed
   * - Engine-active fraction at p = 0.1 %
     - 20.46 %
     - 37.56 %, missed
   * - SRAM accesses per round at p = 0.1 %
     - 803.7
     - 1,362.9

The full-size synthesis of this release, with a synthesis script of its own, failed setup by -88.2 ns, and its 8-lane layout stopped in global placement at 185,768 cells.
