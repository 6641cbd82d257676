# kaolin-bpd

kaolin-bpd is a streaming sliding-window belief-propagation decoder for quantum LDPC memories, written in SystemVerilog. It decodes the X and Z detector streams of up to four code blocks in real time over 8-round windows that commit 4 rounds at a time. One layered min-sum engine of 64 check lanes by 8 edges per cycle serves every basis of every block at 533 MHz, time-sliced one layer or pass at a time, with restart legs, best-solution selection and Pauli-frame updates out.

```
            APB4                                   AXI4 manager (image fetch, escalation ring)
             |                                              |
         +---v----+                                    +----v----+
         | kao_csr| registers, image checker, counters | kao_dma |
         +---+----+                                    +----^----+
             | configuration                                | records
 syndrome  +-v-----------+  rounds  +------------+  windows +---------+  beats  +-----------------------------+
 AXIS ---->| kao_ingress |--------->| kao_window |--------->|kao_sched|-------->| kao_post  kao_cnu  kao_msg  |
 128 bit   | 64-round    |  FIFO    | 2 x 2 x 8  |<-patch-+ +---------+         | kao_conv  (gated clock)     |
           | FIFOs       |          | buffers    |  and   |       ^ verdicts    +-------------+---------------+
           +-------------+          +------------+ forward|       |                           | hard decisions
                                                          |  +----+-----+                +----v------+
 frame AXIS <---------------------------------------------+--| kao_commit|<---------------| kao_relay |
 32 bit                                                       +----------+   committed    +-----------+
```

## Release 1.3

This is release 1.3 of kaolin-bpd (VERSION 0x0001_0003). It adds correlated X-Z decoding for Y faults, which changes the image and the status beat, and it fixes three faults that release 1.2 left:

- Correlated mode, set in the image, decodes each window in two phases. Phase 1 is the decoding of release 1.2. At its end kao_relay copies the decision D1 into the other basis's conditioning store, or sends a one-bit token when D1 sets no paired column, the window was all-zero or its phase 1 was flagged STORE_ERR. Phase 2 is one leg with its own iteration cap, whose injection lowers the prior to Lambda1 on the columns whose partner the other basis set. The window commits the phase-2 decision when phase 1 found no solution or when its weight under the lowered priors is strictly lower. The waits for the exchange check the deadline and the watermark in every cycle. With the mode clear, decisions, round beats, counters and timing are those of release 1.2.
- The configuration image is now version 2 (9,808 bytes). It adds the mode bit, the phase-2 cap, a partner table per basis and Lambda1 beside every prior, and the checker rejects one-sided pairs (PAIRING), partners out of range (PARTNER) and bases with unequal Z, l or m (GEOMETRY) when the mode is set.
- The status beat's window index narrows to 10 bits and bit 10 carries CORRELATED, which the escalation header carries in bit 56. CNT_CORR_LEGS and CNT_CORR_WINS count phase-2 legs and the windows that committed a phase-2 decision.
- A message read of an iteration that is abandoned after its window converged no longer flags the window. The error is still counted, logged and raised as an interrupt.
- The solution-store write of kao_relay is registered, so the bank rotation and the SECDED encoder no longer share a cycle with the geometry lookup. `make synth` of the full-size top with this change, the message-read fix and the image version 2 parser (commit 2be7bd6, before the Lambda1 prior word and the RTL of correlated mode) gives +549.0 ps of setup slack at the slow corner before placement, against +76.7 ps for release 1.2.
- The 1-lane layout no longer fails hold on the AXI4 inputs. The external flops that drive the input ports hang on the same clock tree as the block's flops, so `syn/constraint.sdc` gives the early input budget the smallest insertion delay of that tree (150 ps, below the 316.9 ps measured at the fast corner). This models the launch as the chip will see it and leaves the clock period and every late port budget unchanged, whereas a register on every port would add a cycle of latency to the AXI4 and stream interfaces and hold repair in the flow would pad paths that do not need it. The hold repair of the flow, which sees the slow corner only, now keeps a 20 ps margin (`HOLD_SLACK_MARGIN`), because the first layout with the new budget left -0.1 ps at the fast corner on a macro write path. The second layout (`make pnr PNR_LANES=1 PNR_STOP=grt FLOW_CORES=4` on commit 55821f8) has no negative setup or hold slack at either corner after global routing.

The closure runs of this release used the RTL of commit d3960bb, and later commits change only the testbench, the scripts and the documents. `make synth` of the full-size top gives +334.4 ps of setup slack at the slow corner before placement, so every path keeps the 300 ps that this release requires, and correlated mode adds 21,298 um2 (7.8 %). With the mode clear, `make targets` meets every figure for the three codes with the same values as release 1.2. With the mode set on Y-correlated noise it meets every figure too, with commit latencies up to 2,041 cycles. On 50-round trials of bb72 at p = 1.5 %, decoding with the mode set failed in 61 of 800 trials and with the mode clear in 155 of 800 (`make targets-benefit`). `make pnr PNR_LANES=1 PNR_STOP=grt` has no negative setup or hold slack at either corner after global routing (setup +62.8 ps at WC, hold +20.0 ps at BC), with no overflow and both power-grid checks passing. Detailed routing was not attempted, because it needs more memory than the machine's 24 GB. The netlists after synthesis and after global routing pass the reset, the operating run, the debug-mode run and a run with correlated mode set, each from X in Icarus, and `long_run` in Verilator with the cell models (`make gate PNR_LANES=1 GATE_STAGES="grt synth"`, with `GATE_DEBUG=1` and `GATE_CORR=10` for the last two runs). `bash .ci/run` took 50 minutes on 2 cores (commit 54bab43, which compiles the test program of the top-level testbench at -O0 and the csr bench without the gate optimization of Verilator), against 61 minutes on commit d3960bb, so it stays under the hour but not under the half hour that CI aims at. On commit 364682d, the final test tree, `bash .ci/run` from a clean clone with an empty HOME passed every step in 1,364 s on 5 to 8 cores of the shared machine, with 123 top-level entries, 12 proofs and 84 mutant rows. The Known issues section of Verification lists every miss with its best figure.

## Release 1.2

This is release 1.2 of kaolin-bpd (VERSION 0x0001_0002). It protects every store that is built from SRAM or register-file macros, and it closes three gaps that release 1.1 left in the specification:

- SECDED per 64 data bits protects the detector FIFOs, the candidate and best solution stores, and the prior, memory-strength and observable-mask tables. Even parity protects the posterior banks, the two line stores of kao_post and the message store. The check bits sit in the same word as the data, so no RAM access is added and W and the 96-cycle iteration are unchanged. A corrected error is counted in CNT_ECC_CORR, logged in ECC_LOG and raises IRQ_STATUS.ECC_CORR. An uncorrectable or parity error is counted in CNT_ECC_UNCORR, logged and raises IRQ_STATUS.STORE_ERR, and the window whose decode or commit read the word is flagged STORE_ERR (status beat bit 11, escalation header bit 55). Such a window is never reported converged, forwards its residual unless it is the last of its basis, and is escalated when the ring is on.
- A window that the watermark and the deadline end at the same iteration boundary carries both cut flags, and both cut counters count it.
- With the last-round flag clear, the readout beat may come up to 613 cycles (one round and the pacing jitter of 80 cycles) after the first beat of the last syndrome round. The DEADLINE reset value is now 3,420 cycles (3,500 before), which takes up to 80 cycles from the decoding time of each window.
- The debug allowance in the deadline share of a later window follows the DEBUG sample of the window ahead of it, not the present CTRL.DEBUG.

The closure runs of this release used the RTL of commit cae7f26: `make synth` of the full-size top, `make pnr PNR_LANES=1 PNR_STOP=grt` with the gate-level runs of its netlist, and `make targets TARGETS_CODES="bb72 bb108 hgp"`. Later commits change the testbench, the simulation-only injection task of the RAM models, the scripts and the documents. The only synthesized change since is the store-error path of kao_msg and kao_sched, which drops the window flag of a message read made by an abandoned iteration, and no synthesis or layout run covers it. All three performance targets are met for every code, with commit latencies 2 cycles longer than in release 1.1 because of the read stage of the detector FIFO check. The full-size top meets the clock before placement with +76.7 ps at the slow corner. `bash .ci/run` passed on the tree of this release (commit 70ea210) in 1,118 s on 6 cores of a shared machine, and on commit f8f45cf, which lacks the strengthened store tests and their two new entries, in 2,485 s (41 minutes) on 2 cores.

The release does not meet every figure. The Known issues section of Verification lists each miss with its best figure. The main ones are:

- The 1-lane layout fails hold after global routing, by -31.7 ps at BC and -11.8 ps at WC, on paths from the AXI4 input ports to the flops of kao_dma, where the input port budget does not cover the insertion delay of the clock tree. Its setup slack is +0.3 ps at WC, with no overflow and both power-grid checks passing. No routed layout of this release exists, because detailed routing of the 1-lane top needs more than the machine's 24 GB and was not attempted.
- The full-size top has a hold slack of -1.6 ps at the fast corner before placement, before any hold repair, and its worst setup path (+76.7 ps) runs through the new SECDED encoder of the relay solution stores with no wire delay counted.

## Release 1.1

Release 1.1 contained the RTL of every unit and feature listed below, the register header, the specification in `doc/`, the testbench with its bit-exact reference model, the NumPy code, error-model and floating-point tools, the unit and top-level tests, and the make targets for lint, elaboration, tests, coverage, formal proofs, mutants, the performance targets and the ASAP7 flow. The last complete CI run (`bash .ci/run` on commit 635d314) passed every step but `make mutants`, which failed on one row whose line had moved. The row was then moved with its line and killed by its test in a run of its own. `bash .ci/run` on commit 828c35b, whose code is that of this release, passed lint, elab, test-unit, coverage and formal on 2 cores of a shared machine, and `make mutants` had killed each of the 6 rows it had finished when the run was stopped. No complete CI run of the present tree is recorded.

Release 1.1 adds the best hard decision and the residual forward for windows that end without a solution, the last-round flag in the syndrome TUSER (now 19 bits), the deadline allowance of the last windows and the CNT_FORWARDS counter. A window that fails no longer makes the windows after it fail. On a 2,500-round stream at p = 0.3 % the longest run of unconverged windows fell from 363 to 1 (`cascade_stream` in `make test`). All three performance targets are met over the protocol of `make targets`.

The release does not meet every figure that the block was specified for. The Known issues section of Verification lists each miss with its best figure. The main ones are:

- The full-size top meets the clock at the slow corner before placement (+527.2 ps), with a hold slack of -2.0 ps at the fast corner that no hold repair has yet seen. No full-size layout exists.
- No clean routed 1-lane layout exists, so `make pnr PNR_LANES=1` gives no DRC count, no timing after detailed routing and no IR drop. The layout of this release passes both power-grid checks and global routing with no overflow, setup +103.76 ps at WC and hold +13.39 ps at BC, but its detailed routing was stopped in the second iteration with 13,417 violations, after 84 minutes at a resident memory that needs swap beyond the machine's 24 GB (see Synthesis and layout). The last complete routing (commit d602327, with the old grid) left 6 router DRC violations and 18 instances without a VDD connection.
- No routed netlist of this release exists. Its netlist after global routing, which holds every logic cell that a routed netlist would, passes the reset, the operating run and the debug-mode run from X in Icarus and `long_run` in Verilator, as its netlist after synthesis does. The only routed netlist, of commit d602327, has an unreset flop, so its operating run from X fails on X pessimism.

## Features

- Up to 128 detectors, 768 fault columns and 3,072 edges per basis per round, Z = l * m up to 64 with permutations x^a y^b on the l x m grid
- 8-round windows committing 4 rounds, ping-pong window buffers per basis, boundary syndrome patch, short final windows and flush on STOP
- A last-round flag in the syndrome TUSER, so the other basis times its last windows from the last syndrome round rather than from the readout beat
- Layered offset or normalized min-sum with 6-bit messages and 8-bit saturating posteriors, repeated block columns per layer, X and Z layers interleaved in one pipeline
- Restart legs seeded from the previous marginals with loaded memory strengths, lowest-weight solution selection
- For a window without a solution, the best hard decision of its completed legs (fewest unsatisfied checks) and a residual forward into the next window, with CNT_FORWARDS counting the forwards
- Watermark and deadline cuts with a patch and forward allowance for the last windows, all-zero window skip, engine clock gating, compressed messages, operand isolation of idle lanes
- Frame updates per committed round on a 32-bit AXI4-Stream, with a full-correction debug mode
- APB4 registers, interrupts and per-experiment counters, configuration images fetched over AXI4 and checked (sizes, degrees, banks, placement, CRC-32) before use
- Escalation of unconverged windows to a host ring, with one queued record per context
- Several code blocks of one code time-sliced on the engine (build parameter `KAO_BLOCKS`, 1 to 4, 4 in the full-size build and the default simulation build), each with its own syndrome and frame streams, FIFOs, windows, RUN, STOP, DEBUG, NOSTALL, status, interrupt causes and counters in a register bank of its own, and a round-robin grant of the engine with priority for a block above the watermark
- Correlated X-Z decoding for Y faults: a second phase per window with priors lowered on the columns whose partner the other basis set, a copy or token exchanged between the bases through conditioning stores, lowest-weight selection between the two phases, and CNT_CORR_LEGS and CNT_CORR_WINS
- Store protection with SECDED on the detector FIFOs, solution stores and the prior, strength and observable-mask tables, parity on the posterior banks, line stores and message store, an error log, two error counters and two interrupts. Stores in flops are not protected: the window buffers and patch words, the base table, geometry and parameters, the frame records and output FIFOs, and the escalation headers

