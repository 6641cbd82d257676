Decoding algorithm
==================

This chapter defines what the decoder computes, bit for bit. The results depend only on the syndrome stream, the configuration image and the points at which the watermark or the deadline cut a window. Pipeline timing, stalls and the interleaving of the two bases never change a result. A reference model written from this chapter alone must predict every frame update, status beat and escalation record, given the cut points reported in the status beats.

Notation
--------

Each basis (X and Z) has its own code description in the image. A basis has ``Z = l * m`` lanes (1 to 64), 2 block rows and 12 block columns per round. Lane ``c`` is written ``c = c1 * m + c2`` with ``0 <= c1 < l`` and ``0 <= c2 < m``. Lanes at or above Z do not exist, and every value held for them is zero.

A base entry ``(o, j, a, b)`` in block row ``i`` connects the detectors of row ``i`` in round ``r`` to the faults of block column ``j`` in round ``r - o``, where the offset ``o`` is 0 or 1. Detector ``c`` of the row is connected to fault lane ``pi(c)``:

.. code-block:: text

   pi(c) = ((c1 + a) mod l) * m + ((c2 + b) mod m)

The image stores ``a`` and ``b``. Internally the x shift is used in lanes, ``a * m``.

``sat(x, n)`` clips ``x`` to ``[-n, n]``. ``floor`` rounds toward minus infinity.

Detectors
---------

Each syndrome round ``n`` brings one 128-bit measurement word per basis. Bit ``i * 64 + c`` belongs to block row ``i`` and lane ``c``. The detectors of round ``n`` are the measurement XOR the measurement of round ``n - 1`` of the same basis. Bits of lanes at or above Z and of rows with zero beats are forced to zero.

The first round after RUN is round 0 of the experiment, whatever the round counter wraps to later. In the memory basis the detectors of round 0 are the raw measurements, and rows whose bit in the first-round row mask is clear are forced to zero. In the other basis round 0 has no detectors. Its word is only kept as the previous measurement, and its layers are never decoded.

The readout round carries one word, in the memory basis only, holding the stabilizer parities computed from the data readout. It is an ordinary round of the memory basis for detector formation, except that the final-round column mask removes the columns that do not exist in it. The readout round sets the last round ``L`` of both bases: ``L`` is the readout round for the memory basis and the round before it for the other basis. CTRL.STOP without a readout round sets ``L`` of each basis to its last round whose word of that basis was received, so STOP between the X and Z beats of a round leaves X one round longer than Z. A basis that received no round has no windows.

The control system should also set the last-round flag on both beats of the last syndrome round. The other basis then takes that round as its ``L`` when its beat arrives, instead of waiting for the readout beat. The flag does not set ``L`` of the memory basis, whose last round is still the readout round, or the last round received when STOP comes first. A stream that never sets the flag is decoded exactly as described above. Only the time at which ``L`` becomes known, and so the deadlines, depend on the flag.

Windows
-------

Windows ``k = 0`` to ``floor(L / 4)`` exist. Window ``k`` holds rounds ``4k`` to ``min(4k + 7, L)`` and commits rounds ``4k`` to ``min(4k + 3, L)``. Inside a window, rounds are numbered ``q = 0`` to 7 from its first round, and a window column ``(q, j)`` is block column ``j`` of window round ``q``.

An entry of the layer of window round ``r`` is masked, and takes no part in decoding, when any of these hold:

* ``r - o < 0`` (the fault lies before the window or before round 0),
* the fault round ``r - o`` is the readout round of the memory basis and bit ``j`` of the final-round column mask is clear.

The final-round column mask applies to the readout round only, because that is the one round whose last position is known when it arrives. The last round of the other basis, and a last round set by STOP, keep every column. A window column exists when its round is held by the window and it is not removed by the final-round column mask.

A window holding 8 rounds starts once its eighth round is loaded. A window holding fewer rounds starts only once ``L`` is known. Columns that do not exist hold posterior 0, so their hard decision is 0, and they add nothing to weights or observables.

Boundary patch
--------------

When window ``k`` commits, its committed hard decision of window round 3 (round ``4k + 3``) is XORed into the detectors of round ``4k + 4`` held for window ``k + 1``, through the offset-1 entries. For every block row ``i``, every lane ``c < Z`` and every offset-1 entry ``(1, j, a, b)`` of row ``i``:

.. code-block:: text

   syndrome(k+1, q=0, i, c) ^= hard(k, q=3, j, pi(c))

