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
kao_window_store.

Run all proofs with `make formal` (`formal/formal.mk`). Every
`formal/kao_*.sby` is run, `FORMAL_JOBS` (by default `JOBS`) at a time, each
with a limit of 900 s (`FORMAL_TIMEOUT`). `FORMAL_PROOFS` selects proofs by
name, for example `FORMAL_PROOFS="dma window"`. The target prints each proof
as it starts and finishes, then a PASS or FAIL line per proof with its mode
and depth, a line `formal: N passed, N failed` and a one-line verdict. A proof
in BMC mode is reported as bounded only, with its depth. An undecided proof
(induction that does not close, a time-out or a tool error) counts as failed,
and so does a missing tool. The logs are in `build/formal/<proof>.log`, and
the work folders, with any counterexample trace, in `build/formal/<proof>/`.
Both move with `BUILD_DIR`, but the reduced package below does not.

## Sizes

The ingress and post FIFO proofs use a copy of `kao_pkg` with 2 lanes
(`KAO_LANES`, from which the lane widths follow) and an 8-round detector FIFO
per basis (`FifoRounds = 8`), which `make formal` writes to
`build/formal/small/kao_pkg.sv`. The DMA proofs use the full package, because
kao_dma packs one detector word into two bus beats. The window proofs read the
package with `KAO_LANES` set to 2 and keep the 64-round FIFO, because the
buffer control and the free compare depend on the FIFO depth and not on the
lane count.

## Proofs

| Proof | Block | Mode | Depth | Engine | Properties |
|---|---|---|---|---|---|
| post_fifo | kao_post_fifo | k-induction | 16 | bitwuzla | No overflow or underflow, the head at stage W - 4 is the message of that layer, data of a watched layer read back unchanged |
| dma | kao_dma | k-induction | 24 | bitwuzla | At most 4 read bursts outstanding, no read or write burst crosses 4 KB, WLAST exactly on the 17th beat, AWLEN 16, no W beat before its AW |
| dma_progress | kao_dma | BMC | 60 | bitwuzla | A completed record's AWVALID follows its last beat within 21 cycles |
| ingress | kao_ingress | k-induction | 12 | yices | Level at most `FifoRounds`, level output matches, words arrive in round order with none lost or repeated, a watched round reads back as written through the check stage with no error, no overflow in stall mode |
| secded_short | kao_secded_enc, kao_secded_dec | k-induction | 1 | yices | At 2, 4, 6, 8, 12, 16 and 32 data bits, for any data: a clean word passes unchanged with no flag, every single error in a data or check bit is corrected and reported as corrected, and every double error is reported as uncorrectable and not as corrected |
| secded_48 | kao_secded_enc, kao_secded_dec | BMC, complete | 56 | yices | The same at 48 data bits |
| secded_64 | kao_secded_enc, kao_secded_dec | BMC, complete | 73 | yices | The same at 64 data bits |
| secded_word | kao_secded_enc, kao_secded_dec | k-induction | 1 | yices | A 72-bit word of a 64-bit and an 8-bit segment, for any data: a clean word passes with no flag, and every single error is corrected and flags its own segment only |
| parity | kao_parity | k-induction | 1 | yices | Words of 8, 23, 46, 64, 184 and 512 bits in 64-bit segments and of 47 and 376 bits in 47-bit segments, for any data: a clean word is not flagged, and every single error in a data or parity bit flags its own segment only |
| window | kao_window | k-induction | 3 | yices | No load, patch or return into the buffer a context holds between hand-over and release, frees and reads only of arrived rounds, the free compare never at half the round range, no release of a basis while the previous buffer of that basis waits for its return |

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
