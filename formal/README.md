# Formal proofs

The proofs run with SymbiYosys on Yosys with `read_slang`. Every proof has a
harness module (`formal/kao_*_props.sv`) that instantiates one block, drives its
inputs within the rules its neighbours keep, and states the properties as
immediate assertions. The RTL is read with `SYNTHESIS` defined, so the
concurrent assertions of the RTL are not part of the proofs. Each assertion
in a harness names the RTL assertion that checks the same in simulation, or
says that none exists. The assertions grouped under "Strengthen the
induction" are invariants that let k-induction close. They are proved along
with the rest. Those of the window proofs are also concurrent assertions in
kao_window and kao_window_store, except the ones that relate harness counters
to the block. The other harnesses' invariants have no RTL counterpart.

Some proved properties have no concurrent SVA counterpart in the RTL yet, so
Verilator does not check them in simulation. Among them are the arrival order
and read-back of kao_ingress, the head order and read-back of kao_post_fifo,
and address before data and the write progress bound of kao_dma. The release
rule of kao_window is checked in simulation by `ReleaseAfterReturn` in
kao_window_store. The delivery bound of the correlated exchange has no RTL
counterpart.

Run all proofs with `make formal` (`formal/formal.mk`). Every
`formal/kao_*.sby` is run, `FORMAL_JOBS` (by default `JOBS`) at a time, each
with a limit of 900 s (`FORMAL_TIMEOUT`). `FORMAL_PROOFS` selects proofs by
name, for example `FORMAL_PROOFS="dma window"`. The target prints each proof
as it starts and finishes, then a PASS or FAIL line per proof with its mode
and depth, a line `formal: N passed, N failed, N of them known issues` and a
one-line verdict. A proof in BMC mode is reported as bounded only, with its
depth. An undecided proof (induction that does not close, a time-out or a tool
error) counts as failed, and so does a missing tool. A proof whose file is
listed in `dv/known_issues.txt` (its file name, a
space and the reason) and that fails with a counterexample is reported as
KNOWN with its reason and the failed assertion. It counts as failed but does
not fail the target. A listed proof that times out or stops on an error still
fails it. The logs are in `build/formal/<proof>.log`, and the work folders,
with any counterexample trace, in `build/formal/<proof>/`. Both move with
`BUILD_DIR`, but the reduced package below does not.

## Sizes

The ingress and post FIFO proofs use a copy of `kao_pkg` with 2 lanes
(`KAO_LANES`, from which the lane widths follow) and an 8-round detector FIFO
per basis (`FifoRounds = 8`), which `make formal` writes to
`build/formal/small/kao_pkg.sv`. The DMA proofs use the full package, because
kao_dma packs one detector word into two bus beats. The window proofs read the
package with `KAO_LANES` set to 2 and keep the 64-round FIFO, because the
buffer control and the free compare depend on the FIFO depth and not on the
lane count. The correlated exchange proofs do the same, and the FIFO depth
sets how far the windows of one basis can run ahead of the other.

## Proofs