The patch is applied before window ``k + 1`` starts, and only when window ``k + 1`` exists. A window without a solution also forwards its residual into the same round (see Residual forward).

Layers and order
----------------

A layer is one block row of one window round. The layers of a window are walked with the block row outer and the round inner, rounds in the order 0, 2, 4, 6, 1, 3, 5, 7. A layer is skipped when its round is not held by the window, when its row has zero beats, or when it is a round-0 layer that has no detectors (round 0 of the other basis, or a row cleared in the first-round row mask). The order of the layers that remain is the iteration order. The walk is the same in every iteration of every leg.

Each row of the base table lists up to 4 beats of up to 8 entries. The edges of a layer are numbered ``e = beat * 8 + s``, where ``s`` is the slot of the entry in the beat. The slot is the posterior bank that holds the entry's column in that layer:

.. code-block:: text

   s = (bank_j + r - o) mod 8

where ``bank_j`` is the bank of column ``j`` from the image. The image checker guarantees that the valid entries of a beat have distinct slots in every round.

Messages and posteriors
-----------------------

Priors ``Lambda(j, c)`` are unsigned 6-bit values, one per block column and lane, the same in every round. Posteriors ``P(q, j, c)`` are signed 8-bit values and saturate at plus or minus 127. Check messages ``R(i, q, c, e)`` are 6-bit sign and magnitude, one per edge, with magnitude 0 to 31. The hard decision of a column lane is 1 when ``P < 0``.

Each layer keeps one compressed message per detector: ``min1``, ``min2`` (already scaled), the edge index of ``min1``, and one sign per edge. The message of edge ``e`` is:

.. code-block:: text

   mag(e) = min2 if e == index else min1
   R(e)   = -mag(e) if sign(e) else +mag(e)

Processing a layer
------------------

For each lane ``c < Z`` of the layer, with ``E`` the set of unmasked edges and ``s_c`` the (patched) detector bit:

1. For every edge ``e`` in ``E`` with column ``(r - o, j)``, take ``v = pi_e(c)`` and ``P_old(e) = P(r - o, j, v)``, the posterior before the layer. In the first iteration of a leg ``R_old(e) = 0``, otherwise ``R_old(e)`` is the stored message of the layer.
2. ``Q(e) = sat(P_old(e) - R_old(e), 127)``. The magnitude used for the minimum is ``|Q(e)|`` clipped to 31, and the sign bit is ``Q(e) < 0``.
3. ``min1`` is the smallest clipped magnitude over ``E`` and ``index`` its edge. When several edges share the smallest value, the lowest edge number wins. ``min2`` is the smallest magnitude over ``E`` without ``index``. Both start at 31, so a detector with one unmasked edge has ``min2 = 31``, and a detector with none has ``min1 = min2 = 31`` and index 0.
4. Scaling is applied to ``min1`` and ``min2``. Offset mode: ``max(x - beta, 0)`` with ``beta`` from 0 to 7. Normalized mode: ``floor(x * k / 16)`` with ``k`` from 8 to 16.
5. The new sign of edge ``e`` is ``s_c`` XOR the XOR of the sign bits of all other edges in ``E``. Signs of masked edges are stored as 0.
6. ``DeltaR(e) = R_new(e) - R_old(e)``.

The posterior write-back then sets, for every column ``(q, j)`` touched by the layer and every lane ``v``:

.. code-block:: text

   P_new(q, j, v) = sat(P_old(q, j, v) + sum of DeltaR(e) over the edges e of the layer
                                         with column (q, j) and pi_e(c) = v, 127)

The sum is exact before the one saturation. A block column that occurs several times in a layer (the weight-3 circulants of bivariate-bicycle codes) is read once as ``P_old`` by every occurrence and is written once with the sum of all its occurrences. Lanes of a column that no edge touches keep their value.

The new compressed message replaces the stored one for the layer.

Read-time parity and convergence
--------------------------------

When a layer is read, its parity is checked on the hard decisions of ``P_old``. For each lane ``c < Z`` the parity is ``s_c`` XOR the hard decisions of ``P_old(e)`` over ``E``. The layer holds when every parity is 0. Note that a lane with no unmasked edge holds only when ``s_c`` is 0.

A write-back flips a lane when the hard decision of ``P_new`` differs from that of ``P_old``.

An iteration has converged when every layer of the iteration held and no write-back of the iteration flipped a lane. The hard decision at that point satisfies every detector of the window. Once an iteration has converged, no further posterior of the window changes until its next injection pass, and the count of iterations of the leg is the number of that iteration.