## Documents

- `doc/interface.rst`: ports, registers, image format, streams, escalation records, firmware sequence, errors and reset
- `doc/decoding.rst`: the decoding algorithm, bit-exact
- `doc/microarchitecture.rst`: units, pipeline, hazards, passes and fallback, window hand-over with the patch and forward walk, deadline pipeline, stores and the SRAM access budget
- `doc/design_review.rst`: design review findings and the tests that cover them
- `doc/verification.rst`: testbench, test plan, cover points, results, performance targets and known issues
- `doc/route_memory.rst`: memory of the detailed router of the 1-lane layout against its thread count, and the probe that measures it
- `sw/kao_regs.h`: register header for firmware
- `formal/README.md`: the formal proofs, their harnesses and sizes, and the faults they found

## Build and test

You need Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with Yices, Bitwuzla and Boolector, eqy, Icarus Verilog, ccache, Python 3 with NumPy, and GNU make. The mutant rows proved equivalent need eqy, and `make gate` and `make gate-cells` need Icarus Verilog.

| Command | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis file lists |
| `make elab` | Yosys elaboration of the whole design, failing on unintended latches, combinational loops, undriven or multiply driven nets |
| `make test` | Unit and top-level tests with assertions on, fixed seeds |
| `make test-unit` | The unit tests, including `model_check` and the model self-test `model_selftest` |
| `make model-check` | `model_check` alone, which compares the reference model with a second bit-exact decoder in NumPy on every case of `dv/tests/cases` (beats, committed decisions and forwarded residuals) and fails on any difference or on a case left out. It took 305 s from a clean build folder on 2 shared cores, with 282 s of processor time |
| `make coverage` | Every top-level test on a build with line, branch and cover-point counters, checked against 90 % of the RTL's lines and branches and every cover point of the test plan |
| `make formal` | The SymbiYosys proofs `formal/kao_*.sby`, each with its mode and depth |
| `make mutants` | Applies each row of `dv/mutants/table.tsv` to a copy of the tree and runs its test, failing on a mutant that survives without a waiver |
| `make ci` | lint, elab, the unit tests with `model_check`, coverage (which gives every top-level test its verdict), formal and mutants, in two lanes that run side by side (coverage alone, and the other steps in that order), with each step's output in `build/ci` |
| `make targets` | The three performance targets of the specification on the top-level testbench, with one 20,000-round experiment per memory basis for targets 1 and 3 and 400 short trials per basis for target 2, `TARGETS_JOBS=` runs at a time (outside CI, about 20 minutes with 4 runs at a time). `TARGETS_CODES=` chooses the codes (`bb72` by default, `"bb72 bb108 hgp"` for all three, 121 minutes with 4 runs on a shared machine) |

`BUILD_DIR=` moves the outputs, `JOBS=` sets the parallel jobs (all cores by default), and `TOPS=` lints or elaborates chosen modules. `make lint` and `make elab` check the top at each block count of `LINT_BLOCKS` (1 and 4 by default), and `TB_BLOCKS=` sets the block count of the top-level testbench (4 by default). `make test TESTS="commit long_run"` runs chosen unit and top-level tests by their names in `dv/tests.mk`. The reduced package of the formal proofs is always written to `build/formal/small`, whatever `BUILD_DIR` is. The CI entry point is `bash .ci/run`. It installs the missing tools that Debian or PyPI packages provide, and stops with a message when a tool is still missing, when Verilator is not version 5 or when Yosys has no `read_slang`. It then runs `make ci`.

## Measured results

The figures come from the make target named in each row. They were measured by `make coverage` inside `bash .ci/run` on commit d010848 and gave the same values in the runs on commits d3960bb, 54bab43 and 364682d. The run on commit 364682d, the final test tree of this release, passed all 123 top-level entries with 108 of 108 cover points, `corr_zero_token_cut` and its cover point included. The tests run there with coverage counters and otherwise as in `make test`. The figures of release 1.2 (commit 70ea210) are given in brackets. With correlated mode clear every engine and latency figure is the same as in release 1.2.

| Figure | Measured | Target | Measured by |
| --- | --- | --- | --- |
| Engine-active cycles per iteration over both windows, operating mode | 105.0 (105.0) | at most 106 | `make coverage` (`full_size_rate`) |
| Cycles between iteration starts of a context in steady state | 96 on all 30 intervals (96 on all 30) | 96 | `make coverage` (`full_size_rate`) |
| Engine-active cycles per iteration over both windows, debug mode | 103.2 (103.2) | at most 106 | `make coverage` (`full_size`) |
| Engine-active cycles per iteration over both windows, correlated mode with phase 2 in both bases | 105.98 (12,400 cycles for 234 iterations), 96 cycles between iteration starts on all 36 intervals | at most 106, and 96 | `make coverage` (`corr_full_rate`) |
| Largest commit latency of the last windows | 3,587 cycles (3,587) | at most 4,264 | `make coverage` (`last_windows_deadline`) |
| Largest commit latency in correlated mode, late readout with an all-zero last window and a hard partner | 3,562 cycles, and 3,588 at the reset DEADLINE with the last-round flag set | at most 4,264 | `make coverage` (`corr_late_readout`, `corr_deadline_share`) |
| Longest run of unconverged windows, 2,500 rounds at p = 0.3 % | 1 in each basis (1) | at most 3 | `make coverage` (`cascade_stream`) |
| Line and branch coverage of the RTL | 99.23 % and 99.50 %, 108 of 108 cover points (99.38 % and 99.43 %, 89 of 89) | 90 %, every cover point | `make coverage` |

`corr_full_rate` leaves a margin of 0.02 engine cycles per iteration, so three more engine cycles in its run would fail it.

### Performance targets

`make targets` measures the three performance targets with the protocol given in Verification under Targets. Each code gets one continuous 20,000-round experiment per memory basis for targets 1 (p = 0.3 %) and 3 (p = 0.1 %), and 400 experiments of 50 rounds per memory basis at p = 0.3 % for target 2. The [[72,12,6]] code (bb72) gives the target verdict. The [[108,8,10]] code (bb108) and the [[98,18,4]] hypergraph-product code of the top-level tests (hgp) run the same experiments with seeds of their own, and their figures are reported beside it. A miss of any code is reported as a miss and fails the command.

