#!/usr/bin/env python3
"""Regenerate the committed test cases under dv/tests/cases."""

import argparse
import os
import random
import sys

import numpy as np

import kao_decode
import kao_dem
import kao_image
import kao_stim

HERE = os.path.dirname(os.path.abspath(__file__))
CASES_DIR = os.path.normpath(os.path.join(HERE, "..", "tests", "cases"))

DEFAULT_PARAMS = dict(leg_limit=3, sol_count=2, scale_mode=0, scale_param=1,
                      caps=[12, 8, 8, 8, 6, 6, 6, 6])

# Last word of row 1 beat 3 of the Z section
LATE_TABLE_WORD = kao_image.table_word_index(kao_image.SECTION_BASE[1], 1, 3, 7)

# Every leg may run the largest cap and the window stops at its first solution
HARD_PARAMS = dict(leg_limit=8, sol_count=1, caps=[63] * 8)

# A window that needs this many iterations of 96 cycles overruns the DEADLINE reset value of
# 3,420 cycles, so the deadline ends it
DEADLINE_ITERATIONS = 36


def css_case(code, memory_basis, p, rounds, seed, readout=True, garbage=False, round_p=None,
             prior_p=None, check=None, notes=(), faults=(), correlated=False, expect=(),
             basis_p=(), quiet=(), **params):
    merged = dict(DEFAULT_PARAMS, **params)
    return dict(kind="css", code=code, memory_basis=memory_basis, p=p, rounds=rounds, seed=seed,
                readout=readout, garbage=garbage, params=merged, round_p=round_p or {},
                prior_p=prior_p, check=check, notes=list(notes), faults=list(faults),
                correlated=correlated, expect=list(expect), basis_p=list(basis_p),
                quiet=list(quiet))


def phase2_kind(decoder, results, basis, result):
    """How window k of a basis ended correlated mode, as one word."""
    phase2 = result.get("phase2")
    if phase2 is not None:
        if not phase2["converged"]:
            return "cap" if phase2["iterations"] == decoder.corr_cap else "unconverged"
        if not phase2["committed"]:
            return "kept"
        return "lower" if phase2["after_solution"] else "after_failure_commit"
    reason = result["no_phase2"]
    if reason == "skipped" or reason == "no partner window":
        return reason.replace(" ", "_")

    # Tell a partner D1 without any set paired column from one set only outside shared rounds
    partner = results[1 - basis][result["k"]]
    if partner["skipped"]:
        return "partner_skipped"
    model = decoder.bases[1 - basis]
    paired = [j for j, other in enumerate(model.partner) if other is not None]
    return "unshared_only" if partner["d1"][:, paired].any() else "no_paired_bit"