Legs and injection
------------------

A window runs up to ``leg_limit`` legs, numbered from 0. Every leg starts with an injection pass that sets every existing column of the window:

* Leg 0: ``P = Lambda``.
* Leg ``n > 0``: ``P = sat(Lambda + floor(gamma * (M - Lambda) / 8), 127)``, where ``M`` is the posterior at the end of leg ``n - 1`` and ``gamma`` is the column lane's signed 4-bit strength (-8 to 7) from strength set ``(n - 1) mod 4``.

Columns that do not exist are set to 0. The first iteration of every leg treats every message as zero. Leg ``n`` runs at most ``leg_cap[n]`` iterations (1 to 63).

A leg ends when an iteration converges, when it has run its cap, or when it is cut.

Solutions and selection
-----------------------

When a leg converges, its hard decision is a solution. Its weight is the sum of ``Lambda(j, c)`` over every existing window column lane whose hard decision is 1. A solution replaces the best solution of the window when it is the first, or when its weight is strictly lower. The earlier solution wins a tie.

The window stops when the number of solutions reaches ``sol_count``, when ``leg_limit`` legs have run, or when it is cut. Otherwise the next leg starts. Note that a leg that ends unconverged also starts the next leg, seeded from its own final posterior.

A window that ends with at least one solution commits its best solution and is flagged converged. A window that ends without one commits its best hard decision (below) and is flagged unconverged. A window flagged STORE_ERR (see Store errors) is flagged unconverged and never converged, whether or not it found a solution.

Best hard decision
------------------

A leg ends in one of three ways. It converges, it completes (it runs ``leg_cap[n]`` iterations without converging), or it is cut (a cut ends it before its cap, also right after its injection pass with zero iterations). A leg whose cap-th iteration is the one at which a cut is taken has completed. The iteration and leg counts of the status beat tell which case applies to every leg of a window.

The score ``U`` of a completed leg is the number of pairs (layer, lane ``c < Z``) of the leg's last iteration whose read-time parity is 1. Only layers of the iteration order count, so ``U`` is 0 to ``16 * Z``.

A window that ends without a solution commits the end-of-leg hard decision of the completed leg with the smallest ``U``. On a tie the earlier leg wins. When no leg has completed, which happens only when leg 0 is cut, the window commits the hard decision of its final posterior. A cut restart leg is therefore never committed. Its decision can be dense and meaningless, for example after a first iteration with negative strengths.

Residual forward
----------------

A window without a solution leaves some detectors of its committed rounds unexplained. If they were dropped, window ``k + 1`` would see a defect in its first round that no low-weight error inside it explains, and the failure would repeat in every later window of the basis. Such a window therefore forwards its residual to the next window as a chain of measurement errors that ends in round ``4k + 4``.

The residual is formed when window ``k`` is flagged unconverged, which includes a window flagged STORE_ERR, and is not the last window of its basis. For every block row ``i`` and lane ``c < Z``:

.. code-block:: text

   F(i, c) = XOR over q in 0..3 with layer (i, q) in the iteration order of
             s(q, i, c) XOR (XOR over the unmasked edges (o, j, a, b) of the layer of hard(q - o, j, pi(c)))

Here ``s`` is the patched detector that window ``k`` decoded and ``hard`` is its committed hard decision. Layers outside the iteration order contribute nothing: round 0 without detectors, rows cleared by the first-round row mask, and rows with zero beats. Lanes at or above Z contribute nothing. Because window ``k`` is not the last one, it holds rounds ``4k`` to ``4k + 3``, and a committed round is never the readout round.

``F`` is XORed into the detectors of round ``4k + 4`` held for window ``k + 1``, together with the boundary patch and before window ``k + 1`` starts:

.. code-block:: text

   syndrome(k+1, q=0, i, c) ^= F(i, c)

The forward completes the committed correction with measurement errors on detectors ``(i, c)`` from the round of each residual up to round ``4k + 3``. These virtual faults carry no observable, are not part of the frame updates and do not appear in the correction beats. Converged windows, skipped windows that are not flagged STORE_ERR, and the last window of a basis forward nothing. Window ``k + 1`` decodes, tests for all-zero and reports in its escalation record its syndrome after the patch and the forward.

Whether a window forwards is decided from its final flags, after STORE_ERR is known. For a flagged window ``hard`` is its committed decision as read, so the forward explains its committed rounds exactly as for any other unconverged window.