| Proof | Block | Mode | Depth | Engine | Properties |
|---|---|---|---|---|---|
| post_fifo | kao_post_fifo | k-induction | 16 | bitwuzla | No overflow or underflow, the head at stage W - 4 is the message of that layer, data of a watched layer read back unchanged |
| dma | kao_dma | k-induction | 24 | bitwuzla | At most 4 read bursts outstanding, no read or write burst crosses 4 KB, WLAST exactly on the 17th beat, AWLEN 16, no W beat before its AW, and the queue positions, per-block counts and outstanding writes |
| dma_progress | kao_dma | BMC | 60 | abc bmc3 | A filled record's AWVALID follows within 40 cycles (the record ahead may still send its 16 data words, and after an error the writes in flight are answered first) |
| ingress | kao_ingress | k-induction | 12 | yices | Level at most `FifoRounds`, level output matches, words arrive in round order with none lost or repeated, a watched round reads back as written through the check stage with no error, no overflow in stall mode |
| secded_short | kao_secded_enc, kao_secded_dec | k-induction | 1 | yices | At 2, 4, 6, 8, 12, 16 and 32 data bits, for any data: a clean word passes unchanged with no flag, every single error in a data or check bit is corrected and reported as corrected, and every double error is reported as uncorrectable and not as corrected |
| secded_48 | kao_secded_enc, kao_secded_dec | BMC, complete | 56 | yices | The same at 48 data bits |
| secded_64 | kao_secded_enc, kao_secded_dec | BMC, complete | 73 | yices | The same at 64 data bits |
| secded_word | kao_secded_enc, kao_secded_dec | k-induction | 1 | yices | A 72-bit word of a 64-bit and an 8-bit segment, for any data: a clean word passes with no flag, and every single error is corrected and flags its own segment only |
| parity | kao_parity | k-induction | 1 | yices | Words of 8, 23, 46, 64, 184 and 512 bits in 64-bit segments and of 47 and 376 bits in 47-bit segments, for any data: a clean word is not flagged, and every single error in a data or parity bit flags its own segment only |
| corr | kao_sched_corr, kao_relay_corr | k-induction | 24 | yices | No write into a conditioning store that holds a copy its window may still read, the store holds the copy of its own window through phase 2, `xchg_done` only in the delivery wait and at most once per window, a due delivery done within 16 cycles, and the RTL forms `WriteHeldStoreFormal`, `ReqIntoHeldSlotFormal` and `DoneWithReqFormal` |
| corr_read | kao_sched_corr, kao_relay_corr | k-induction | 32 | yices | No copy write into a conditioning store in a cycle in which a phase-2 beat of its context reads it |
| window | kao_window | k-induction | 3 | yices | No load, patch or return into the buffer a context holds between hand-over and release, frees and reads only of arrived rounds, the free compare never at half the round range, no release of a basis while the previous buffer of that basis waits for its return |
| arb_2, arb_4, arb_8 | kao_sched_arb | k-induction | 6, 8, 12 | yices | At 2, 4 and 8 requesters: a one-hot grant within the requests, and a requester that keeps its request is granted within Requesters - 1 grants to others |
| region | kao_post, kao_cnu, kao_msg | k-induction | 20 | bitwuzla | At two blocks with free beats: every bank and message read lies in the region of its beat's context, and every bank and message write in the region of the context issued W and 9 cycles earlier, at exactly its layer's word |
| relay_region | kao_relay | k-induction | 4 | yices | At two blocks: a pass or read of context c reads and writes only c's solution store, and a copy writes only the partner's conditioning store |

## Environment

The post FIFO harness issues layers of 1 to `max_beats` beats in consecutive
cycles, with `max_beats` from 1 to 4 chosen at reset. It pushes the layer's
message at `t_last + 9` and pops it when the last beat reaches stage
`W - 4 = t_last + max_beats + 8`.

The codec harnesses have no state to constrain. The SECDED encoder writes the
word, one or two bits of `{check, data}` are flipped, and the decoder reads it.
The data widths are those of the protected stores at 1, 2, 8 and 64 lanes (the
segment widths 2 to 64), which is why the codec proofs read the full package.
A flip position that is a free input leaves the solver a parity problem that it
does not close at 48 and 64 bits within the time limit, so those two proofs
have one decoder copy per position of the first flip. A step counter moves the
second flip over every code bit and then removes it, so BMC to the listed depth
has checked every pair, every single flip and the clean word for any data. It
is a complete check, although the summary line calls it bounded. A copy per
pair of flips takes too long to elaborate. The two-segment word is checked for
single errors and clean words only, and its segments are the same code as the
proofs above. The 128-bit detector FIFO word and the wider stores are checked
in simulation by the `secded` unit test, with every single flip and random
double flips. The parity harness flips one data or parity bit at a time in the
same way.

The DMA harness keeps AWREADY and WREADY high, returns BVALID within 4 cycles
of the last W beat, and sends RVALID only while a read burst is accepted and
not finished (RLAST is free). An image fetch starts 8-byte aligned and only
when `fetch_busy_o` is low, as the loader does. The ring base is 256-byte
aligned and the ring size is fixed from reset. Records are 8 consecutive
beats. A run starts only while `idle_o` is high.

The ingress harness follows the read through the check stage: the watched
round comes out two cycles after its grant, as written and with no error. Its
invariants include the check bits of the watched word in the RAM, so errors are
not injected in this proof.

The ingress harness sends rounds in order (X then Z, or the readout beat of
the memory basis at a round start) with `running_i` high, `run_i` low and
`nostall_i` low. Reads and frees come only for arrived, unfreed rounds. The
memory basis and geometry are fixed from reset.

The window harness delivers rounds in order per basis with at most
`FifoRounds` unfreed. The last round of a basis is set once and held.
A release comes only for a context that holds a window, reads of the window
syndrome only while it is held, patches only while the patch walk of that
context is idle, and grants only for a request. The geometry and base tables
are fixed from reset.