def build_cases():
    cases = {}
    cases["bb72_x"] = css_case("bb72", 0, 0.003, 40, 101)
    cases["bb72_z"] = css_case("bb72", 1, 0.003, 40, 102, garbage=True, leg_limit=4, sol_count=1,
                               scale_mode=1, scale_param=12, caps=[10, 6, 6, 6, 0, 0, 0, 0])
    cases["bb108"] = css_case("bb108", 0, 0.003, 24, 103, leg_limit=2, sol_count=2,
                              scale_mode=1, scale_param=13, caps=[15, 10, 0, 0, 0, 0, 0, 0])
    cases["hgp"] = css_case("hgp", 1, 0.003, 20, 110, scale_param=0)
    # Window 0 of Z fails here, and its commit spoils the patch of every later window
    cases["hgp_cascade"] = css_case("hgp", 1, 0.003, 20, 104, scale_param=0)
    cases["full_size"] = dict(kind="full_size", memory_basis=0, p=0.001, rounds=24, seed=105,
                              readout=True, garbage=False,
                              params=dict(DEFAULT_PARAMS, leg_limit=8, sol_count=3,
                                          caps=[8, 4, 4, 4, 4, 4, 4, 4]))
    cases["mixed_beats"] = dict(kind="mixed", memory_basis=0, p=0.01, rounds=20, seed=106,
                                readout=True, garbage=True,
                                params=dict(DEFAULT_PARAMS, scale_mode=1, scale_param=16))
    cases["mixed_beats_z"] = dict(
        kind="mixed", swap=True, memory_basis=1, p=0.01, rounds=16, seed=953, readout=True,
        garbage=True, check="better_solution",
        params=dict(DEFAULT_PARAMS, leg_limit=6, sol_count=4, scale_mode=1, scale_param=16,
                    caps=[12, 10, 10, 10, 10, 10, 0, 0]),
        notes=["The bases of mixed_beats swapped: X has one row of 1 beat, Z rows of 4 and 2",
               "beats. A later leg finds a solution of strictly lower weight than the first in",
               "the windows listed by better_x and better_z (seed found by a search with the",
               "bit-exact model)."])
    for total in range(1, 14):
        cases[f"short_{total}"] = css_case("bb72", 0, 0.01, total - 1, 200 + total)
        cases[f"short_z_{total}"] = css_case("bb72", 1, 0.01, total - 1, 220 + total)
    cases["all_zero"] = css_case("bb72", 0, 0.0, 12, 107)
    cases["lanes8"] = dict(kind="lanes8", shapes=[(4, 2), (2, 4)], memory_basis=1, p=0.003,
                           rounds=24, seed=130, readout=True, garbage=False,
                           params=dict(DEFAULT_PARAMS),
                           notes=["Both bases have Z at most 8, so the reduced-lane build of",
                                  "the block decodes this case."])
    cases["lanes2"] = dict(kind="lanes2", shapes=[(2, 1), (1, 2)], memory_basis=1, p=0.003,
                           rounds=24, seed=138, readout=True, garbage=False,
                           params=dict(DEFAULT_PARAMS),
                           notes=["Both bases have Z = 2, so the 2-lane build of the block decodes",
                                  "this case. The seed was found by a search with the bit-exact",
                                  "model for a case in which every window converges."])
    cases["lanes1"] = dict(kind="lanes1", shapes=[(1, 1), (1, 1)], memory_basis=1, p=0.003,
                           rounds=24, seed=343, readout=True, garbage=False,
                           params=dict(DEFAULT_PARAMS),
                           notes=["Both bases have Z = 1, so the 1-lane build of the block decodes",
                                  "this case. The seed was found by a search with the bit-exact",
                                  "model for a case in which every window converges within 5",
                                  "iterations and at least two windows of each basis are decoded."])
    cases["lanes1_b2"] = dict(cases["lanes1"], blocks=2, stream_seed=346, check="gate_blocks",
                              notes=["The image of lanes1 with one stream per block for the 2-block",
                                     "1-lane build, stream b under block<b>/ from the seed that",
                                     "kao_stim.py draws from stream_seed and b, and block 0 again",
                                     "in this folder. The stream seed was found by a search with",
                                     "the bit-exact model for streams that meet the rule of lanes1",
                                     "in every block."])
    cases["stop_after_4k3"] = css_case("bb72", 1, 0.01, 12, 108, readout=False)
    for fault in ("magic", "version", "param", "cap", "size", "beats", "column", "shift", "degree",
                  "conflict", "duplicate", "placement", "crc", "reserved_crc",
                  *kao_image.CORRELATED_FAULTS):
        cases[f"bad_{fault}"] = dict(kind="bad", fault=fault, seed=300)
    cases["bad_entries"] = dict(kind="bad_entries", seed=301)

    # Review cases, seeds found by a search with the bit-exact model and checked at every run
    cases["flip_after_converge"] = css_case(
        "bb72", 0, 0.02, 12, 407, scale_param=0, check="flip_after_converge",
        notes=["One more layered iteration after the converged iteration of the window named",
               "by flip_basis and flip_window would flip a hard decision, so the decoder must",
               "drop the writes of the iteration after convergence."])
    cases["fifo_last_window"] = css_case(
        "bb72", 0, 0.003, 11, 504, round_p={r: 0.05 for r in range(4)}, check="fifo_last_window",
        notes=["Readout round 11. Rounds 0 to 3 carry dense faults, so window 0 of the memory",
               "basis runs long and its buffer, which window 2 reuses, is still owned when",
               "round 11 arrives. Rounds 8 to 11 must stay in the FIFO until window 2 loads",
               "them. The test should pace the rounds so that window 0 is still decoding",
               "when round 11 arrives."],
        **HARD_PARAMS)
    cases["stop_flush_deadline"] = css_case(
        "bb72", 0, 0.01, 10, 702, readout=False, check="stop_flush_deadline",
        notes=["Rounds 0 to 9 and no readout round. Windows 1 and 2 of both bases have nonzero",
               "syndromes and are released by a late STOP, so their deadlines must count from",
               "the cycle in which STOP sets the last round."])
    cases["last_windows_deadline"] = css_case(
        "bb72", 0, 0.003, 15, 602, round_p={r: 0.03 for r in range(9, 16)},
        check="last_windows_deadline",
        notes=["Readout round 15 = 4K + 3 with K = 3. Dense faults in rounds 9 to 15 make",
               "windows 2 and 3 of the memory basis hard, and both share the last round, so",
               "window 2 must leave window 3 a quarter of DEADLINE."],
        **HARD_PARAMS)
    cases["min1_eq_min2"] = css_case(
        "bb72", 1, 0.01, 16, 120, scale_mode=1, scale_param=16, check="min1_eq_min2",
        notes=["Every fault column of a check has the same prior, so the first iteration of",
               "leg 0 sees min1 equal to min2 in every lane, and later iterations keep",
               "producing ties below 31. Counts are from the bit-exact model."])
    cases["saturated"] = css_case(
        "bb72", 0, 0.004, 8, 121, prior_p=2e-7, check="saturated", leg_limit=4, sol_count=2,
        caps=[40, 20, 20, 20, 0, 0, 0, 0],
        notes=["Priors of 2e-7 (near the top of the prior range) with faults drawn at 0.004.",
               "Weight-3 columns collect three messages on top of the prior, so posteriors",
               "and Q saturate at 127. Counts are from the bit-exact model."])

    # Residual forward and best hard decision, faults placed by hand as (basis, round, column, lane)
    placed = [(0, 0, 2, 5), (0, 0, 0, 5), (0, 2, 0, 19), (0, 2, 0, 2), (0, 7, 0, 27),
              (1, 3, 1, 32), (1, 2, 1, 32), (1, 2, 0, 1), (1, 6, 1, 20)]
    cases["residual_first"] = css_case(
        "bb72", 0, 0.0, 14, 811, garbage=True, prior_p=0.003, faults=placed,
        check="residual_first", leg_limit=2, sol_count=1, caps=[1, 24, 0, 0, 0, 0, 0, 0],
        notes=["Memory basis X. X has a measurement error in round 0 (column 2, lane 5), so",
               "round 0 holds a detector event, and both bases have data errors in rounds 0 to 3",
               "and one in window 1. Leg 0 has a cap of 1, and the test holds DEADLINE at 0",
               "until window 0 of both bases has committed, so window 0 ends after its completed",
               "leg 0 without a solution and forwards its residual. Window 1 then runs with a",
               "large deadline and must converge. The placement was found by a search with the",
               "screen of this generator (kao_decode.py with the patch and the forward added)."])
    placed = [(basis, r, j, c) for basis in (0, 1)
              for r, j, c in ((3, 2, 9), (6, 0, 14), (9, 1, 31))]
    cases["converged_patch"] = css_case(
        "bb72", 1, 0.0, 14, 812, garbage=True, prior_p=0.003, faults=placed,
        check="converged_patch", leg_limit=3, sol_count=1, caps=[12, 8, 8, 0, 0, 0, 0, 0],
        notes=["Memory basis Z. A measurement error in round 3 (column 2, lane 9) is explained",
               "by window 0, so its boundary patch clears the event in round 4 of window 1. The",
               "test sets DEADLINE to 0 once window 0 of both bases has committed, so window 1",
               "ends after one iteration and is escalated with its round-0 syndrome, which must",
               "be the patch XOR its own detectors."])
    cases["last_window_late"] = css_case(
        "bb72", 0, 0.003, 16, 850, round_p={r: 0.03 for r in range(12, 17)},
        check="last_window_late",
        notes=["Readout round 16 = 4K + 4 with K = 3, so the last window of X holds one round.",
               "Dense faults in rounds 12 to 16 make windows 2 and 3 of both bases hard. The",
               "test pauses before the readout beat with the last flag set on round 15. The",
               "seed was found by a search with the screen of this generator."],
        **HARD_PARAMS)
    cases["debug_clear_deadline"] = dict(
        kind="full_size", memory_basis=0, p=0.001, rounds=16, seed=865, readout=True,
        garbage=False, round_p={r: 0.03 for r in range(12, 17)}, check="debug_clear_deadline",
        params=dict(DEFAULT_PARAMS, **HARD_PARAMS),
        notes=["Full size with readout round 16, so the last window of Z holds four rounds and",
               "sends the largest record. Dense faults in rounds 12 to 16 make windows 2 and 3",
               "of both bases hard, and window 1 of both bases must converge so that window 2",
               "starts before the readout beat."])
    cases["wm_negative"] = dict(
        kind="full_size", memory_basis=0, p=0.002, prior_p=0.05, strength=-4, rounds=24,
        seed=814, readout=True, garbage=False,
        params=dict(DEFAULT_PARAMS, leg_limit=4, sol_count=1, caps=[1, 8, 8, 8, 0, 0, 0, 0]),
        notes=["Full size with priors near 12 and every strength of set 0 at -4, so a restart",
               "leg after a marginal posterior injects a dense decision. Leg 0 has a cap of 1,",
               "so every window that is not skipped completes leg 0 without a solution."])

    # Base tables packed into the top positions of every beat, with a 4-beat row 1 in Z
    cases["late_tables"] = dict(
        kind="late", shapes=[(4, 8), (8, 8)], beats=[[2, 2], [2, 4]], fill=[0.6, 1.0],
        memory_basis=1, p=0.001, rounds=20, seed=171, readout=True, garbage=False,
        layout="late", params=dict(DEFAULT_PARAMS),
        notes=["Every beat holds its entries in its top positions, so the last table word is",
               "word 647, the last word of row 1 beat 3 of the Z section."])
    cases["late_geometry"] = dict(
        kind="late", shapes=[(4, 8), (5, 7)], beats=[[2, 2], [1, 4]], fill=[0.6, 0.8],
        memory_basis=0, p=0.001, rounds=20, seed=172, readout=True, garbage=False,
        layout="late", params=dict(DEFAULT_PARAMS),
        notes=["The layout of late_tables with another Z geometry (l = 5, m = 7) and other",
               "tables, loaded after late_tables without a reset."])

    # Correlated mode on Y-correlated noise, seeds found by a search with the bit-exact model
    corr_params = dict(correlated=True, check="correlated", corr_mode=1, corr_cap=10, leg_limit=2,
                       sol_count=1, caps=[8, 6, 0, 0, 0, 0, 0, 0])
    corr_notes = ["A converged phase 2 counts as a solution in the natural lines of both models,",
                  "and the check-node events and flips after convergence include phase 2."]
    cases["corr_bb72"] = css_case(
        "bb72", 0, 0.01, 20, 22, expect=("lower", "kept", "after_failure", "cap"),
        notes=["Phase 2 commits a lower weight than D1 in two windows, and one phase 2 runs",
               "after a phase 1 without a solution."] + corr_notes, **corr_params)
    cases["corr_bb72_quiet"] = css_case(
        "bb72", 0, 0.01, 20, 52, expect=("partner_skipped", "kept", "cap"),
        notes=["Three windows of X are all-zero, and the two of them that have a partner",
               "window send it a token, so it runs no phase 2."] + corr_notes, **corr_params)
    cases["corr_hgp"] = css_case(
        "hgp", 0, 0.01, 20, 8, expect=("after_failure_commit", "kept", "no_paired_bit"),
        notes=["Phase 2 commits in a window whose phase 1 found no solution, and one window",
               "gets a token from a partner whose D1 sets no paired column."] + corr_notes,
        **corr_params)
    cases["corr_hgp_z"] = css_case(
        "hgp", 1, 0.01, 20, 1, expect=("lower", "kept", "after_failure", "cap"),
        notes=["Memory basis Z. Phase 2 commits a lower weight in both bases."] + corr_notes,
        **corr_params)
    cases["corr_bb72_z"] = css_case(
        "bb72", 1, 0.01, 20, 41, expect=("no_paired_bit", "unshared_only", "no_partner_window"),
        notes=["Memory basis Z. Two windows get a token from a partner whose D1 sets no paired",
               "column, one from a partner whose D1 sets paired columns only in rounds that",
               "are not shared, and the last window of Z has no partner window."] + corr_notes,
        **corr_params)

    # Correlated mode under cuts and late stream ends
    # The phase-2 cap counts in the iteration limit of 511, so the legs keep 60 each
    hard_corr = dict(correlated=True, corr_mode=1, corr_cap=10, leg_limit=8, sol_count=1,
                     caps=[60] * 8)
    cases["corr_late"] = css_case(
        "bb72", 0, 0.01, 50, 322, check="corr_late", expect=("kept",),
        basis_p=[(0, 44, 50, 0.04)], quiet=[(1, 44)],
        notes=["Readout round 50. Z has no fault from round 44 on, so its last window is",
               "all-zero and sends a token, while dense X faults in rounds 44 to 50 make the",
               "last two windows of X run past the DEADLINE reset value."], **hard_corr)
    cases["corr_hard_z"] = css_case(
        "bb72", 0, 0.01, 24, 322, check="corr_hard_z", expect=("kept",),
        basis_p=[(1, 8, 11, 0.06)],
        notes=["Dense Z faults in rounds 8 to 11 leave Z windows 1 and 2 without a solution.",
               "Their phase 1 ends after two short legs, and their phase 2 of up to 60",
               "iterations does not converge, while the X windows after them converge early.",
               "Such an X window ends its phase 1 while the Z window ahead of its partner is",
               "still in phase 2, so it waits to deliver its copy."],
        correlated=True, corr_mode=1, corr_cap=60, leg_limit=2, sol_count=1,
        caps=[24, 12, 0, 0, 0, 0, 0, 0])
    cases["corr_full"] = dict(
        kind="full_size", memory_basis=0, p=0.002, rounds=24, seed=323, readout=True,
        garbage=False, correlated=True, pairs=6, check="corr_full", expect=("kept",),
        params=dict(DEFAULT_PARAMS, leg_limit=8, sol_count=3, caps=[8, 4, 4, 4, 4, 4, 4, 4],
                    corr_mode=1, corr_cap=8),
        notes=["Full size with six data columns paired between the bases, so phase 2 runs",
               "in both bases while both contexts decode full layers."])
    cases["corr_round0"] = css_case(
        "bb72", 0, 0.01, 12, 22, faults=[(0, 0, 0, 5), (1, 2, 0, 7)], expect=("unshared_only",),
        notes=["One X fault in round 0 of a paired column and one Z fault in round 2. D1 of X",
               "window 0 sets a paired column only in round 0, which is not shared, so Z",
               "window 0 gets a token."] + corr_notes, **corr_params)

    # One beat in row 0 with one offset-1 entry, so the round-0 layer has every edge masked
    for cap in (2, 6):
        name = "empty_layer_msg" if cap == 2 else f"empty_layer_msg_cap{cap}"
        cases[name] = dict(
            kind="empty_layer", memory_basis=0, p=0.5, prior_p=0.05, rounds=9, seed=227,
            readout=True, garbage=False, check="empty_layer", round0_random=True,
            params=dict(DEFAULT_PARAMS, leg_limit=1, sol_count=1, scale_mode=0, scale_param=1,
                        caps=[cap, 0, 0, 0, 0, 0, 0, 0]),
            notes=["Memory basis X with one beat in row 0 holding the entry (1, 0, 0, 0), no",
                   "beat in row 1 and final-round column mask 1. Z has no beat in either row.",
                   "The round-0 layer of row 0 is in the iteration order with every edge",
                   "masked, and the seven other layers have one column each. Column 0 flips",
                   "at p = 0.5 under priors made for prior_p, so the detectors of rounds 1 to",
                   "9 are random. The detectors of round 0 are drawn at random too, and no",
                   "edge explains them, so window 0 runs its whole cap without a solution."])

    # One beat in row 0 without a valid entry, so every layer of the row has no edge
    cases["empty_row_msg"] = dict(
        kind="empty_row", memory_basis=0, p=0.5, prior_p=0.05, rounds=3, seed=229,
        readout=True, garbage=False, check="empty_row", random_rows=(0,),
        params=dict(DEFAULT_PARAMS, leg_limit=2, sol_count=1, scale_mode=0, scale_param=1,
                    caps=[4, 3, 0, 0, 0, 0, 0, 0]),
        notes=["Memory basis X with one beat in row 0 that holds no valid entry, one beat",
               "in row 1 holding the entry (0, 0, 0, 0), first-round row mask 3 and",
               "final-round column mask 1. Z has no beat in either row. Readout round 3",
               "gives X one window of 4 rounds, whose iteration order is the four layers",
               "of row 0, each without an edge, then the four layers of row 1, each with",
               "one column. Column 0 flips at p = 0.5 under priors made for prior_p, so",
               "the detectors of row 1 are random. The detectors of row 0 are drawn at",
               "random in every round, and no edge explains them, so both legs run their",
               "whole caps without a solution."])
    return cases