With correlated mode clear, `make targets TARGETS_CODES="bb72 bb108 hgp" TARGETS_JOBS=3` on the RTL of release 1.3 (commit d3960bb) gave every figure of the table below exactly as release 1.2 (commit cae7f26) did, down to the SRAM counter of bb72. That run was stopped after 2 hours 39 minutes on a heavily loaded machine, with the last 19 of its 132 simulations (target 2 of hgp) unfinished. `kao_targets.py run --resume` ran those 19 into the same folder, and `make targets-score` with the scripts of commit d3960bb scored the whole. Each simulation is fixed by its seeds, so the result is that of one uninterrupted run. Release 1.2 measured the table in one run of 129 minutes with 4 runs at a time. The figures of release 1.1 (commit cda9940, 121 minutes) are given in brackets where they differ. The latencies are 2 cycles longer, because the detector FIFO check adds a read stage, and every other figure is unchanged. Earlier runs of bb72 alone, on commits efa5a2a, dd5178d and 1830f0b before the frame records, gave the same figures but for latencies a few cycles shorter. The experiments of bb72 and their seeds do not change when the other codes are added, and a cut-down run gave the same bb72 lines with and without them.

| Figure | Target | bb72 | bb108 | hgp | Measured by |
| --- | --- | --- | --- | --- | --- |
| Backpressure at p = 0.3 % | 0 | CNT_BACKPRESSURE 0 | CNT_BACKPRESSURE 0 | CNT_BACKPRESSURE 0 | `make targets TARGETS_CODES="bb72 bb108 hgp"` |
| Windows committed within 2,132 cycles of their last round at p = 0.3 % | at least 99.9 % | 100.000 % (20,002 of 20,002, end windows included) | 100.000 % (20,002 of 20,002, end windows included) | 100.000 % (20,002 of 20,002, end windows included) | `make targets TARGETS_CODES="bb72 bb108 hgp"` |
| Largest commit latency at p = 0.3 % | at most 4,264 | 1,234 cycles, end windows at most 524 (1,232 and 522) | 1,448 cycles, end windows at most 592 (1,446 and 590) | 1,452 cycles, end windows at most 524 (1,450 and 522) | `make targets TARGETS_CODES="bb72 bb108 hgp"` |
| Observables inside the floating-point model's 95 % interval at p = 0.3 % | all | 24 of 24 | 16 of 16 | 32 of 32 | `make targets TARGETS_CODES="bb72 bb108 hgp"` |
| Engine-active fraction at p = 0.1 % | at most 25 % | 9.78 % | 11.66 % | 11.25 % | `make targets TARGETS_CODES="bb72 bb108 hgp"` |
| SRAM accesses per round at p = 0.1 % | below 2,000 | 423.1 | 522.2 | 499.5 | `make targets TARGETS_CODES="bb72 bb108 hgp"` |

The figures of release 1.0, measured with an earlier protocol of eight 2,500-round experiments per noise rate, are kept in Verification under Targets.

#### Correlated mode

`make targets TARGETS_CORRELATED=10` runs the same protocol with correlated mode set (phase-2 cap 10) on Y-correlated noise, and target 2 compares the block with the floating-point model running the same two phases. It ran on the RTL of commit d3960bb with the scripts of commit 235044b, which add the phase-2 counts read from CNT_CORR_LEGS and CNT_CORR_WINS to the summary. The run was stopped after 2 hours 20 minutes on a heavily loaded machine with 45 of its 132 simulations unfinished, and `kao_targets.py run --resume` of commit 37bb2d0 ran those into the same folder and scored the whole. Every figure is met for the three codes, and in target 2 the block's observable flips equal those of the model in all 2,400 trials.

| Figure | Target | bb72 | bb108 | hgp | Measured by |
| --- | --- | --- | --- | --- | --- |
| Backpressure at p = 0.3 % | 0 | CNT_BACKPRESSURE 0 | CNT_BACKPRESSURE 0 | CNT_BACKPRESSURE 0 | `make targets TARGETS_CORRELATED=10 TARGETS_CODES="bb72 bb108 hgp"` |
| Windows committed within 2,132 cycles of their last round at p = 0.3 % | at least 99.9 % | 100.000 % (20,002 of 20,002) | 100.000 % (20,002 of 20,002) | 100.000 % (20,002 of 20,002) | `make targets TARGETS_CORRELATED=10 TARGETS_CODES="bb72 bb108 hgp"` |
| Largest commit latency at p = 0.3 % | at most 4,264 | 1,706 cycles, end windows at most 730 | 2,041 cycles, end windows at most 1,036 | 2,041 cycles, end windows at most 1,083 | `make targets TARGETS_CORRELATED=10 TARGETS_CODES="bb72 bb108 hgp"` |
| Observables inside the floating-point model's 95 % interval at p = 0.3 % | all | 24 of 24 | 16 of 16 | 32 of 32 | `make targets TARGETS_CORRELATED=10 TARGETS_CODES="bb72 bb108 hgp"` |
| Engine-active fraction at p = 0.1 % | at most 25 % | 12.60 % | 15.66 % | 15.03 % | `make targets TARGETS_CORRELATED=10 TARGETS_CODES="bb72 bb108 hgp"` |
| SRAM accesses per round at p = 0.1 % | below 2,000 | 559.0 | 704.5 | 672.5 | `make targets TARGETS_CORRELATED=10 TARGETS_CODES="bb72 bb108 hgp"` |
| Windows that ran phase 2 and that committed its decision, target 1 (of 20,002) | not a target | 15,645 and 32 | 18,092 and 33 | 17,660 and 372 | `make targets TARGETS_CORRELATED=10 TARGETS_CODES="bb72 bb108 hgp"` |
| The same, target 3 (of 20,002) | not a target | 6,810 and 3 | 9,416 and 5 | 8,815 and 36 | `make targets TARGETS_CORRELATED=10 TARGETS_CODES="bb72 bb108 hgp"` |
| The same, target 2, block and floating-point model (of 20,800) | not a target | ran 15,136 and 15,143, committed 38 and 37 | ran 17,842 and 17,841, committed 29 and 29 | ran 17,245 and 17,253, committed 312 and 311 | `make targets TARGETS_CORRELATED=10 TARGETS_CODES="bb72 bb108 hgp"` |

#### Benefit of correlated mode

`make targets-benefit` decodes the same Y-correlated samples of bb72 with the mode set and clear, in 400 trials of 50 rounds per memory basis. Its rate, p = 1.5 %, was fixed in Verification under Targets and committed before the run, from a calibration of the mode-clear failures on the bit-exact model (`make targets-benefit-calibrate`), so that decoding with the mode clear fails in 5 to 50 % of the trials. On the RTL of commit d3960bb (scripts of commit 3af553a) the mode clear failed in 155 of 800 trials and the mode set in 61. Correlated decoding failed less often in both memory bases and on each of the 12 observables of each basis, and Verification gives the counts per observable.