Store errors
------------

A window is flagged STORE_ERR when an uncorrectable SECDED error or a parity error is found in a read that feeds it. The reads that feed window ``k`` are:

* the reads of the detector rounds loaded into its buffer,
* the reads of priors, strengths, posteriors, messages and the solution stores made for its decode, from its start to its result,
* its commit read, that is, the committed decision word and the observable-mask word of each of its columns,
* in correlated mode, the reads of its own D1 for the copy to the other basis, the reads of its conditioning store, and the reads of D1 in its phase-2 injection pass.

An uncorrectable error in a read of the copy flags the sending window and turns its copy into a token, so no bit of a word read with an error crosses to the other basis.

An error in any of these flags window ``k``, however late in the commit read it is found. A read that cannot feed window ``k``, such as a read for window ``k + 1`` of the same basis or any read for the other basis, never flags it. Such a read flags the window that it does feed, or none. A read made by an abandoned iteration, which is the iteration issued ahead of the converged verdict that ends a leg, feeds no window and flags none. Its error is counted and logged like an error found while the block is idle. A posterior word that such a read finds failing is read again by the solution pass of the same leg before anything writes it, and that read flags window ``k``. Errors found while the block is loading or idle flag no window. STORE_ERR is decided when the frame record of window ``k`` closes, after the checks of its last column, and the forward and the escalation are decided at its release from those final flags.

A flagged window is flagged unconverged and not converged. It keeps its skipped, cut and final flags, its iteration and leg counts, and it is escalated when the escalation ring is enabled. It commits its decision as read (corrected where the code allows), and its frame updates use the observable masks as read. Both can differ from what an error-free decode gives, so a model cannot predict them. It should adopt the committed bits of a flagged window from its correction beats (which is why detected errors are tested in debug mode), check that the flag was allowed, and check that the forward explains the committed rounds.

A single-bit error is corrected on read and changes no result.

Cuts
----

Cuts are taken only at iteration boundaries, and never before the first iteration of leg 0.

* Watermark. While the fill level of either detector FIFO is above FIFO_WMARK, no restart leg starts, and a running restart leg issues no further iteration. Leg 0 is never cut by the watermark.
* Deadline. When the window's deadline has passed, no further iteration and no further leg start.

A cut leg ends after its last started iteration, which may still converge. The status beat carries the flag of each cut that ended the window, and the window's total iteration and leg counts. Because every leg but the last runs to its natural end, the counts fix the point of the cut exactly.

Both cuts can end a window at the same iteration boundary, when the FIFO fill is above the watermark and the deadline has passed at that boundary. The window then carries both the watermark-cut and the deadline-cut flag, in its status beat and in its escalation header, and it is counted in both CNT_WM_CUTS and CNT_DL_CUTS. The same holds when a leg ends converged before the window's natural end and both cuts keep the next leg from starting. A model that is given the cut points checks each flag that is set as a cut allowed at that point.

The deadline of a window is a cycle count from a reference time:

.. code-block:: text

   budget   = max(0, DEADLINE - 160 * (k - 1))
   deadline = reference + max(0, budget - n * (DEADLINE / 4 + 128 + R))

The 128 cycles for each later window are the allowance for the boundary patch and the residual forward of the window before it, so that the last window of a basis still has its share of the budget after a hard window ahead of it. ``R`` covers the longest wait of the decoding window at commit for the frame record of the window ahead, the previous window of its basis, with a consumer that holds TREADY high (see Frame records in the microarchitecture chapter). That wait delays the start of every later window. ``R`` is therefore 203 cycles when the window ahead ended in debug mode (its DEBUG sample, see Frame stream in the interface chapter) and 0 when it ended in the operating mode or when the decoding window is the first of its basis after RUN. The present value of CTRL.DEBUG does not enter the deadline, so a write to it never moves the deadline of a window that is decoding. The reference is the arrival of the window's last round, or, for a window whose last round is ``L``, the later of that arrival and the cycle in which ``L`` became known. A window that commits before ``L`` is known keeps the arrival as its reference. The commit at which CNT_MAX_LATENCY and the 4,264-cycle limit end is the release of the window, 15 cycles after its result is accepted, which precedes the window's first frame beat by 3 cycles when no record is ahead. ``n`` is 0 while ``L`` is unknown. Once ``L`` is known, ``n`` is the number of later windows of the same basis, at most 2. The deadline is recomputed when ``L`` becomes known, also for a window that is already decoding, so the last windows of an experiment share the time left instead of the last one starting with its deadline already passed.