def one_entry_image(case, beats, entry_row, entry):
    """Memory basis with one valid entry in the given row and the given beats per row, the
    other basis without beats."""
    rng = random.Random(case["seed"])
    bases = []
    for basis in (0, 1):
        model = kao_dem.BasisModel(8, 8)
        model.banks = [j % kao_dem.SLOTS for j in range(kao_dem.COLS)]
        if basis == case["memory_basis"]:
            model.beats = beats
            model.row_mask = sum(1 << row for row, count in enumerate(beats) if count)
            model.final_mask = 0b1
            model.place(entry_row, 0, entry)
            model.fault_prob[0] = case["p"]
        prior = kao_dem.prior_value(case["prior_p"])
        model.priors[:, :model.z] = prior
        for c in range(model.z):
            model.obs[0, c] = rng.randrange(1 << 16)
        kao_dem.fill_strength(model, rng)
        bases.append(model)
    return kao_dem.ImageModel(case["memory_basis"], bases, **case["params"])


def shape_faults(experiment, case):
    """Add dense flips of one basis in some rounds and clear the faults of a basis from a
    round on, then form the stream again."""
    if not case.get("basis_p") and not case.get("quiet"):
        return
    rng = np.random.default_rng(case["seed"] + 11)
    for basis, first, last, p in case.get("basis_p", ()):
        model = experiment.image.bases[basis]
        for r in range(first, min(last, experiment.last[basis]) + 1):
            for j in range(kao_dem.COLS):
                if model.fault_prob[j] <= 0.0:
                    continue
                if not model.column_exists(j, r, experiment.last[basis]):
                    continue
                experiment.faults[basis][r, j, :model.z] |= (rng.random(model.z) < p).astype(np.uint8)
    for basis, first in case.get("quiet", ()):
        experiment.faults[basis][first:] = 0
    experiment.detectors = [experiment.syndrome(basis) for basis in (0, 1)]
    experiment.raw = [experiment.measurements(basis) for basis in (0, 1)]