The correlated exchange harness joins kao_sched_corr and kao_relay_corr as
kao_sched and kao_relay connect them, and it steps both contexts in place of
kao_sched. A context takes windows in index order and runs phase 1 for any
number of cycles, with a token chosen at its end. It then waits for its own
delivery and for its partner's with the exits of `PhaseDeliver` and
`PhasePartner` copied from kao_sched, and a cut can end either wait in any
cycle. Phase 2 is granted an injection pass of 1 to 12 consecutive beats,
which reach kao_relay one cycle after their issue. It can end from two cycles
after the grant, as a cut at the first boundary does. A window in its result
state commits in any cycle, one context at a time. The windows of one basis
run at most 16 ahead of the other (the 64-round FIFO), the last round of a
basis is set once and covers every started window, and a run starts only with
both contexts idle. A context issues beats only while it decodes, and phase-2
beats only in its phase 2.

The harness leaves out kao_sched itself, so its exits are assumed as written
and `DeliverOnce` and `DeliveredOrExcused` of kao_sched are checked only in
simulation. The geometry, the store words, the hard decisions and the best
store pointer are free, so the proofs say nothing about the copy content, the
SECDED checks or the choice between copy and token.

A delivery is due while the sender waits in `PhaseDeliver`, its partner window
exists and has not committed, and the receiving context holds no delivery
that its window still needs. The harness keeps its own record of each
delivery and commit from these rules, and the invariants tie that record to
the slots and commit marks of kao_sched_corr. Further invariants tie the count
of due cycles to the state of the copy in kao_relay_corr (one cycle to decide,
one per column, up to three to drain), which is what lets the delivery bound
close by induction. A window leaves the wait without a delivery only through
the exits of `PhaseDeliver`, so with the bound every window that is not cut
and has a partner delivers exactly one copy or token. The bound is tight, and
15 cycles fail at step 19.

The window invariants tie each buffer's window index to the current window
(window `k` in buffer `k mod 2`, the other buffer at `k + 1`, or at `k - 1`
while it waits to return), keep the next round of each buffer equal to
`4 * window + loaded`, and keep the patch walk, a pending return and a pending
FIFO write away from the offered or decoding window. The free pointer is
bounded on both sides: it is never past the current window's last round, never
more than 68 rounds behind its first, never past a buffer's next round and
never more than 64 rounds behind the last arrival. The last bound is what
keeps `arrived_last - free_round` below half the round range, so the `<` of the
free test and a `<=` in its place give the same result in every reachable
state (assertion `free_compare`).

## Run times

The times below were measured with `make formal FORMAL_PROOFS=<proof> JOBS=1`,
one proof at a time and niced, on commit 34bc027 with the engines of the table
above. The machine has 8 cores and 23 GB. It was loaded by a synthesis, a
layout and the Verilator builds and tests of other work (a load average of
about 6 before the proofs), so the figures are only a guide. A fresh CI
machine can be faster, or slower with 2 cores and several proofs at a time.
The last row was measured after the engine change below.

| Proof | Engine | Wall time (s) |
|---|---|---|
| arb_2, arb_4, arb_8 | smtbmc yices | 1 each |
| corr | smtbmc yices | 5 |
| corr_read | smtbmc yices | 14 |
| dma | smtbmc bitwuzla | 30 |
| ingress | smtbmc yices | 43 |
| parity | smtbmc yices | 26 |
| post_fifo | smtbmc bitwuzla | 9 |
| region | smtbmc bitwuzla | 11 |
| relay_region | smtbmc yices | 3 |
| secded_48 | smtbmc yices | 88 |
| secded_64 | smtbmc yices | 199 |
| secded_short | smtbmc yices | 19 |
| secded_word | smtbmc yices | 13 |
| window | smtbmc yices | 148 |
| dma_progress | smtbmc bitwuzla | 392 |
| dma_progress | abc bmc3 | 183 |

Only dma_progress took more than 300 s. With bitwuzla it also passed in 473 s
on the same machine earlier, and in a rehearsal of the CI run it reached step
59 of 60 before the 900 s limit. The solver time grows with each step, and
the last ten steps take about half of the run.

The other engines were each run once on a copy of `kao_dma_progress.sby` that
differs only in its engine line, with `sby` called directly, one run at a
time and niced, on the same loaded machine. After abc bmc3 had passed in
169 s, each later candidate was stopped at 179 s. The table gives the last
step each had reached and the peak memory of its processes.

