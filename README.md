# kaolin-bpd

kaolin-bpd is a streaming sliding-window belief-propagation decoder for quantum LDPC memories, written in SystemVerilog. It decodes the X and Z detector streams of one code block in real time over 8-round windows that commit 4 rounds at a time. One layered min-sum engine of 64 check lanes by 8 edges per cycle serves both bases at 533 MHz, with restart legs, best-solution selection and Pauli-frame updates out.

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
           | FIFOs       |          | buffers    |        |       ^ verdicts    +-------------+---------------+
           +-------------+          +------------+        |       |                           | hard decisions
                                                          |  +----+-----+                +----v------+
 frame AXIS <---------------------------------------------+--| kao_commit|<---------------| kao_relay |
 32 bit                                                       +----------+   committed    +-----------+
```

## Features

- Up to 128 detectors, 768 fault columns and 3,072 edges per basis per round, Z = l * m up to 64 with permutations x^a y^b on the l x m grid
- 8-round windows committing 4 rounds, ping-pong window buffers per basis, boundary syndrome patch, short final windows and flush on STOP
- Layered offset or normalized min-sum with 6-bit messages and 8-bit saturating posteriors, repeated block columns per layer, X and Z layers interleaved in one pipeline
- Restart legs seeded from the previous marginals with loaded memory strengths, lowest-weight solution selection
- Watermark and deadline cuts, all-zero window skip, engine clock gating, compressed messages, operand isolation of idle lanes
- Frame updates per committed round on a 32-bit AXI4-Stream, with a full-correction debug mode
- APB4 registers, interrupts and per-experiment counters, configuration images fetched over AXI4 and checked (sizes, degrees, banks, placement, CRC-32) before use
- Escalation of unconverged windows to a host ring

## Documents

- `doc/interface.rst`: ports, registers, image format, streams, escalation records, firmware sequence, errors and reset
- `doc/decoding.rst`: the decoding algorithm, bit-exact
- `doc/microarchitecture.rst`: units, pipeline, hazards, stores and the SRAM access budget
- `doc/design_review.rst`: design review findings and the tests that cover them
- `doc/verification.rst`: testbench, test plan, cover points and known issues
- `sw/kao_regs.h`: register header for firmware

## Build and test

You need Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with Yices, Bitwuzla and Boolector, ccache, Python 3 with NumPy, and GNU make.

| Command | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis file lists |
| `make elab` | Yosys elaboration of the whole design, failing on unintended latches, combinational loops, undriven or multiply driven nets |
| `make test` | Unit and top-level tests with assertions on, fixed seeds |
| `make test-unit` | The unit tests alone |
| `make coverage` | Every top-level test on a build with line, branch and cover-point counters, checked against 90 % of the RTL's lines and branches and every cover point of the test plan |
| `make formal` | The SymbiYosys proofs `formal/kao_*.sby`, each with its mode and depth |
| `make mutants` | Applies each row of `dv/mutants/table.tsv` to a copy of the tree and runs its test, failing on a mutant that survives without a waiver |
| `make ci` | lint, elab, the unit tests, coverage (which gives every top-level test its verdict), formal and mutants |

`BUILD_DIR=` moves the outputs, `JOBS=` sets the parallel jobs (all cores by default), and `TOPS=` lints or elaborates chosen modules. The CI entry point is `bash .ci/run`, which installs what is missing and runs `make ci`.

## Measured results

These come from short runs in `make test`. The customer's target measurements over 20,000 rounds have not been run yet (see the known issues in `doc/verification.rst`).

| Figure | Measured | Target | Test |
| --- | --- | --- | --- |
| Engine-active cycles per iteration over both windows, passes included | 109.4 | 96 | `make test` (`full_size`) |
| RAM accesses per round at p = 0.1 %, 300 rounds | 484 | below 2,000 | `make test` (`long_run`) |
| Engine-active fraction at p = 0.1 %, 300 rounds | 12.7 % | at most 25 % | `make test` (`long_run`) |
| Largest commit latency of the last windows | 3,678 cycles | at most 4,264 | `make test` (`last_windows_deadline`) |

Timing at 533 MHz in ASAP7 is not met yet: the first full-block synthesis gave a worst setup slack of -88.2 ns at the slow corner, from paths whose fixes are listed in `doc/verification.rst`. kao_ingress and kao_conv route clean at both corners (`make pnr`).