def random_round0(experiment, case):
    """Draw the round-0 detectors of the memory basis at random and form the stream again."""
    if not case.get("round0_random"):
        return
    memory = case["memory_basis"]
    model = experiment.image.bases[memory]
    rng = np.random.default_rng(case["seed"] + 13)
    for row in range(kao_dem.ROWS):
        if model.beats[row] and (model.row_mask >> row) & 1:
            experiment.detectors[memory][0, row, :model.z] = rng.integers(0, 2, model.z)
    experiment.raw = [experiment.measurements(basis) for basis in (0, 1)]


def random_rows(experiment, case):
    """Draw the detectors of the listed rows of the memory basis at random in every round and
    form the stream again."""
    if not case.get("random_rows"):
        return
    memory = case["memory_basis"]
    model = experiment.image.bases[memory]
    rng = np.random.default_rng(case["seed"] + 17)
    for row in case["random_rows"]:
        for r in range(experiment.last[memory] + 1):
            experiment.detectors[memory][r, row, :model.z] = rng.integers(0, 2, model.z)
    experiment.raw = [experiment.measurements(basis) for basis in (0, 1)]


def place_faults(experiment, faults):
    """Replace the drawn faults by the listed ones and form the stream again."""
    for basis in (0, 1):
        experiment.faults[basis][:] = 0
    for basis, r, j, c in faults:
        experiment.faults[basis][r, j, c] = 1
    experiment.detectors = [experiment.syndrome(basis) for basis in (0, 1)]
    experiment.raw = [experiment.measurements(basis) for basis in (0, 1)]


