# kaolin-bpd

kaolin-bpd is a streaming sliding-window belief-propagation decoder for quantum LDPC memories, written in SystemVerilog. It decodes the X and Z detector streams of up to four code blocks in real time over 8-round windows that commit 4 rounds at a time. One layered min-sum engine of 64 check lanes by 8 edges per cycle serves every basis of every block at 533 MHz, time-sliced one layer or pass at a time, with restart legs, best-solution selection and Pauli-frame updates out.

This is release 1.4, which shares the engine between code blocks. VERSION reads 0xN0010004, where N is the block count of the build. The changes of each release are listed in `doc/release_notes.rst`.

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
           one stream pair, kao_ingress and kao_window    |  +----+-----+                +----v------+
 frame AXIS <--------------- per block -------------------+--| kao_commit|<---------------| kao_relay |
 32 bit                                                       +----------+   committed    +-----------+
```

## Features

- Up to 128 detectors, 768 fault columns and 3,072 edges per basis per round, Z = l * m up to 64 with permutations x^a y^b on the l x m grid
- 8-round windows committing 4 rounds, ping-pong window buffers per basis, boundary syndrome patch, short final windows and flush on STOP
- A last-round flag in the syndrome TUSER, so the other basis times its last windows from the last syndrome round rather than from the readout beat
- Layered offset or normalized min-sum with 6-bit messages and 8-bit saturating posteriors, repeated block columns per layer, X and Z layers interleaved in one pipeline
- Restart legs seeded from the previous marginals with loaded memory strengths, and lowest-weight solution selection
- For a window without a solution, the best hard decision of its completed legs (fewest unsatisfied checks) and a residual forward into the next window, counted in CNT_FORWARDS
- Watermark and deadline cuts with a patch and forward allowance for the last windows, all-zero window skip, engine clock gating, compressed messages and operand isolation of idle lanes
- Frame updates per committed round on a 32-bit AXI4-Stream, with a full-correction debug mode
- APB4 registers, interrupts and per-experiment counters, and configuration images fetched over AXI4 and checked (sizes, degrees, banks, placement, CRC-32) before use
- Escalation of unconverged windows to a host ring, through a queue of two records per context with as many ring writes outstanding
- Up to four code blocks of one code time-sliced on the engine (build parameter `KAO_BLOCKS`, 1 to 4). Each block has its own syndrome and frame streams, FIFOs, windows, RUN, STOP, DEBUG, NOSTALL, status, interrupt causes and counters in a register bank of its own. The engine is granted round robin among the eligible contexts, whatever the FIFO fill
- Correlated X-Z decoding for Y faults, with a second phase per window whose priors are lowered on the columns whose partner the other basis set, and lowest-weight selection between the two phases
- SECDED on the detector FIFOs, the solution stores and the prior, strength and observable-mask tables, and parity on the posterior banks, the line stores and the message store, with an error log, two error counters and two interrupts. Stores built from flops are not protected (the window buffers and patch words, the base table, geometry and parameters, the frame records and output FIFOs, and the escalation headers)

## Documents

- `doc/interface.rst`: ports, registers, image format, streams, escalation records, firmware sequence, errors and reset
- `doc/decoding.rst`: the decoding algorithm, bit-exact
- `doc/microarchitecture.rst`: units, pipeline, hazards, passes and fallback, window hand-over with the patch and forward walk, deadline pipeline, stores and the SRAM access budget
- `doc/design_review.rst`: design review findings and the tests that cover them
- `doc/verification.rst`: testbench, test plan, cover points, target protocol, results and known issues
- `doc/release_notes.rst`: the changes and measured figures of every release
- `doc/route_memory.rst`: memory of the detailed router of the 1-lane layout against its thread count, and the probe that measures it
- `sw/kao_regs.h`: register header for firmware
- `formal/README.md`: the formal proofs, their harnesses and sizes, and the faults they found

## Measured results

The table gives every figure of this release with the command that measures it. The performance targets are scored over the three codes bb72, bb108 and hgp, and a miss of any code is a miss. Each target is measured with correlated mode clear by the command given, and with the mode set by the same command with `TARGETS_CORRELATED=10`. The figures of release 1.3, measured on one block, are given in the release notes.

| Figure | Target | Release 1.4 | Measured by |
| --- | --- | --- | --- |
| Backpressure at p = 0.3 %, 1 block | 0 | not yet measured | `make targets TARGETS_BLOCKS=1 TARGETS_CODES="bb72 bb108 hgp"` |
| Windows committed within 2,132 cycles of their last round at p = 0.3 %, 1 block | at least 99.9 % | not yet measured | `make targets TARGETS_BLOCKS=1 TARGETS_CODES="bb72 bb108 hgp"` |
| Largest commit latency at p = 0.3 %, 1 block | at most 4,264 cycles | not yet measured | `make targets TARGETS_BLOCKS=1 TARGETS_CODES="bb72 bb108 hgp"` |
| Observables inside the floating-point model's 95 % interval at p = 0.3 %, 1 block | all | not yet measured | `make targets TARGETS_BLOCKS=1 TARGETS_CODES="bb72 bb108 hgp"` |
| Engine-active fraction at p = 0.1 %, 1 block | at most 25 % | not yet measured | `make targets TARGETS_BLOCKS=1 TARGETS_CODES="bb72 bb108 hgp"` |
| SRAM accesses per round at p = 0.1 %, 1 block | below 2,000 | not yet measured | `make targets TARGETS_BLOCKS=1 TARGETS_CODES="bb72 bb108 hgp"` |
| Backpressure at p = 0.3 %, 4 blocks | 0 | not yet measured | `make targets TARGETS_BLOCKS=4 TARGETS_CODES="bb72 bb108 hgp"` |
| Windows committed within 2,132 cycles of their last round at p = 0.3 %, 4 blocks | at least 99.9 % | not yet measured | `make targets TARGETS_BLOCKS=4 TARGETS_CODES="bb72 bb108 hgp"` |
| Largest commit latency at p = 0.3 %, 4 blocks | at most 4,264 cycles | not yet measured | `make targets TARGETS_BLOCKS=4 TARGETS_CODES="bb72 bb108 hgp"` |
| Observables inside the floating-point model's 95 % interval at p = 0.3 %, 4 blocks | all | not yet measured | `make targets TARGETS_BLOCKS=4 TARGETS_CODES="bb72 bb108 hgp"` |
| Engine-active fraction of each block (its CNT_ENGINE_BLOCK over its CNT_CYCLES) at p = 0.1 %, 4 blocks | at most 25 % | not yet measured | `make targets TARGETS_BLOCKS=4 TARGETS_CODES="bb72 bb108 hgp"` |
| Engine-active fraction of the whole engine (CNT_ENGINE_ACTIVE over CNT_TOTAL) at p = 0.1 %, 4 blocks | none (reported) | not yet measured | `make targets TARGETS_BLOCKS=4 TARGETS_CODES="bb72 bb108 hgp"` |
| SRAM accesses per round at p = 0.1 %, 4 blocks | below 2,000 | not yet measured | `make targets TARGETS_BLOCKS=4 TARGETS_CODES="bb72 bb108 hgp"` |
| Engine-active cycles per iteration over both windows of one block, operating mode | at most 106 | 105.0 on commit b1350fa | `make coverage` (`full_size_rate`) |
| Cycles between iteration starts of a context in steady state, one block busy | 96 | 96 on all 30 intervals on commit b1350fa | `make coverage` (`full_size_rate`) |
| Engine-active cycles per iteration over both windows of one block, debug mode | at most 106 | 103.2 on commit b1350fa | `make coverage` (`full_size`) |
| Engine-active cycles per iteration over both windows of one block, correlated mode | at most 106 | 105.9 on commit b1350fa | `make coverage` (`corr_full_rate`) |
| Cycles between iteration starts of a context, every context of four blocks busy | 48 per busy context | On the rate in all 49 intervals, each with every context busy, on commit b1350fa | `make coverage` (`blocks_rate`) |
| Engine-active cycles per window iteration, every context of four blocks busy | at most 53 | 45.0 on commit b1350fa | `make coverage` (`blocks_rate`) |
| Largest commit latency of the last windows | at most 4,264 cycles | 3,587 cycles on commit b1350fa | `make coverage` (`last_windows_deadline`) |
| Largest commit latency, four blocks busy on the full-size image | at most 4,264 cycles | Within the limit for every window, CNT_MAX_LATENCY 3,209 to 3,305 cycles per block, on commit b1350fa | `make coverage` (`blocks_latency`) |
| Longest run of unconverged windows, 2,500 rounds at p = 0.3 % | at most 3 | 1 (3 unconverged windows of 1,251) on commit b1350fa | `make coverage` (`cascade_stream`) |
| Line and branch coverage of the RTL, cover points | 90 %, every cover point | Lines 99.28 %, branches 99.63 %, 122 of 122 cover points, 149 of 150 top-level entries passed and the other (`corr_wmark_no_phase2`) a listed known issue, on commit b1350fa | `make coverage` |
| Full-size top at 4 blocks, cells, area and macros | none | 2,584,515 cells, 425,153.7 um2 with macros, 427 macros on commit 34bc027, against 2,008,645 cells, 293,755 um2 and 368 macros in release 1.3 | `make synth` |
| Full-size top at 4 blocks, setup slack at WC before placement | at least +300 ps | -213.1 ps (TNS -84,049 ps) on commit 34bc027, against +334.4 ps in release 1.3. Missed after two attempts (the first gave -333.0 ps on commit a91b047), see the known issues | `make synth` |
| Full-size top at 4 blocks, setup slack at BC before placement | none | +871.1 ps on commit 34bc027, against +935.3 ps in release 1.3 | `make synth` |
| Full-size top at 4 blocks, hold slack before hold repair | none | +48.5 ps at WC and -1.6 ps at BC on commit 34bc027, as in release 1.3 | `make synth` |
| 1-lane top at 2 blocks after global routing, setup and hold slack at WC and BC | no negative slack | Setup -2.2 ps at WC (TNS -2.8 ps) and +673.7 ps at BC, hold +33.7 ps at WC and +20.0 ps at BC, on commit 34bc027. Missed after two attempts (the first gave -24.7 ps at WC on commit a91b047), see the known issues | `make pnr PNR_SCOPE=top PNR_STOP=grt` |
| 1-lane top at 2 blocks after global routing, overflow and power-grid checks | no overflow, both checks pass | No overflow and both checks pass, 24,853 um2 at 43 % utilization, on commit 34bc027 | `make pnr PNR_SCOPE=top PNR_STOP=grt` |
| Netlists of the 2-block layout after synthesis and global routing, reset, operating run and debug-mode run from X in Icarus | pass | Both netlists of commit 34bc027 pass the reset, the operating run (62 frame beats per block, each equal to the model) and the debug-mode run (1,238 frame beats per block) from X | `make gate PNR_SCOPE=top GATE_STAGES="synth grt"`, with `GATE_PARTS=run GATE_DEBUG=1` for debug mode |
| The same netlists, `long_run` in Verilator with the cell models | pass | Both netlists of commit 34bc027 pass | `make gate PNR_SCOPE=top GATE_STAGES="synth grt"` |
| CI run time on 2 cores | at most 30 minutes | not yet measured | `bash .ci/run` |

Commit 34bc027 holds the RTL and the constraints of the release. Every known issue is listed at the end of the verification chapter, with its reason.

## Build and test

You need Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with Yices, Bitwuzla and Boolector, eqy, Icarus Verilog, ccache, Python 3 with NumPy, and GNU make. The mutant rows proved equivalent need eqy, and `make gate` and `make gate-cells` need Icarus Verilog.

| Command | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis file lists, at each block count of `LINT_BLOCKS` (1 and 4 by default) |
| `make elab` | Yosys elaboration of the whole design at the same block counts, failing on unintended latches, combinational loops, undriven or multiply driven nets |
| `make test` | Unit and top-level tests with assertions on, fixed seeds |
| `make test-unit` | The unit tests, including `model_check` and the model self-test `model_selftest` |
| `make model-check` | `model_check` alone, which compares the reference model with a second bit-exact decoder in NumPy on every case of `dv/tests/cases` |
| `make coverage` | Every top-level test on a build with line, branch and cover-point counters, checked against 90 % of the RTL's lines and branches and every cover point of the test plan |
| `make formal` | The SymbiYosys proofs `formal/kao_*.sby`, each with its mode and depth |
| `make mutants` | Applies each row of `dv/mutants/table.tsv` to a copy of the tree and runs its test, failing on a mutant that survives without a waiver |
| `make test-blocks1` | Eight top-level tests on a testbench built with one block in `build/test/blocks1`. `BLOCKS1_TESTS` changes the list |
| `make ci` | lint, elab, the unit tests with `model_check`, coverage (which gives every top-level test its verdict), `test-blocks1`, formal and mutants, in two lanes that run side by side (coverage and then `test-blocks1`, and lint, elab, formal, the unit tests and mutants in that order), with the output of each step in `build/ci` |
| `make targets` | The three performance targets of the specification on the top-level testbench, outside CI. It runs one 20,000-round experiment per memory basis for targets 1 and 3 and 400 short trials per basis for target 2, `TARGETS_JOBS` simulations at a time. `TARGETS_CODES` chooses the codes (`bb72` by default, `"bb72 bb108 hgp"` for all three), and `TARGETS_BLOCKS` the number of blocks that run at once in each experiment (1 by default, up to the `TB_BLOCKS` of the build) |

`BUILD_DIR=` moves the outputs, `JOBS=` sets the parallel jobs (all cores by default), and `TOPS=` lints or elaborates chosen modules. `TB_BLOCKS=` sets the block count of the top-level testbench (4 by default). `make test TESTS="commit long_run"` runs chosen unit and top-level tests by their names in `dv/tests.mk`. The reduced package of the formal proofs is always written to `build/formal/small`, whatever `BUILD_DIR` is.

The CI entry point is `bash .ci/run`. It installs the missing tools that Debian or PyPI packages provide, and stops with a message when a tool is still missing, when Verilator is not version 5 or when Yosys has no `read_slang`. It then runs `make ci`.

### Synthesis and layout

The block is built for ASAP7 with the stock OpenROAD flow scripts in `$FLOW_HOME`. `syn/config.mk` and `syn/constraint.sdc` set up the flow for every size, and `syn/flow_report.py` prints the figures from the flow's own reports. These targets are not part of CI, and their outputs go to `build/flow` and `build/gate`.

| Command | What it runs |
| --- | --- |
| `make synth` | The full-size top (64 lanes, `SYNTH_BLOCKS` blocks, 4 by default) through Yosys with the slang front end, then the post-synthesis timing report and the worst paths at the slow (WC) and the fast (BC) corner |
| `make pnr` | Every unit of the top at `PNR_LANES` lanes (1 by default) and `PNR_BLOCKS` blocks (2 by default), each on its own, through floorplan, macro placement, placement, clock tree, routing and the final report at each corner, `PNR_JOBS` units at a time (2 by default), then a summary that fails unless every unit passed. It also synthesizes the whole top at that size for `make gate`. With `PNR_SCOPE=top` the flow lays out the whole top instead, and with `PNR_STOP=grt` as well it stops after global routing and its repairs and reports the timing of that stage at each corner, the congestion overflow and both power-grid checks |
| `make gate` | The synthesized top of `make pnr` (and the netlists of a whole-top layout, with `PNR_SCOPE=top`) in the top-level testbench in Verilator, then a reset from X and an operating run from X in Icarus Verilog (see Gate-level runs in the verification chapter) |
| `make gate-cells` | The Verilator models of the ASAP7 sequential cells against the library cells |

The full-size top has over two million cells, so it is synthesized and timed but not laid out. The layout runs on the reduced-lane build, which keeps the image format, the 128-bit syndrome stream, the frame stream and the register map. Lanes above `KAO_LANES` of stream words and image tables are ignored, and an image whose Z exceeds the lane count is rejected with the size error. The macro threshold of the RAM wrappers scales with the lane count, so every store built from macros at full size is built from macros in the reduced build too. The RTL builds at 1, 2, 4, 8 and 64 lanes, and below 8 lanes kao_relay pads its lane sums to whole groups of 8. You must pass the same `PNR_LANES` and `PNR_BLOCKS` to `make pnr` and `make gate`. `make gate` runs the case `lanes<PNR_LANES>` from `dv/tests/cases`, or `lanes<PNR_LANES>_b<PNR_BLOCKS>` with more than one block (`lanes8`, `lanes2`, `lanes1` and `lanes1_b2` exist, made by `dv/py/gen_cases.py`).

The 1-lane top at two blocks has 120,415 cells after synthesis, which is past the 40,000 cells up to which the top is laid out whole, and its detailed routing needs more memory than a 24 GB machine has. `make pnr` therefore lays out each unit of kao_top on its own, from the same `syn/config.mk` and `syn/constraint.sdc` with `KAO_UNIT` naming the module. The units are kao_reset_sync, kao_clk_gate, kao_csr, kao_sched, kao_post, kao_cnu, kao_msg, kao_conv, kao_relay, kao_commit and kao_dma, and kao_ingress and kao_window once per block, with `KAO_UNIT_BLOCK` setting their `Block` parameter. `PNR_UNITS` can name a subset while you work, but the summary then fails, because a layout that leaves out a unit does not pass. The largest unit, kao_sched, has about 29,000 cells after synthesis. Each unit gets its own floorplan. kao_ingress, kao_dma and kao_msg have a lower utilization (15, 25 and 20 %), so that the core is taller than their macros, and kao_reset_sync and kao_clk_gate get a fixed core of 16 by 16 um. The few cells of kao_top itself (the watermark compares, the drain and store-access sums, the syndrome read mux, the port gating and the clock-gate enable) belong to no unit, so they are laid out only with `PNR_SCOPE=top`.

Every port of a unit gets the budgets of the top's ports. These budgets were set for the block's neighbours and do not add up across a boundary between two units, so a path from one unit into another is checked in two parts that together bound it only loosely. The sending unit may use all but 375.2 ps of the period before its output and the receiving unit all but 375.2 ps after its input, so the two setup checks together pass a path of up to about 1.6 periods. Each side also takes 93.8 ps of minimum delay from the other, so the two hold checks together pass a path up to 187.6 ps short. The logic of kao_top between two units is in neither part. Such paths are timed whole only by `make synth`, at full size and before placement, and by the whole-top layout of `PNR_SCOPE=top`. At a unit's own ports `rst_ni` carries the synchronized reset, so it is timed like any other input. The flops on the far side of a unit's ports belong to the neighbouring units, which sit on the same tree as the unit's own flops. `syn/kao_cts_latency.tcl` therefore runs after clock tree synthesis, measures the smallest insertion delay of the unit's tree at BC and sets it as the latency of `clk_ext`, in place of the figure of the whole top, and then runs the flow's repair that follows clock tree synthesis. kao_clk_gate has no register, so there `clk_ext` sits at the clock port. Its enable then arrives in the unit layout about one insertion delay earlier than from the flops of the top, which the setup check of the gate (over 1,000 ps of slack) can take. This model assumes no skew between a unit and its neighbours, and the engine units (kao_post, kao_cnu, kao_msg and kao_conv) sit behind the engine clock gate in the top, whose delay no unit layout sees. No load or driving cell is set at a unit's ports, and the flow places its pins freely.

The flow rebuilds a stage when the RTL or the SDC changes, but not when `syn/config.mk` or a hook script changes, so you must remove `build/flow` after such a change.

The full-size synthesis of one block needed about 9 GB of memory in release 1.3. At four blocks on commit 34bc027 the whole target took 114 minutes with a peak of 12.1 GB, on a machine shared with a layout, gate-level runs and test runs. Its synthesis step took 75 minutes at 8.3 GB, and the metrics step that follows it and each timing report needed about 12 GB. The 2-block layout of the whole top through global routing took 89 minutes with a peak of 3.5 GB. Detailed routing of the whole 1-lane top needs more memory than a 24 GB machine has, so `make pnr PNR_SCOPE=top` needs a swap file of about 20 GB or a larger machine (see `doc/route_memory.rst`). XXFIG_UNITS_TIME `FLOW_CORES` (3 by default) sets the threads of the flow up to global routing, and `ROUTE_CORES` (the same by default) those of detailed routing and the later stages. The router's memory grows with the routing it has done and hardly with its thread count, so fewer threads do not make it fit a smaller machine.

The flow's report script times all corners in one run and prints only the worst of them, so the targets run it once per corner with `CORNERS` set to that corner. `syn/kao_paths.tcl` then writes the ten worst setup and hold paths at each corner, one per endpoint. `flow_report.py` prints the cell count, the area, the worst slacks, the ten worst setup paths at WC and the ten worst hold paths at BC, and names the RTL module and register at both ends of every failing path. It also prints the power-grid checks after the floorplan, after detailed placement and in the final report, the worst IR drop of VDD and VSS at each corner, and the run time and peak memory of each flow step. `syn/kao_paths.tcl` also lists the minimum and maximum delay of every port and the unconstrained endpoints, and a layout fails when a port lacks either delay or an endpoint is unconstrained. A layout fails on a router violation, on negative setup or hold slack at either corner or on a failed power-grid check, and it fails when any of these reports is missing or cannot be read. The flow itself stops when a net is left unrouted. In unit mode each unit writes its figures to `pnr_result.json` in its log folder, and the summary prints them in one table.

Settings that differ from the flow's defaults:

* `SYNTH_ARGS = -noabc` and an empty `ADDER_MAP_FILE`, so that cell mapping is left to the flow's own ABC step and adders use the flow's Kogge-Stone map.
* `SYNTH_HIERARCHICAL = 1` for the full-size top only, because ABC needs more than 13 GB to map the flat top.
* `ABC_AREA = 1` for the full-size top only. The speed script maps in five passes, and the area script maps in one, which keeps `make synth` within a few hours.
* `CORNER = WC` for synthesis and repair, and `CORNERS = WC BC` with the macro libraries added to both corners.
* `HOLD_SLACK_MARGIN = 20` (ps), because repair sees only the slow corner and can leave a macro write path a fraction of a picosecond below zero at the fast corner.
* `CORE_UTILIZATION` of 40 % for a unit, 15, 25 and 20 % for kao_ingress, kao_dma and kao_msg, and a fixed core of 16 by 16 um for kao_reset_sync and kao_clk_gate.
* `POST_CTS_TCL = syn/kao_cts_latency.tcl` and `SKIP_CTS_REPAIR_TIMING = 1` for a unit, so that the repair after clock tree synthesis runs in the hook, once the latency of `clk_ext` is set.
* `MACRO_PLACE_HALO = 2 2` and `GDS_ALLOW_EMPTY = fake.*`, because the fakeram and fakeregfile macros have no layout.
* A power grid of its own in `syn/kao_pdn.tcl`. The macro grids add M5 straps at half the core pitch, because the 4.18 um wide 512x8 macro can sit between two core straps and leave its M4 pins unconnected.
* Rows and tap cells from `syn/kao_tapcell.tcl`, which drops every row segment narrower than two core M5 strap pitches (10.8 um). A shorter segment beside a macro can miss every strap, and the rails of its cells then reach no supply.
* Power-grid checks after the grid is built (`syn/kao_pdn_check.tcl`, shapes only, because the standard cells are not placed yet) and after detailed placement (`syn/kao_place_check.tcl`, every instance). A failed check stops the flow, and so does the IR-drop analysis of the final report, which runs with the platform's `PWR_NETS_VOLTAGES` and `GND_NETS_VOLTAGES`.

Timing exceptions in `syn/constraint.sdc`:

* The port delays are referenced to a virtual clock, `clk_ext`, which stands for the external flops that drive the inputs and take the outputs, in the setup and the hold check alike. It has the period of `clk` and a source latency of 316.9 ps, the smallest insertion delay of the block's tree (fast corner, 1-lane layout of commit 55821f8), so the external flops are taken to sit at the start of that tree. Port delays referenced to the edge at `clk_i` would charge every input hold path with the whole insertion delay once the tree is built. Until clock tree synthesis `clk` is ideal and gets the same latency, so the port paths see the bare budgets. The later stages propagate `clk`, which replaces its latency with the delay of the tree, and OpenSTA warns there that `clk_ext` cannot be propagated. The latency of `clk_ext` is given as source latency, because the flow writes the constraints again after clock tree synthesis and drops every ideal latency of a propagated clock, which would leave the external flops at the edge at `clk_i` from then on. The budgets are listed in the interface chapter, Port timing.
* Paths from `rst_ni` of the top and of kao_reset_sync are not timed. Its assertion is asynchronous and its release is synchronized in kao_reset_sync, whose flops start the timed reset paths. At every other unit `rst_ni` carries the synchronized reset and is timed.
* Before placement the reset pins of the flops are not timed, because the synchronized reset is one unbuffered net until placement buffers it. `make synth` sets `KAO_DATA_PINS_ONLY` for this, and `make pnr` times the reset pins at every stage.

The clock target is 1,876 ps (533 MHz) at both corners. `make synth` times the unbuffered netlist of the area script of ABC before placement, so a net of high fanout shows as a long single-stage delay, and no wire delay is counted.

### Fan-out check of one module

Before placement no net is buffered, so a net of a hundred loads fails the report by itself. You can check the fan-out of one module without the full flow. `syn/kao_fanout.tcl` reads the synthesis list as the flow does and maps the module with the area script of ABC onto the slow-corner cells into `mapped.json`. `syn/kao_fanout.py` then prints, for every RAM instance and macro control pin (addresses and enables), the largest number of loads on a net that drives the pin, and fails above `--limit`.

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