``k`` is the number of blocks RUNNING or DRAINING in each cycle, at least 1, so a window's deadline moves as blocks start and stop (see Time-sliced code blocks in the microarchitecture chapter). With one block running the budget is DEADLINE and the rule is that of a single block.

At the reset value of DEADLINE the share of a later window is 983 cycles, or 1,186 cycles with ``R``. A window with one later window then has 2,437 cycles (2,234 after a debug window), and a window with two later windows has 1,454 cycles (1,048 after a debug window).

Correlated mode keeps these shares. A window that waits for the other basis checks its deadline in every cycle of the wait and ends there at once, and phase 2 is cut at an iteration boundary as a restart leg is. The time from a window's deadline to its commit is therefore no longer than with the mode clear, and every window still commits within 4,264 cycles of its last round.

Under sharing, each further running block lengthens what follows a deadline. The worst case has every context of every block busy on the full-size image, no window converging and every block committing at once. Each further block adds two busy contexts, so the iteration in progress at the deadline takes up to 96 more cycles (a context starts an iteration every 48 cycles per busy context), the final pass waits behind at most one unit of each added context (2 x 18 = 36 cycles), and the commit read behind at most two more reads of 12 cycles (24 cycles). That is 156 cycles, within the 160 that each further running block takes from the budget, so every window of every block still commits within 4,264 cycles of its last round, and DEADLINE keeps its reset value of 3,420. With four blocks on the full-size image a window starts an iteration every 384 cycles instead of 96 and gets about a quarter of the iterations of a single block, about 5 against 20 in the 2,132-cycle share. The codes of the targets have iterations of 8 to 16 beats and lose far less.

All-zero windows
----------------

A window whose syndrome, after the patch and the forward, is zero in every round it holds is not decoded. It commits the zero hard decision with zero iterations and zero legs and is flagged skipped only (neither converged nor unconverged). In correlated mode it still delivers a token, and a cut that ends its wait to deliver it adds that cut's flag (see Waits and cuts).

Correlated mode
---------------

A Y fault on a data qubit flips detectors of both bases, so the X column and the Z column of one data qubit in one round are correlated under depolarizing noise. In correlated mode (image word 1, bit 24) each window is decoded in two phases. Phase 1 is the decoding described in the sections above. Phase 2 is one more leg whose priors are lowered on the columns whose partner the other basis set in its phase 1. With the mode clear, nothing in this section applies, and the decisions, round beats, counters and timing are those of the block without it.

The partner table of basis A pairs block column ``j`` of A with block column ``p(j)`` of the other basis B, or leaves it unpaired. Pairs are mutual. A pair joins lane ``c`` with lane ``c`` and window round ``q`` with window round ``q`` of windows of the same index ``k``. Measurement-error columns are left unpaired by the image builder.

Phase 1 and D1
~~~~~~~~~~~~~~

Phase 1 of window ``k`` runs exactly as a window runs with the mode clear, up to the point where it would commit. Its result is D1, the hard decision that it would commit, together with its flags, its iteration and leg counts and, when it found a solution, the fact that it did. A window skipped as all-zero has D1 = 0. Phase 1 is flagged STORE_ERR when an error is found in a read that feeds it up to the end of phase 1 (see Store errors).

The exchange
~~~~~~~~~~~~

At the end of phase 1, window ``A_k`` offers its D1 to ``B_k``. The copy content is, for every block column ``j`` of B that is paired, every window round ``q`` and every lane ``c``:

.. code-block:: text

   C(q, j, c) = D1_A(q, p(j), c)   when round 4k + q is shared
   C(q, j, c) = 0                  otherwise

A round is shared when both ``A_k`` and ``B_k`` hold it and it is not round 0 of the non-memory basis. Columns of B that are unpaired get 0. ``A_k`` sends a copy of ``C`` when ``C`` is not all zero and its phase 1 was not flagged STORE_ERR. Otherwise it sends a token, which tells ``B_k`` that no phase 2 will follow from A. An uncorrectable error in a read of ``A_k``'s D1 for the copy also turns the copy into a token. A window whose partner window ``B_k`` does not exist sends nothing.

``B_k`` receives the copy as its conditioning word ``cond(q, j, c) = C(q, j, c)``, or all zeros with a token.

Phase 2
~~~~~~~