def layer_in_order(decoder, basis, k, held, row, q):
    model = decoder.bases[basis]
    if q >= held or model.beats[row] == 0:
        return False
    if 4 * k + q == 0:
        return basis == decoder.memory and bool((model.row_mask >> row) & 1)
    return True


def residual(decoder, basis, k, held, syndrome, hard):
    """F(i, c) of the residual forward, straight from the formula of the decoding chapter."""
    model = decoder.bases[basis]
    forward = np.zeros((2, kao_decode.LANES), dtype=np.int64)
    for row in range(2):
        for q in range(4):
            if not layer_in_order(decoder, basis, k, held, row, q):
                continue
            parity = syndrome[q, row, :model.z].copy()
            for entry in model.entries:
                if entry["row"] != row or q - entry["o"] < 0:
                    continue
                perm = model.permutation(entry["a"], entry["b"])
                parity ^= hard[q - entry["o"], entry["j"], perm]
            forward[row, :model.z] ^= parity
    return forward


def screen_windows(decoder, basis, raw, last, one_iteration):
    """Decode one basis with the boundary patch and the residual forward. Windows in
    one_iteration end after one iteration of leg 0, as a cut there leaves them. Every
    window that runs its legs must end with a solution or after its completed legs, so
    its commit is the same under the best-hard-decision rule."""
    model = decoder.bases[basis]
    dets = decoder.detectors(basis, raw)
    results = []
    previous = None
    for k in range(last // 4 + 1):
        held = min(8, last - 4 * k + 1)
        syndrome = np.zeros((8, 2, kao_decode.LANES), dtype=np.int64)
        syndrome[:held] = dets[4 * k:4 * k + held]
        forward = np.zeros((2, kao_decode.LANES), dtype=np.int64)
        if previous is not None:
            for entry in model.entries:
                if entry["o"] == 1:
                    perm = model.permutation(entry["a"], entry["b"])
                    syndrome[0, entry["row"], :model.z] ^= previous["hard"][3, entry["j"], perm]
            if previous["solutions"] == 0 and not previous["skipped"]:
                forward = residual(decoder, basis, k - 1, previous["held"], previous["syndrome"],
                                   previous["hard"])
                syndrome[0] ^= forward
        saved = (decoder.leg_limit, list(decoder.caps))
        if k in one_iteration:
            decoder.leg_limit = 1
            decoder.caps = [1] + decoder.caps[1:]
        result = decoder.window(basis, k, held, last, syndrome)
        decoder.leg_limit, decoder.caps = saved
        result["forward_in"] = forward
        results.append(result)
        previous = result
    return results


def decode_all(words, experiment):
    """Bit-exact decode of both bases; returns the decoder (with its event counts) and results."""
    decoder = kao_decode.Decoder(words)
    decoder.readout = experiment.readout
    raws = [[tuple(word) for word in experiment.raw[basis]] for basis in (0, 1)]
    return decoder, decoder.decode_pair(raws, experiment.last)


def iteration_summary(results):
    return " ".join(f"{result['iterations']}/{result['legs']}/{result['solutions']}"
                    for result in results)


def review_check(name, case, words, experiment):
    """Prove that a review case exercises what it is for; returns extra case.txt lines."""
    decoder, results = decode_all(words, experiment)
    memory = case["memory_basis"]
    events = decoder.events
    lines = ["// windows_x and windows_z give iterations/legs/solutions of every window",
             "// (phase 2 included in correlated mode)",
             f"windows_x {iteration_summary(results[0])}",
             f"windows_z {iteration_summary(results[1])}"]
    check = case["check"]

    def need(condition, text):
        if not condition:
            raise SystemExit(f"{name}: {text}")

    if check == "flip_after_converge":
        hits = [(basis, result) for basis in (0, 1) for result in results[basis]
                if result["extra_flips"]]
        need(hits, "no window flips a hard decision after convergence")
        basis, result = hits[0]
        leg, iteration, lanes = result["extra_flips"][0]
        lines += [f"flip_basis {basis}", f"flip_window {result['k']}", f"flip_leg {leg}",
                  f"flip_iteration {iteration}", f"flip_lanes {lanes}",
                  f"flip_windows {len(hits)}"]
    elif check == "fifo_last_window":
        need(experiment.last[memory] == 11, "the readout round is not 11")
        first = results[memory][0]
        need(first["iterations"] >= 60, f"window 0 runs only {first['iterations']} iterations")
        lines += [f"hard_window 0", f"hard_iterations {first['iterations']}"]
    elif check == "stop_flush_deadline":
        need(not case["readout"] and experiment.last == [9, 9], "the run does not stop at round 9")
        for basis in (0, 1):
            for k in (1, 2):
                need(not results[basis][k]["skipped"], f"window {k} of basis {basis} is all-zero")
    elif check == "last_windows_deadline":
        last = experiment.last[memory]
        need(last % 4 == 3, f"last round {last} is not 4K + 3")
        windows = results[memory]
        need(len(windows) == last // 4 + 1, "window count")
        for result in windows[-2:]:
            need(result["iterations"] >= 100,
                 f"window {result['k']} runs only {result['iterations']} iterations")
        lines += [f"last_round {last}", f"hard_windows {windows[-2]['k']} {windows[-1]['k']}"]
    elif check in ("correlated", "corr_late", "corr_hard_z", "corr_full"):
        kinds = set()
        for basis, tag in ((0, "x"), (1, "z")):
            words = [phase2_kind(decoder, results, basis, result) for result in results[basis]]
            kinds.update(words)
            if any(result["phase2"] and not result["phase2"]["after_solution"]
                   for result in results[basis]):
                kinds.add("after_failure")
            lines.append(f"phase2_{tag} " + " ".join(f"{k}:{word}" for k, word in enumerate(words)))
            committed = [str(result["k"]) for result in results[basis] if result["correlated"]]
            lines.append(f"correlated_{tag} {','.join(committed) if committed else 'none'}")
        for wanted in case["expect"]:
            need(wanted in kinds, f"no window of kind {wanted}")
        other = 1 - memory
        if check == "corr_late":
            last_other = results[other][-1]
            need(last_other["skipped"], f"the last window of basis {other} is not all-zero")
            for result in results[memory][-2:]:
                need(not result["skipped"] and result["iterations"] >= DEADLINE_ITERATIONS,
                     f"window {result['k']} of basis {memory} runs only "
                     f"{result['iterations']} iterations")
            lines.append(f"hard_windows {results[memory][-2]['k']} {results[memory][-1]['k']}")
        elif check == "corr_hard_z":
            pairs = [k for k, result in enumerate(results[1][:-1])
                     if phase2_kind(decoder, results, 1, result) == "cap"
                     and k + 1 < len(results[0]) and not results[0][k + 1]["skipped"]
                     and results[0][k + 1]["iterations"] <= 20]
            need(pairs, "no Z window whose phase 2 reaches its cap is followed by an early X window")
            lines.append(f"hard_z_windows {','.join(str(k) for k in pairs)}")
        elif check == "corr_full":
            for basis in (0, 1):
                need(any(result["phase2"] for result in results[basis]),
                     f"no phase 2 runs in basis {basis}")
    elif check == "min1_eq_min2":
        need(events["ties"] > 0 and events["ties_below_max"] > 0, "no check-node ties")
    elif check == "saturated":
        need(events["q_saturated"] > 0 and events["post_saturated"] > 0, "no saturation")
    elif check == "better_solution":
        for basis, tag in ((0, "x"), (1, "z")):
            better = [str(result["k"]) for result in results[basis] if result["better"]]
            seen = [str(result["k"]) for result in results[basis] if result["better_seen"]]
            lines.append(f"better_{tag} {','.join(better) if better else 'none'}")
            lines.append(f"better_seen_{tag} {','.join(seen) if seen else 'none'}")
        need(any(result["better_seen"] for basis in (0, 1) for result in results[basis]),
             "no later solution beats the first in a committed round")
    elif check == "residual_first":
        forwarded = 0
        for basis, tag in ((0, "x"), (1, "z")):
            raw = [tuple(word) for word in experiment.raw[basis]]
            screen = screen_windows(decoder, basis, raw, experiment.last[basis], {0})
            need(screen[0]["solutions"] == 0 and not screen[0]["skipped"],
                 f"window 0 of basis {basis} ends with a solution")
            need(screen[1]["solutions"] > 0,
                 f"window 1 of basis {basis} does not converge after the forward")
            bits = int(screen[1]["forward_in"].sum())
            forwarded += bits
            lines.append(f"forward_bits_{tag} {bits}")
            lines.append(f"window1_{tag} {screen[1]['iterations']}/{screen[1]['legs']}")
        need(forwarded > 0, "window 0 leaves no residual in either basis")
    elif check == "converged_patch":
        for basis, tag in ((0, "x"), (1, "z")):
            raw = [tuple(word) for word in experiment.raw[basis]]
            last = experiment.last[basis]
            screen = screen_windows(decoder, basis, raw, last, set(range(1, last // 4 + 1)))
            dets = decoder.detectors(basis, raw)
            need(screen[0]["solutions"] > 0, f"window 0 of basis {basis} does not converge")
            need(not screen[1]["skipped"] and screen[1]["solutions"] == 0,
                 f"window 1 of basis {basis} is skipped or converges in one iteration")
            patch = screen[1]["syndrome"][0] ^ dets[4]
            need(patch.any(), f"window 0 of basis {basis} patches nothing into round 4")
            lines.append(f"patch_bits_{tag} {int(patch.sum())}")
    elif check == "last_window_late":
        last = experiment.last[memory]
        need(last % 4 == 0, f"last round {last} is not 4K + 4")
        lines.append("// screen_x and screen_z add the residual forward, with the best hard "
                     "decision committed by a window without a solution")
        for basis, tag in ((0, "x"), (1, "z")):
            raw = [tuple(word) for word in experiment.raw[basis]]
            screen = screen_windows(decoder, basis, raw, experiment.last[basis], set())
            lines.append(f"screen_{tag} {iteration_summary(screen)}")
            need(screen[-2]["iterations"] >= DEADLINE_ITERATIONS,
                 f"window {screen[-2]['k']} of basis {basis} runs only "
                 f"{screen[-2]['iterations']} iterations")
    elif check == "debug_clear_deadline":
        last = experiment.last[1 - memory]
        need(last % 4 == 3, f"last round {last} of the other basis is not 4K + 3")
        for basis, tag in ((0, "x"), (1, "z")):
            raw = [tuple(word) for word in experiment.raw[basis]]
            screen = screen_windows(decoder, basis, raw, experiment.last[basis], set())
            lines.append(f"screen_{tag} {iteration_summary(screen)}")
            need(screen[1]["solutions"] > 0 and screen[1]["iterations"] <= 20,
                 f"window 1 of basis {basis} does not converge early")
            for result in screen[2:4]:
                need(result["iterations"] >= 100,
                     f"window {result['k']} of basis {basis} runs only "
                     f"{result['iterations']} iterations")
    elif check == "empty_layer":
        other = 1 - memory
        need(all(result["skipped"] for result in results[other]),
             f"a window of basis {other} is decoded")
        first = results[memory][0]
        need(not first["skipped"], f"window 0 of basis {memory} is skipped")
        order = [(row, q, len(edges)) for row, q, edges in first["layers"]]
        need(order[0] == (0, 0, 0), f"the round-0 layer is not first and empty: {order}")
        need(len(order) == 8 and all(count == 1 for _, _, count in order[1:]),
             f"window 0 does not have seven one-edge layers after it: {order}")
        cap = case["params"]["caps"][0]
        need(first["solutions"] == 0 and first["iterations"] == cap,
             f"window 0 ends after {first['iterations']} of {cap} iterations with a solution")
        lines += [f"layers_window0 {len(order)}", "empty_layers_window0 1"]
    elif check == "empty_row":
        other = 1 - memory
        need(all(result["skipped"] for result in results[other]),
             f"a window of basis {other} is decoded")
        need(len(results[memory]) == 1, f"basis {memory} has {len(results[memory])} windows")
        first = results[memory][0]
        need(not first["skipped"] and first["held"] == 4,
             f"window 0 of basis {memory} is skipped or holds {first['held']} rounds")
        model = decoder.bases[memory]
        need(model.beats[0] > 0 and not any(entry["row"] == 0 for entry in model.entries),
             "row 0 has no beat or a valid entry")
        order = [(row, q, len(edges)) for row, q, edges in first["layers"]]
        expect = [(row, q, 0 if row == 0 else 1) for row in (0, 1) for q in (0, 2, 1, 3)]
        need(order == expect, f"window 0 walks {order}, expected {expect}")
        params = case["params"]
        caps = params["caps"][:params["leg_limit"]]
        need(first["solutions"] == 0 and first["legs"] == len(caps)
             and first["iterations"] == sum(caps),
             f"window 0 ends after {first['legs']} legs and {first['iterations']} iterations "
             f"with {first['solutions']} solutions")
        lines += [f"layers_window0 {len(order)}", f"empty_layers_window0 {len(order) // 2}"]
    for key in kao_decode.EVENTS:
        lines.append(f"events_{key} {events[key]}")
    return lines


def restart_density(words, experiment):
    """Share of existing column lanes that the injection of leg 1 sets to 1, per window."""
    decoder = kao_decode.Decoder(words)
    decoder.leg_limit = 2
    decoder.sol_count = 1
    decoder.caps = [1, 0] + decoder.caps[2:]
    shares = []
    for basis in (0, 1):
        model = decoder.bases[basis]
        raw = [tuple(word) for word in experiment.raw[basis]]
        for result in decoder.decode(basis, raw, experiment.last[basis]):
            if result["skipped"] or result["solutions"]:
                continue
            # Read the decision of the leg-1 injection, which the window does not commit
            held = result["held"]
            ones = int(result["leg_hard"][1][:held, :, :model.z].sum())
            shares.append(ones / (held * kao_decode.COLS * model.z))
    return shares


def make_image(case):
    if case["kind"] == "empty_layer":
        return one_entry_image(case, [1, 0], 0, (1, 0, 0, 0))
    if case["kind"] == "empty_row":
        return one_entry_image(case, [1, 1], 1, (0, 0, 0, 0))
    if case["kind"] == "css":
        prior_p = case.get("prior_p") or case["p"]
        image, _ = kao_dem.css_image(case["code"], case["memory_basis"], prior_p, case["seed"],
                                     **case["params"])

        # Draw faults at p under priors made for prior_p
        for model in image.bases:
            model.fault_prob[model.fault_prob > 0.0] = case["p"]
        return image
    if case["kind"] == "full_size":
        prior_p = case.get("prior_p") or case["p"]
        image = kao_dem.full_size_image(case["memory_basis"], prior_p, case["seed"],
                                        **case["params"])
        for model in image.bases:
            model.fault_prob[model.fault_prob > 0.0] = case["p"]
            if "strength" in case:
                model.strength[0, :, :model.z] = case["strength"]

        # Pair the first columns that both bases use, each with the same column
        if case.get("pairs"):
            common = sorted(image.bases[0].used_cols & image.bases[1].used_cols)
            for j in common[:case["pairs"]]:
                for model in image.bases:
                    model.partner[j] = j
        return image
    if case["kind"] == "late":
        rng = random.Random(case["seed"])
        bases = [kao_dem.random_basis(l, m, beats, case["p"], rng, fill=fill)
                 for (l, m), beats, fill in zip(case["shapes"], case["beats"], case["fill"])]
        return kao_dem.ImageModel(case["memory_basis"], bases, **case["params"])
    if "shapes" in case:
        rng = random.Random(case["seed"])
        (l_x, m_x), (l_z, m_z) = case["shapes"]
        bases = [kao_dem.random_basis(l_x, m_x, [2, 2], case["p"], rng),
                 kao_dem.random_basis(l_z, m_z, [2, 1], case["p"], rng)]
        return kao_dem.ImageModel(case["memory_basis"], bases, **case["params"])
    return kao_dem.mixed_image(case["memory_basis"], case["p"], case["seed"],
                               swap=case.get("swap", False), **case["params"])


def write_case(name, case, out_dir):
    path = os.path.join(out_dir, name)
    os.makedirs(path, exist_ok=True)
    header = f"gen_cases.py --case {name}"
    info = [f"// {header}", f"name {name}"]

    # Faulty images
    if case["kind"] in ("bad", "bad_entries"):
        if case["kind"] == "bad":
            good, _ = kao_dem.css_image("bb72", 0, 0.003, case["seed"], **DEFAULT_PARAMS)
            words, expect = kao_image.faulty(kao_image.build(good), case["fault"])
        else:
            words, expect = kao_image.entries_overflow(case["seed"], DEFAULT_PARAMS)
        found = kao_image.check(words)
        if found != expect:
            raise SystemExit(f"{name}: checker found {found}, generator expected {expect}")
        kao_image.write_hex(os.path.join(path, "image.hex"), words, header)
        info += [f"seed {case['seed']}", f"expect_code {expect[0]}", f"expect_index {expect[1]}"]
        with open(os.path.join(path, "case.txt"), "w") as handle:
            handle.write("\n".join(info) + "\n")
        return f"image code {expect[0]} at word {expect[1]}"

    if case.get("blocks"):
        return write_block_case(name, case, path, header, info)

    # Good image and one experiment
    image = make_image(case)
    words = kao_image.build(image, case.get("layout", "given"))
    if case.get("garbage"):
        words = kao_image.add_reserved_noise(words, random.Random(case["seed"] + 7))
    if kao_image.check(words) != (0, 0):
        raise SystemExit(f"{name}: generated image fails the check {kao_image.check(words)}")
    experiment = kao_stim.Experiment(image, case["rounds"], case["readout"], case["seed"] + 1,
                                     garbage=case.get("garbage", False),
                                     round_p=case.get("round_p"),
                                     correlated=case.get("correlated", False))
    if case.get("faults"):
        place_faults(experiment, case["faults"])
    shape_faults(experiment, case)
    random_round0(experiment, case)
    random_rows(experiment, case)
    review = []
    if case.get("check"):
        review = review_check(name, case, words, experiment)
    if "strength" in case:
        shares = restart_density(words, experiment)
        dense = [share for share in shares if share >= 0.25]
        if len(dense) * 4 < len(shares) * 3:
            raise SystemExit(f"{name}: restart injections are not dense ({shares})")
        review.append(f"restart_dense_windows {len(dense)} of {len(shares)}")
        review.append(f"restart_share {min(shares):.3f} to {max(shares):.3f}")
    kao_image.write_hex(os.path.join(path, "image.hex"), words, header)
    experiment.write(os.path.join(path, "rounds.txt"), os.path.join(path, "faults.txt"), header)
    params = case["params"]
    info += [
        f"seed {case['seed']}",
        f"code {case.get('code', case['kind'])}",
        f"p {case['p']}",
        f"memory_basis {case['memory_basis']}",
        f"syndrome_rounds {case['rounds']}",
        f"ending {'readout' if case['readout'] else 'stop'}",
        f"last_round_x {experiment.last[0]}",
        f"last_round_z {experiment.last[1]}",
        f"leg_limit {params['leg_limit']}",
        f"sol_count {params['sol_count']}",
        f"scale_mode {params['scale_mode']}",
        f"scale_param {params['scale_param']}",
        f"prior_scale {kao_dem.PRIOR_SCALE}",
        f"garbage_bits {int(case.get('garbage', False))}",
    ]
    if params.get("corr_mode"):
        info += [f"corr_mode 1", f"corr_cap {params['corr_cap']}", "noise y_correlated"]
    if case.get("prior_p"):
        info.append(f"prior_p {case['prior_p']}")
    if "strength" in case:
        info.append(f"strength_set0 {case['strength']}")
    if case.get("layout", "given") != "given":
        last_word = kao_image.last_table_word(words)
        if last_word != LATE_TABLE_WORD:
            raise SystemExit(f"{name}: last table word {last_word}, expected {LATE_TABLE_WORD}")
        info += [f"layout {case['layout']}", f"last_table_word {last_word}"]
    if case.get("faults"):
        info.append("placed_faults " + ",".join(f"{b}/{r}/{j}/{c}" for b, r, j, c in case["faults"]))
    if case.get("round_p"):
        rounds = sorted(case["round_p"])
        info.append(f"dense_rounds {rounds[0]}-{rounds[-1]}")
        info.append(f"dense_p {case['round_p'][rounds[0]]}")
    info += review
    info += [f"// {line}" for line in case.get("notes", [])]
    with open(os.path.join(path, "case.txt"), "w") as handle:
        handle.write("\n".join(info) + "\n")
    return f"{case['rounds']} syndrome rounds, last rounds {experiment.last}"


def gate_stream_check(name, block, words, experiment):
    """Require that every window converges within 5 iterations and that each basis decodes two."""
    decoder = kao_decode.Decoder(words)
    decoded = [0, 0]
    worst = 0
    for basis in (0, 1):
        raw = [tuple(word) for word in experiment.raw[basis]]
        for result in decoder.decode(basis, raw, experiment.last[basis]):
            if result["skipped"]:
                continue
            if result["solutions"] == 0:
                raise SystemExit(f"{name}: block {block} window {result['k']} of basis {basis} "
                                 "does not converge")
            decoded[basis] += 1
            worst = max(worst, result["iterations"])
    if worst > 5 or min(decoded) < 2:
        raise SystemExit(f"{name}: block {block} decodes {decoded} windows, up to {worst} "
                         "iterations")
    return decoded, worst


def write_block_case(name, case, path, header, info):
    image = make_image(case)
    words = kao_image.build(image, case.get("layout", "given"))
    if kao_image.check(words) != (0, 0):
        raise SystemExit(f"{name}: generated image fails the check {kao_image.check(words)}")
    kao_image.write_hex(os.path.join(path, "image.hex"), words, header)

    # Write one stream per block, each from a seed of its own
    seeds = []
    streams = []
    for block in range(case["blocks"]):
        seed = kao_stim.block_seed(case["stream_seed"], block)
        folder = os.path.join(path, f"block{block}")
        os.makedirs(folder, exist_ok=True)
        block_header = f"{header} (block {block}, seed {seed})"
        experiment = kao_stim.Experiment(image, case["rounds"], case["readout"], seed)
        if case.get("check") == "gate_blocks":
            decoded, worst = gate_stream_check(name, block, words, experiment)
            print(f"case {name}: block {block} decodes {decoded[0]} X and {decoded[1]} Z windows, "
                  f"up to {worst} iterations", flush=True)
        stream = [list(map(tuple, experiment.raw[basis])) for basis in (0, 1)]
        if stream in streams:
            raise SystemExit(f"{name}: block {block} repeats the stream of another block")
        streams.append(stream)
        kao_image.write_hex(os.path.join(folder, "image.hex"), words, block_header)
        experiment.write(os.path.join(folder, "rounds.txt"), os.path.join(folder, "faults.txt"),
                         block_header)
        with open(os.path.join(folder, "seed.txt"), "w") as handle:
            handle.write(f"{seed}\n")
        seeds.append(seed)

        # Repeat block 0 in the case folder, which keeps it an ordinary case for one block
        if block == 0:
            experiment.write(os.path.join(path, "rounds.txt"), os.path.join(path, "faults.txt"),
                             block_header)
            last = experiment.last

    params = case["params"]
    info += [
        f"seed {case['seed']}",
        f"code {case.get('code', case['kind'])}",
        f"p {case['p']}",
        f"memory_basis {case['memory_basis']}",
        f"syndrome_rounds {case['rounds']}",
        f"ending {'readout' if case['readout'] else 'stop'}",
        f"last_round_x {last[0]}",
        f"last_round_z {last[1]}",
        f"blocks {case['blocks']}",
        f"stream_seed {case['stream_seed']}",
        "block_seeds " + ",".join(map(str, seeds)),
        f"leg_limit {params['leg_limit']}",
        f"sol_count {params['sol_count']}",
        f"scale_mode {params['scale_mode']}",
        f"scale_param {params['scale_param']}",
        f"prior_scale {kao_dem.PRIOR_SCALE}",
    ]
    info += [f"// {line}" for line in case.get("notes", [])]
    with open(os.path.join(path, "case.txt"), "w") as handle:
        handle.write("\n".join(info) + "\n")
    return f"{case['blocks']} streams of {case['rounds']} syndrome rounds, seeds {seeds}"


def main():
    parser = argparse.ArgumentParser(description="Regenerate the test cases")
    parser.add_argument("--case", action="append", help="only these cases (repeatable)")
    parser.add_argument("--out", default=CASES_DIR)
    args = parser.parse_args()
    cases = build_cases()
    names = args.case or list(cases)
    for name in names:
        if name not in cases:
            sys.exit(f"unknown case {name}")
        print(f"case {name}: generating", flush=True)
        summary = write_case(name, cases[name], args.out)
        print(f"case {name}: {summary}", flush=True)
    print(f"{len(names)} cases written to {args.out}")


if __name__ == "__main__":
    main()