| Memory basis | Failures, mode set (95 % interval) | Failures, mode clear (95 % interval) | Only with the mode set | Only with the mode clear | Measured by |
| --- | --- | --- | --- | --- | --- |
| X | 31 of 400 (5.5 to 10.8 %) | 77 of 400 (15.7 to 23.4 %) | 2 | 48 | `make targets-benefit` |
| Z | 30 of 400 (5.3 to 10.5 %) | 78 of 400 (15.9 to 23.7 %) | 0 | 48 | `make targets-benefit` |
| Both | 61 of 800 (6.0 to 9.7 %) | 155 of 800 (16.8 to 22.3 %) | 2 | 96 | `make targets-benefit` |

## Synthesis and layout

The block is built for ASAP7 with the stock OpenROAD flow scripts in `$FLOW_HOME`. `syn/config.mk` and `syn/constraint.sdc` set up the flow, and `syn/flow_report.py` prints the figures below from the flow's own reports. These targets are not part of CI.

| Command | What it runs |
| --- | --- |
| `make synth` | The full-size top (64 lanes) through Yosys with the slang front end, then the flow's post-synthesis timing report and the worst paths at the slow (WC) and the fast (BC) corner |
| `make pnr` | The top built with `KAO_LANES=$(PNR_LANES)` (1 by default) through floorplan, macro placement, placement, clock tree, routing and the final report, then the final report and the worst paths at each corner. With `PNR_STOP=grt` the flow stops after global routing and its repairs, and the report gives the timing of that stage at each corner (parasitics from the global routes), the congestion overflow and both power-grid checks |
| `make gate` | The netlists of `make pnr` after synthesis and after routing in the top-level testbench, then a reset from X and an operating run from X in Icarus Verilog |
| `make gate-cells` | The Verilator models of the ASAP7 sequential cells against the library cells |

The flow's report script times all corners in one run and prints only the worst of them, so the targets run it once per corner with `CORNERS` set to that corner. Its reports hold one path per check, so `syn/kao_paths.tcl` then writes the ten worst setup and hold paths at each corner, one per endpoint. `flow_report.py` prints the cell count, the area, the worst slacks, the ten worst setup paths at WC and the ten worst hold paths at BC, and names the RTL module and register at both ends of every failing path. It fails when any of these reports is missing. `FLOW_CORES` (3 by default) sets the threads of the flow up to global routing, and `ROUTE_CORES` (the same by default) those of detailed routing and the later stages. The router's memory grows with the routing it has done and hardly with its thread count (see Detailed routing memory), so fewer threads do not make it fit a smaller machine. The outputs go to `build/flow` and `build/gate`.

### Fan-out check of one module

Before placement no net is buffered, so a net of a hundred loads fails the report by itself. You can check the fan-out of one module without the full flow. `syn/kao_fanout.tcl` reads the synthesis list as the flow does, writes `coarse.json` after `synth -run :fine` and `opt -full`, and maps the module with the area script of ABC onto the slow-corner cells into `mapped.json`. `syn/kao_fanout.py` then prints, for every RAM instance and macro control pin (addresses and enables), the largest number of loads on a net that drives the pin, and fails above `--limit`.

```
mkdir -p build/fanout
KAO_FANOUT_TOP=kao_msg KAO_FANOUT_OUT=build/fanout yosys -q -c syn/kao_fanout.tcl
python3 syn/kao_fanout.py build/fanout/mapped.json --top kao_msg --limit 16
```

`FLOW_HOME` must point at the flow scripts. `KAO_FANOUT_LANES` selects a reduced-lane build (64 by default), and `KAO_FANOUT_BLACKBOX` lists modules to leave out, which keeps a 64-lane kao_post near 300 MB (`KAO_FANOUT_BLACKBOX="kao_shift kao_post_fwd kao_post_back kao_post_fifo"`).

You can time the same mapping with OpenSTA. `syn/kao_unit_sta.tcl` reads `mapped.v` with the slow-corner libraries and the macro libraries, sets an ideal 1,876 ps clock on `clk_i` with zero port delays, and prints the worst path from register to register, from register to macro pin and from input port, and the ten worst endpoints. There is no wire delay, so the figures are those of an unplaced module.

```
KAO_STA_TOP=kao_relay KAO_STA_NETLIST=build/fanout/mapped.v sta -exit syn/kao_unit_sta.tcl
```

### Reduced-lane build

The full-size top has over a million cells, so the layout runs on a reduced-lane build. Even the 1-lane top, about 91,000 instances after placement, needs more memory in detailed routing than a 24 GB machine has (see Results), so you must give `make pnr` a swap file of about 20 GB or a larger machine. With `KAO_LANES=8` the engine has 8 check lanes in place of 64, and the image format, the 128-bit syndrome stream, the frame stream and the register map stay as they are. Lanes 8 to 63 of stream words and image tables are ignored, and an image whose Z exceeds 8 is rejected with the size error. The macro threshold of the RAM wrappers scales with the lane count, so every store that is built from macros at full size is built from macros in the reduced build too.

You choose the lane count with `PNR_LANES`, and you must pass the same value to both targets, for example `make pnr PNR_LANES=2` and then `make gate PNR_LANES=2`. `make gate` runs the case `lanes<PNR_LANES>` from `dv/tests/cases`, whose codes fit the lane count. The cases `lanes8`, `lanes2` and `lanes1` exist, and `dv/py/gen_cases.py` makes them.

The RTL builds at 1, 2, 4, 8 and 64 lanes (Verilator and slang lint, and Yosys elaboration with `KAO_ELAB_LANES` set for `lint/elab.tcl`). Below 8 lanes kao_relay pads its lane sums to whole groups of 8, and at 1 lane every lane index is kept 1 bit wide. At 2 lanes the top-level test `long_run` passes on `lanes2`, in which rounds 20 and 21 of Z wait in the detector FIFO while window 3 decodes, and the 64-lane build gives the same log on that case.

The flow's synthesis of the 1-lane top gives 79,615 cells and 14,391 um2 on release 1.2, and gave 77,186 cells and 13,201 um2 on release 1.1, of which the frame records of kao_commit and the settle hold add about 2,100. Before them it gave 75,102 cells and 12,925 um2, against 79,215 cells and 13,536 um2 before the column sets of kao_sched_steer were refreshed by a walk, the checker's base table was written per slot and the scoreboard history became a countdown per column. The table below is from an earlier RTL. Its cell counts were estimated with a Yosys mapping onto the ASAP7 cells of the slow corner, run by hand outside the flow. It gives 182,928 cells at 8 lanes, close to the 185,768 of the flow's synthesis of an earlier RTL, and 88,297 cells at 2 lanes with the weight groups of kao_relay padded to 8 lanes in a local copy. About 56,700 cells do not scale with the lane count and about 15,800 do per lane. The flow's synthesis of the RTL of commit d602327 gave a smaller share per lane, 79,215 cells at 1 lane and 92,227 at 2 lanes, or about 13,000 per lane. With that share the 77,186 cells of this release hold about 64,000 that do not scale. The largest parts that do not scale are:

| Instance | Cells at 2 lanes | Flops | Content |
| --- | --- | --- | --- |
| `u_sched.u_steer` | 17,072 | 576 | Column sets of every beat decoded from the base table each cycle (1,536 column compares), and a base-table read per slot for each of three beats |
| `u_csr.u_loader.u_checker` | 10,323 | 1,282 | The base table (1,152 flops at 2 lanes) and the entry checks |
| `u_window` | 9,343 | 1,705 | Arrival times (2 x 16 x 32 flops), deadline arithmetic and the escalation header |
| `u_sched.u_board` | 5,486 | 1,854 | The write history of the scoreboard (1,470 flops) |
| `u_csr` | 3,739 | 782 | Registers and the 16 counters |
| `u_commit` | 3,482 | 770 | The image words of an observable-mask line, collected before the write (960 flops), and the output FIFO |

### Gate-level runs

The classes of the top-level testbench do not compile in Icarus Verilog, so `make gate` runs the top-level test (`GATE_TEST`, long_run by default) on the netlist in Verilator, which starts from random values instead of X. Verilator 5.052 gives the table models of the library flops the wrong ordering between the free and the gated clock, so that build replaces every sequential cell of the netlist with its model in `dv/unit/asap7/cells`. Every cell of the RVT sequential library has a model, and `make gate-cells` checks each against its library cell in Icarus. The build fails when the netlist holds a sequential cell that has no model. It also sets `KAO_GATE`, which leaves out the probe of the issued beat (`u_sched.beat_o`), because a flat netlist has no such hierarchy, and every test that needs the probe then stops with a failure. The reference model and the scoreboard follow the frame format of the specification at every lane count, so `long_run_debug` checks the 24 correction beats per round of a reduced-lane build too. Icarus then runs two testbenches of its own on the same netlist, both started from X. `syn/kao_gate_reset_tb.sv` holds every input idle and checks that the control outputs are known after the reset. `syn/kao_gate_run_tb.sv` loads the image of the case, runs its stream at one round every 533 cycles with the escalation ring off, stops and waits for the drain. It compares every frame beat with the frames of the bit-exact model (`dv/py/kao_decode.py`), and checks the control outputs in every cycle after the release. A window cut by the watermark or the deadline fails the run, because the model cannot predict it.

Both targets run `syn/kao_gate.sh`, which takes its settings from the make variables below. Every part in `GATE_PARTS` runs on every stage in `GATE_STAGES`, also after an earlier part has failed, and the target fails when any part fails or cannot run. A missing netlist, library or case is reported by name. The outputs of a stage go to `build/gate/<stage>`, with a log and the wall time and peak memory of each part.

| Variable | Default | Meaning |
| --- | --- | --- |
| `GATE_STAGES` | `synth route` | Netlists to run: `rtl` (the reduced-lane RTL, Verilator test only), `synth` (`1_2_yosys.v`), `grt` (the netlist of `5_1_grt.odb`, for a layout whose detailed routing did not finish) and `route` (`6_final.v`) |
| `GATE_PARTS` | `test reset run` | The Verilator test, the reset from X and the operating run from X in Icarus |
| `GATE_TEST` | `long_run` | Top-level test of the Verilator part |
| `GATE_CASE` | `lanes<PNR_LANES>` | Case from `dv/tests/cases` |
| `GATE_SEED` | 118 | Seed of the test and of the initial values in Verilator |
| `GATE_CYCLES` | 40000 | Cycle limit of the Verilator test |
| `GATE_RUN_CYCLES` | 40000 | Cycle limit of the operating run |
| `GATE_DEBUG` | 0 | 1 runs the Icarus run in debug mode, with CTRL.DEBUG set and the frames of the model in debug mode |
| `GATE_CORR` | 0 | A phase-2 cap (1 to 63) runs the Icarus run in correlated mode. `syn/kao_gate_corr.py` writes the image of the case with the mode set and every column that both bases use paired with the same column, and draws a Y-correlated stream on which the model commits at least one phase-2 decision. Only `lanes1` can run, because the bases of `lanes2` and `lanes8` differ in l and m, which correlated mode rejects with GEOMETRY. In every run CNT_CORR_LEGS and CNT_CORR_WINS must equal the counts of the model |
| `GATE_BUILD_MEM` | 2500 | Address space in MB for the Verilator step, which needs up to 1.8 GB on the 1-lane netlist |
| `GATE_SEQ_DELAY` | 0.01 | Clock-to-output delay in ns of the library sequential cells in Icarus |
| `PNR_LANES` | 1 | Lane count of the netlists |

### Flow settings

Settings that differ from the flow's defaults:

* `SYNTH_ARGS = -noabc` and an empty `ADDER_MAP_FILE`, so that cell mapping is left to the flow's own ABC step and adders use the flow's Kogge-Stone map.
* `SYNTH_HIERARCHICAL = 1` for the full-size top only. ABC mapping the flat million-cell top was stopped by the kernel at 13.1 GB with 6.3 GB more for Yosys, while module by module the run on commit 423f058 took 43 minutes at a peak of 8.3 GB.
* `ABC_AREA = 1` for the full-size top only. The five mapping passes of the speed script took 810 s of processor time on the 8-lane top of 186,000 cells, and the full-size top is about six times larger. The area script maps it in one pass to keep `make synth` within a few hours.
* `CORNER = WC` for synthesis and repair, and `CORNERS = WC BC` with the macro libraries added to both corners.
* `HOLD_SLACK_MARGIN = 20` (ps), because repair sees only the slow corner and can leave a macro write path a fraction of a picosecond below zero at the fast corner after global routing.
* `MACRO_PLACE_HALO = 2 2` and `GDS_ALLOW_EMPTY = fake.*`, because the fakeram and fakeregfile macros have no layout.
* A power grid of its own in `syn/kao_pdn.tcl`. The macro grids add M5 straps at half the core pitch, because the 4.18 um wide 512x8 macro can sit between two core straps and leave its M4 pins unconnected.
* Rows and tap cells from `syn/kao_tapcell.tcl`, which drops every row segment narrower than two core M5 strap pitches (10.8 um). A shorter segment beside a macro can miss every strap, and the rails of its cells then reach no supply.
* Power-grid checks after the grid is built (`syn/kao_pdn_check.tcl`, shapes only, because the standard cells are not placed yet) and after detailed placement (`syn/kao_place_check.tcl`, every instance). A failed check stops the flow, and so does the IR-drop analysis of the final report, which runs with the platform's `PWR_NETS_VOLTAGES` and `GND_NETS_VOLTAGES`. `flow_report.py` prints the floorplan check, the worst IR drop of VDD and VSS, and the run time and peak memory of each flow step. It fails when the floorplan check or either IR drop is missing from the logs.