``A_k`` runs phase 2 when all of these hold:

* ``A_k`` was not skipped as all-zero,
* its phase 1 was not flagged STORE_ERR,
* ``B_k`` exists and delivered a copy to ``A_k`` (not a token),
* its phase 1 did not end with a cut flag,
* neither cut (below) ended ``A_k`` in its waits before phase 2 started.

Phase 2 is one leg with the iteration cap ``corr_cap`` from image word 1. Its injection pass sets every existing column of the window to

.. code-block:: text

   P(q, j, c) = Lambda'(q, j, c) = Lambda1(j, c)   when cond(q, j, c) = 1
                                   Lambda(j, c)    otherwise

and columns that do not exist to 0. Its iterations then run exactly as those of leg 0: the first treats every message as zero, convergence is judged as usual, and the leg ends when an iteration converges, when it has run ``corr_cap`` iterations, or when it is cut.

The weights of phase 2 are taken under ``Lambda'``. ``W1'`` is the sum of ``Lambda'(q, j, c)`` over every existing window column lane where D1 is 1. When phase 2 converges, ``W2`` is the same sum over its hard decision. The window commits the phase-2 decision when phase 2 converged and either phase 1 found no solution or ``W2 < W1'``. Otherwise it commits D1. A phase 2 that does not converge or is cut leaves D1. A window carries the flag of a cut only when the cut kept an iteration or a leg from starting, as with the mode clear. A phase 2 that converges or completes ``corr_cap`` iterations at the boundary where a cut is taken therefore ends without that flag.

Results and flags
~~~~~~~~~~~~~~~~~

The committed decision decides the flags, the forward, the escalation and the frames exactly as with the mode clear. A window that commits a phase-2 decision is flagged converged (unless it is flagged STORE_ERR) and CORRELATED (status beat bit 10, escalation header bit 56). A window that commits D1 keeps the flags of phase 1, with CORRELATED clear, plus the flag of any cut that ended it after phase 1.

The iteration and leg counts of the status beat include phase 2. A phase 2 that starts counts as one leg, also when a cut ends it right after its injection pass. CNT_CORR_LEGS counts phase-2 legs started, and CNT_CORR_WINS counts windows with CORRELATED set.

The phase-2 leg is never a candidate of the best hard decision (see Best hard decision), and it never starts a restart leg.

Waits and cuts
~~~~~~~~~~~~~~

After phase 1 a window first delivers its copy or token, then waits for the copy or token of ``B_k``, then runs phase 2 or not, and then commits. It waits for ``B_k`` only when it could run phase 2, that is, when it was not skipped as all-zero, its phase 1 was not flagged STORE_ERR and did not end with a cut flag, and ``B_k`` exists. The wait for ``B_k`` also ends when ``B_k`` commits without having delivered a copy.

In every cycle of both waits, the deadline and the watermark are checked. When the deadline has passed, the window ends with D1 and the deadline-cut flag. When the fill of either detector FIFO is above FIFO_WMARK, the window ends with D1 and the watermark-cut flag. When both hold in the same cycle, it carries both flags. A window that ends this way before its copy or token was delivered sends nothing, and its partner runs no phase 2. Inside phase 2 both cuts act at iteration boundaries as they act on a restart leg.

A window that does not wait is not cut after phase 1. That is a window whose partner window does not exist, a window that sends a token because it was skipped or flagged once its token is delivered, and a window whose phase 1 ended with a cut flag once its copy or token is delivered. Such a window commits D1 with the flags and counts of phase 1. When the partner window has committed before a window's delivery, the window delivers nothing and, if it waits for ``B_k``, goes on to wait for the partner's copy or token, which may already be in.

The cut points depend on timing, so a model takes them from the status beats. A phase 2 that ran shows as one leg more than phase 1 produced, with the iterations beyond phase 1's. A window that ran no phase 2 although a copy of ``B_k`` was sent carries a cut flag, or ``B_k`` carries one that ended it before it delivered.

Commit
------

A window commits its rounds ``q = 0`` to ``min(3, L - 4k)``. For each committed round the frame update is the XOR of the 16-bit observable masks ``obs(j, c)`` over every column lane ``(q, j, c)`` whose committed hard decision is 1. In debug mode the committed fault bits follow each round (see the interface chapter).

An unconverged window, flagged STORE_ERR or not, is offered to the escalation ring with the syndrome it decoded (after the patch and the forward) for all 8 window rounds, with rounds beyond ``L`` as zero.