| Engine | Result | Wall time (s) | Peak memory (MB) |
|---|---|---|---|
| `smtbmc yices` | Pass | 584 | 201 |
| `abc bmc3` | Pass | 169 | 275 |
| `btor btormc` | Stopped at bound 31 | 179 | 211 |
| `smtbmc boolector` | Stopped at step 31 | 179 | 667 |
| `smtbmc --stbv bitwuzla` | Stopped at step 36 | 179 | 1056 |
| `smtbmc --nounroll bitwuzla` | Stopped at step 46 | 179 | 502 |
| `smtbmc z3` | Stopped at step 14 | 179 | 240 |

SymbiYosys already runs smtbmc with `--unroll` for bitwuzla, so the
present engine is that candidate. At 179 s, bitwuzla had reached step 43 in
its 473 s run and yices step 50. Several engines in one run were not tried,
because abc bmc3 alone was the fastest and a second engine would take a
core from the other proofs.

dma_progress therefore runs with abc bmc3. The harness, its assertions and
assumptions and the depth are unchanged. SymbiYosys gives bmc3 an AIGER model
of the same harness, with the 7 assumptions folded into the 8 assertions as
constraints, and `-F 60` checks frames 0 to 59, the steps that smtbmc checks
at depth 60. With a planted bound of 30 cycles, both engines report the same
first failure (see the table of faults below).

## Cases found

### kao_window: a second release overwrote a pending buffer return

Trace (a bounded release check, now part of the window proof, 15 cycles): run, then window 0 of one basis is
handed over and released with escalation, so its buffer return waits until
the escalation record has been sent. Window 1 of the same basis is handed
over at once and released three cycles later. The second release overwrote
`return_buffer_q` (now in kao_window_store) while `return_pending_q` was set,
so buffer 0 was never returned and the basis stopped.

Fix: kao_window holds the offer of the next window while a return is pending.
The proof passes since.

### kao_dma: a fetch start during a launch counted a burst that was never sent

Trace (dma proof, 5 cycles, without the start rule in the harness):
`fetch_start_i` arrives in the cycle in which a read burst launches. `reads_q`
counted the launch, but the start took priority over the AR update, so
ARVALID was never set for it.

Fix: no burst launches in the cycle of a fetch start. The loader starts a
fetch only from idle, so the top level did not reach this case. The harness
still starts a fetch only while `fetch_busy_o` is low.

### kao_relay_corr: a copy overwrote the store that a cut phase 2 still read

Trace (`corr_read`, 30 cycles): window 0 of Z holds the copy of X and is
granted its phase-2 injection pass of 8 beats in cycle 22. A deadline cut
halts the leg at its first boundary, and the window commits in cycle 25, which
frees its slot. Window 1 of X has waited to copy and raises `xchg_req` in
cycle 26. Its first write into the store of Z comes in cycle 29, in the same
cycle as beat 7 of the pass, whose read is lost, and beat 8 reads the new
copy. The cut phase 2 commits D1, so no decision changes, but `WriteMeetsRead`
fails in simulation.

Fix: kao_sched holds the result of a phase 2 while one of its passes is still
issuing or its last beat is in the beat register, so the slot is freed only
after the last read. The harness ends phase 2 under the same rule, and
`corr_read` is proved by k-induction at depth 32.

### Faults planted to show that the proofs fail

Each fault was applied to a scratch copy of the RTL or the harness, never to
the product.

| Fault | Result |
|---|---|
| kao_sched_corr requests without testing the receiving slot (`!slot_d[...].valid` removed from `req_d`) | `ReqIntoHeldSlotFormal` fails at step 9, and without the RTL forms `store_not_needed` fails at step 27 of a BMC run |
| kao_relay_corr keeps `xchg_done` after a withdrawn request | `deliver_once` and `DoneWithReqFormal` fail at step 5 |
| kao_sched_corr tests `slot_q` in place of `slot_d`, one cycle late | An invariant of the copy progress fails at step 10, and without those invariants `deliver_bound` fails at step 25 of a BMC run |
| kao_sched_corr reports a copy to its context without comparing the window index | `own_copy` fails at step 27 of a BMC run |
| The harness bound set to 15 cycles | `deliver_bound` fails at step 19 |
| kao_dma_props with `AwBound` set to 30 cycles | `address_in_time` fails at step 49, with abc bmc3 and with smtbmc yices |
| kao_dma_props with `AwBound` set to 39 cycles | dma_progress passes with abc bmc3, so the bound of 40 is not shown to be tight within 60 steps |