Timing exceptions in `syn/constraint.sdc`:

* The early input budget adds 150 ps to the twentieth of the period that every port gets, because the flops that drive the inputs share the block's clock tree and launch no earlier than its smallest insertion delay (316.9 ps at the fast corner in the 1-lane layout of commit 55821f8). Without it, the AXI4 input paths of kao_dma failed hold by -31.7 ps after global routing. The late budgets and the output budgets are unchanged.
* Paths from `rst_ni` are not timed. Its assertion is asynchronous and its release is synchronized in kao_reset_sync, whose flops start the timed reset paths.
* Before placement the reset pins of the flops are not timed, because the synchronized reset is one unbuffered net until placement buffers it. `make synth` sets `KAO_DATA_PINS_ONLY` for this, and `make pnr` times the reset pins at every stage.

### Results

The clock target is 1,876 ps (533 MHz) at both corners. The timing of `make synth` is taken before placement on the unbuffered netlist of the area script of ABC, so a net of high fanout shows as a long single-stage delay.

| Figure | Value | Measured by |
| --- | --- | --- |
| Full-size top, release 1.3 (commit d3960bb) | 2,008,645 cells, 293,755 um2, 368 macros (76 of 128x64, 5 of 64x256 and 287 register files of 32x46). Setup +334.4 ps at WC, from `ctx_s1_q` of kao_relay_corr through a conditioning-store read and its SECDED decoder to `ecc_o` of kao_relay, and +935.3 ps at BC. Hold +48.5 ps at WC and -1.6 ps at BC, from `line_q` of kao_commit to the observable-mask macros, before any hold repair. 72 minutes on a loaded machine, largest process 9.2 GB | `make synth` |
| Area of correlated mode (commit d3960bb against commit 2be7bd6) | 105,021 cells and 21,298 um2 (7.8 %), of which 6,950 um2 are the two conditioning stores, 2,696 um2 the Lambda1 half of the prior macros, 3,248 um2 the second weight unit, 4,393 um2 kao_relay_corr with its three decoders and two encoders, 1,532 um2 the relay datapath, 1,294 um2 the Lambda' select of kao_post_fwd and 144 um2 kao_sched_corr | `make synth` (module statistics of Yosys) |
| Full-size top, registered relay write path (commit 2be7bd6, before the Lambda1 prior word and the RTL of correlated mode) | 1,903,624 cells, 272,457 um2, 343 macros. Setup +549.0 ps at WC, from `win_o` of kao_window to `cap_q` of kao_sched, and +935.3 ps at BC. Hold +48.6 ps at WC and -1.5 ps at BC, from `line_q` of kao_commit to the observable-mask macros, before any hold repair. 56 minutes at a peak of 8.8 GB | `make synth` |
| 1-lane top after global routing, release 1.3 (commit d3960bb) | 85,369 cells after synthesis. Grid checks on the floorplan and after detailed placement passed for VDD and VSS. 17,118 um2 at 43 % utilization with no overflow. Setup +62.8 ps at WC (`read_ptr_q` of kao_commit to `frm_tdata_o`, a path to an output port with its budget) and +687.0 ps at BC. Hold +53.8 ps at WC and +20.0 ps at BC, the latter from `beat_q` of kao_post_fwd to the line-store macro of kao_post. 94 minutes on a loaded machine, each step under 2.4 GB, on 4 threads. Detailed routing was not attempted, because it needs more than the machine's 24 GB | `make pnr PNR_LANES=1 PNR_STOP=grt FLOW_CORES=4` |
| 1-lane top after global routing, early input budget and hold margin (commit 55821f8, before the RTL of correlated mode) | 80,839 cells after synthesis. Grid checks on the floorplan and after detailed placement passed for VDD and VSS. 15,805 um2 at 43 % utilization with no overflow. Setup +113.8 ps at WC (`win_o` of kao_window to `cap_q` of kao_sched) and +698.9 ps at BC. Hold +54.5 ps at WC and +20.1 ps at BC. 36 minutes, each step under 2.3 GB, on 4 threads. Detailed routing was not attempted, because it needs more than the machine's 24 GB | `make pnr PNR_LANES=1 PNR_STOP=grt FLOW_CORES=4` |
| 1-lane top after global routing, early input budget only (commit d8d91fa, the RTL of release 1.2) | No port path among the worst hold paths. Setup +11.0 ps at WC (`read_ptr_q` of kao_commit to `frm_tdata_o`) and +669.1 ps at BC. Hold +32.3 ps at WC and -0.1 ps at BC, from `prior_line_q` of kao_relay to the prior macro. Smallest clock insertion delay 536.6 ps at WC and 316.9 ps at BC (`report_clock_latency` on the netlist after global routing) | `make pnr PNR_LANES=1 PNR_STOP=grt FLOW_CORES=4` |
| Full-size top, release 1.2 (RTL of commit cae7f26) | 1,903,939 cells, 272,334 um2, 343 macros. Setup +76.7 ps at the slow corner (WC), from `beat_q` of kao_post_fwd through the SECDED encoder of kao_relay to the solution-store macros, and +960.5 ps at BC. Hold +48.5 ps at WC and -1.6 ps at the fast corner (BC), from `line_q` of kao_commit to the observable-mask macros, before any hold repair. 96 minutes at a peak of 8.7 GB. Store protection and the other changes of release 1.2 add 70,526 cells, 14,084 um2 (5.5 %) and 35 macros to release 1.1. Of that area the SECDED encoders and decoders and the parity generators, which synthesize as modules of their own, take 6,604 um2, and the rest is mostly the wider macros of the protected stores | `make synth` |
| 1-lane top after global routing, release 1.2 (RTL of commit cae7f26) | Grid checks on the floorplan and after detailed placement passed for VDD and VSS. 15,753 um2 at 43 % utilization with no overflow. Setup +0.3 ps at WC (`paddr_i[5]` to `pslverr_o`) and +600.4 ps at BC. Hold -11.8 ps at WC and -31.7 ps at BC, failing, on paths from the AXI4 inputs of kao_dma (`m_axi_awready_i`, `m_axi_rdata_i`, `m_axi_rresp_i`) to its flops. 79,615 cells after synthesis. Synthesis 4 minutes, floorplan 10, placement 21, clock tree 13, global routing 26, each under 2.4 GB, on 4 threads. Detailed routing was not attempted, because it needs more than the machine's 24 GB | `make pnr PNR_LANES=1 PNR_STOP=grt FLOW_CORES=4` |
| Netlist after global routing of release 1.2 | 91,423 instances without the tap cells. Reset and operating run from X in Icarus pass (62 frame beats equal to the bit-exact model, 1,225 s), and `long_run` passes in Verilator with the sequential cell models (0 model mismatches). 33 minutes at a peak of 2.4 GB | `make gate GATE_STAGES=grt PNR_LANES=1` |
| Full-size top, release 1.1 (commit 366b91b, RTL of commit cda9940) | 1,833,413 cells, 258,250 um2, 308 macros. Setup +527.2 ps at the slow corner (WC), from `last_round_o` of kao_ingress to `cap_q` of kao_sched, and +975.7 ps at BC. Hold +47.7 ps at WC and -2.0 ps at the fast corner (BC), from the write-data registers of kao_post_back to the posterior bank macros, before any hold repair. 91 minutes at a peak of 8.4 GB | `make synth` |
| Full-size top, before the frame records and the settle hold (commit 423f058) | 1,807,011 cells, 254,331 um2, 308 macros. Setup +542.4 ps at the slow corner (WC), from `win_o` of kao_window to `cap_q` of kao_sched, and +975.3 ps at BC. Hold +47.7 ps at WC and -2.0 ps at the fast corner (BC), from the write-data registers of kao_post_back to the posterior bank macros, before any hold repair. 43 minutes at a peak of 8.3 GB | `make synth` |
| Full-size top, before the fan-out changes (commit ee45e01) | 1,823,589 cells, 256,597 um2. Setup -127.6 ns at WC on `test_en_i` to `pready_o` through the port-enable flop, which Yosys had merged onto the synchronized reset (20,706 loads), then -6.31 ns from `line_index_q` of kao_post to the read addresses of the 32 macros of the message line store. The earlier report of commit 0eea9b2, with the port-enable net left out, had 2,427 failing endpoints, every one behind a net of 68 or more loads | `make synth` |
| 1-lane top, release 1.1 (commit da134db, RTL of commit cda9940) | 77,186 cells after synthesis. Grid checks on the floorplan and after detailed placement passed for VDD and VSS. After global routing: 14,361 um2 at 43 % utilization, 87,498 nets with no overflow (588,066 um of wire), setup +103.76 ps at WC (`paddr_i[6]` to `pslverr_o`, +239.66 ps from register to register) and hold +13.39 ps at BC (within `beat_q` of kao_post_fwd), minimum period 1,772 ps, no slew, capacitance or fanout violation. Synthesis 5 minutes, floorplan 7, placement 17, clock tree 7, global routing 13, each under 2.2 GB. Detailed routing: pin access 10 minutes, then the first iteration in 49 minutes to 24,344 violations at a peak of 23.6 GB resident, with up to 11.0 GB of a 20 GB swap file in use. The run was stopped at 60 % of the second iteration (13,417 violations) after 35 more minutes, to leave the machine to CI, so it gives no DRC count, no timing after routing and no IR drop | `make pnr PNR_LANES=1 FLOW_CORES=6 ROUTE_CORES=6`, run as far as detailed routing |
| Netlist after global routing of release 1.1 | 87,693 instances without the tap cells. Reset and operating run from X in Icarus pass (62 frame beats equal to the bit-exact model), and `long_run` passes in Verilator with the sequential cell models (0 model mismatches). In debug mode the run from X in Icarus gives all 1,238 frame beats equal to the model | `make gate GATE_STAGES=grt PNR_LANES=1`, with `GATE_PARTS=run GATE_DEBUG=1` for debug mode |
| 1-lane top, RTL of commit ae0b0a8 with the row cut and floorplan grid check of commit 5fa1dae | 75,102 cells after synthesis. Grid check on the floorplan passed for VDD and VSS, and every placed instance reaches both nets (`check_power_grid` run by hand on the placed design, because the check after placement was added to the flow later). After global routing: 14,127 um2 at 43 % utilization, 86,262 nets with no overflow, setup +8.89 ps and hold +0.78 ps (worst of WC and BC), minimum period 1,867 ps, no slew, capacitance or fanout violation. Floorplan 17 minutes, placement 31, clock tree 18, global routing 20, each under 2.3 GB. Detailed routing with 4 threads reached 8,934 violations at 60 % of its first iteration after 58 minutes, at 21.0 GB resident with no swap used, and was stopped so that the target runs and CI could finish | The flow of `make pnr PNR_LANES=1 FLOW_CORES=4`, run as far as detailed routing |
| 1-lane top after routing (commit d602327 with the power grid of 2f218c8) | 94,594 standard cells, 19 macros, 14,804 um2 at 43 % utilization of a 189.5 um square die. Setup +19.1 ps at WC (`paddr_i[7]` to `pslverr_o`) and +611.2 ps at BC, hold +24.0 ps at WC and +10.1 ps at BC, no negative slack on any path. 6 router DRC violations (4 shorts, a metal spacing and a cut spacing). The power-grid check of the final report fails on 18 instances in one row next to the two 512x8 macros of kao_relay, whose VDD rail reaches no strap, so these figures come from a report with that check left out (`PWR_NETS_VOLTAGES` and `GND_NETS_VOLTAGES` empty). Detailed routing ran 5 iterations (`DETAILED_ROUTE_END_ITERATION=4`) in 74 minutes at a peak of 24.1 GB, with a 20 GB swap file | `make pnr PNR_LANES=1` |
| 1-lane top after global routing, same RTL | Setup +1.95 ps at WC, hold +2.88 ps at BC, minimum period 1,874 ps. The two earlier detailed routings stopped, one killed by the kernel at 24.4 GB and one stopped for time after its first iteration | `make pnr PNR_LANES=1` |
| Routed 1-lane netlist, Icarus from X | Reset passes. The operating run fails from cycle 4,988 on the X of the merge carry of kao_post_back, which this RTL did not reset and which the netlist of this release resets | `make gate GATE_STAGES=route PNR_LANES=1 GATE_PARTS="reset run"` |
| 1-lane top after synthesis, release 1.1 (RTL of commit cda9940) | 77,186 cells, 13,201 um2. Reset and operating run from X in Icarus pass (62 frame beats equal to the bit-exact model, 1,678 s on a loaded machine), and `long_run` and `long_run_debug` pass in Verilator with the sequential cell models and their shared cores (0 model mismatches). In debug mode the run from X in Icarus gives all 1,238 frame beats equal to the model (1,290 s at 388 MB) | `make gate GATE_STAGES=synth PNR_LANES=1`, with `GATE_TEST=long_run_debug GATE_PARTS=test` and `GATE_PARTS=run GATE_DEBUG=1` for debug mode |
| Earlier attempts | Full-size flat mapping stopped by the kernel in ABC at 13.1 GB. Release 1.0: -88.2 ns with a custom script, and the 8-lane layout stopped in global placement at 185,768 cells | `make synth`, `make pnr` |

