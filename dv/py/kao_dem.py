#!/usr/bin/env python3
"""Phenomenological detector error models on the block structure of the decoder."""

import argparse
import math
import random

import numpy as np

import kao_codes

COLS = 12
ROWS = 2
MAX_BEATS = 4
SLOTS = 8
LANES = 64
STRENGTH_SETS = 4

# One prior unit is a quarter of a nat
PRIOR_SCALE = 4.0
PRIOR_MAX = 63

# Share of the flips of a paired data column that are Y faults, which flip the partner too
Y_SHARE = 0.5


def prior_value(p):
    if p <= 0.0:
        return PRIOR_MAX
    value = round(math.log((1.0 - p) / p) * PRIOR_SCALE)
    return max(0, min(PRIOR_MAX, value))


class BasisModel:
    """Code description of one basis as the image holds it."""

    def __init__(self, l, m):
        self.l = l
        self.m = m
        self.z = l * m
        self.beats = [0, 0]
        self.row_mask = 0
        self.final_mask = (1 << COLS) - 1
        self.banks = [0] * COLS
        # table[i][beat][position] = (o, j, a, b) or None
        self.table = [[[None] * SLOTS for _ in range(MAX_BEATS)] for _ in range(ROWS)]
        self.priors = np.zeros((COLS, LANES), dtype=np.int64)
        self.partner = [None] * COLS
        self.obs = np.zeros((COLS, LANES), dtype=np.int64)
        self.strength = np.zeros((STRENGTH_SETS, COLS, LANES), dtype=np.int64)
        self.fault_prob = np.zeros(COLS)
        self.used_cols = set()

    def pi(self, c, a, b):
        c1, c2 = divmod(c, self.m)
        return ((c1 + a) % self.l) * self.m + (c2 + b) % self.m

    def entries(self, row):
        for beat in range(self.beats[row]):
            for position in range(SLOTS):
                entry = self.table[row][beat][position]
                if entry is not None:
                    yield beat, position, entry

    def slot(self, o, j):
        return (self.banks[j] - o) % SLOTS

    def place(self, row, beat, entry, rng=None):
        """Put an entry at a free position of a beat (positions are free in the image)."""
        free = [p for p in range(SLOTS) if self.table[row][beat][p] is None]
        position = rng.choice(free) if rng is not None else free[0]
        self.table[row][beat][position] = entry
        self.used_cols.add(entry[1])

    def column_exists(self, j, fault_round, last_round):
        return fault_round != last_round or (self.final_mask >> j) & 1


def fill_strength(model, rng):
    """Strength set 0 pulls halfway to the old posterior, the others are seeded draws."""
    model.strength[0, :, :model.z] = 4
    for strength_set in range(1, STRENGTH_SETS):
        for j in range(COLS):
            for c in range(model.z):
                model.strength[strength_set, j, c] = rng.randint(-8, 7)


def css_basis(code, basis, memory_basis, p, rng, shuffle_positions=True):
    """Row 0 holds the checks of the basis. Columns 0 and 1 are the two data blocks, column 2
    the measurement faults."""
    model = BasisModel(code.l, code.m)
    model.beats = [3, 0]
    model.row_mask = 0b01
    model.final_mask = ((1 << COLS) - 1) & ~(1 << 2) if basis == memory_basis else (1 << COLS) - 1

    # Pick banks so the four slots of beat 0 differ
    slots = list(range(SLOTS))
    rng.shuffle(slots)
    measure_bank = slots[0]
    free = [s for s in slots if s not in (measure_bank, (measure_bank - 1) % SLOTS)]
    model.banks = [rng.randrange(SLOTS) for _ in range(COLS)]
    model.banks[0] = free[0]
    model.banks[1] = free[1]
    model.banks[2] = measure_bank

    # Weight-3 circulants go to beats 0, 1 and 2 of one slot
    prng = rng if shuffle_positions else None
    terms = code.basis_terms(basis)
    for column in (0, 1):
        for beat, (a, b) in enumerate(terms[column]):
            model.place(0, beat, (0, column, a, b), prng)
    model.place(0, 0, (0, 2, 0, 0), prng)
    model.place(0, 0, (1, 2, 0, 0), prng)

    # Pair the data blocks with those of the other basis, which order their qubits alike
    model.partner[0] = 0
    model.partner[1] = 1

    # Priors and observables
    model.fault_prob[0:3] = p
    for j in range(3):
        model.priors[j, :model.z] = prior_value(p)
    logicals = code.observables(basis)
    for index, logical in enumerate(logicals[:16]):
        for c in range(model.z):
            if logical[c]:
                model.obs[0, c] |= 1 << index
            if logical[model.z + c]:
                model.obs[1, c] |= 1 << index
    fill_strength(model, rng)
    return model


def random_basis(l, m, beats, p, rng, fill=1.0, obs_density=0.5):
    """Random quasi-cyclic model with valid banks, placement and no duplicates."""
    model = BasisModel(l, m)
    model.beats = list(beats)
    model.banks = [j % SLOTS for j in range(COLS)]
    rng.shuffle(model.banks)
    for row in range(ROWS):
        history = []
        for beat in range(model.beats[row]):
            used_here = set()
            shifts = {}
            for _, _, (o, j, a, b) in model.entries(row):
                shifts.setdefault((o, j), set()).add((a, b))
            previous = history[-1] if history else set()
            for slot in range(SLOTS):
                if rng.random() > fill:
                    continue
                candidates = []
                for j in range(COLS):
                    for o in (0, 1):
                        if (model.banks[j] - o) % SLOTS != slot:
                            continue
                        seen_before = any((o, j) in past for past in history)
                        if seen_before and (o, j) not in previous:
                            continue
                        candidates.append((o, j))
                rng.shuffle(candidates)
                for o, j in candidates:
                    taken = shifts.get((o, j), set())
                    options = [(a, b) for a in range(l) for b in range(m) if (a, b) not in taken]
                    if not options:
                        continue
                    a, b = rng.choice(options)
                    model.place(row, beat, (o, j, a, b), rng)
                    used_here.add((o, j))
                    shifts.setdefault((o, j), set()).add((a, b))
                    break
            history.append(used_here)
    model.row_mask = 0b11
    for j in range(COLS):
        model.fault_prob[j] = p if j in model.used_cols else 0.0
        model.priors[j, :model.z] = [max(1, prior_value(p) + rng.randint(-3, 3))
                                     for _ in range(model.z)]
        for c in range(model.z):
            if rng.random() < obs_density:
                model.obs[j, c] = rng.randrange(1 << 16)
    fill_strength(model, rng)
    return model


def conditional_priors(model):
    """Lambda1 of every column. A paired column flips with probability Y_SHARE once its
    partner is set, and an unpaired column keeps Lambda."""
    prior1 = model.priors.copy()
    for j, partner in enumerate(model.partner):
        if partner is not None:
            prior1[j, :model.z] = prior_value(Y_SHARE)
    return prior1


class ImageModel:
    def __init__(self, memory_basis, bases, leg_limit=3, sol_count=2, scale_mode=0,
                 scale_param=1, caps=None, corr_mode=0, corr_cap=0):
        self.memory_basis = memory_basis
        self.bases = bases
        self.leg_limit = leg_limit
        self.sol_count = sol_count
        self.scale_mode = scale_mode
        self.scale_param = scale_param
        self.caps = list(caps) if caps is not None else [12, 8, 8, 8, 6, 6, 6, 6]
        self.corr_mode = corr_mode
        self.corr_cap = corr_cap


def css_image(code_name, memory_basis, p, seed, **params):
    rng = random.Random(seed)
    code = kao_codes.CODES[code_name]()
    bases = [css_basis(code, basis, memory_basis, p, rng) for basis in (0, 1)]
    return ImageModel(memory_basis, bases, **params), code


def full_size_image(memory_basis, p, seed, **params):
    rng = random.Random(seed)
    bases = []
    for _ in range(2):
        bases.append(random_basis(8, 8, [3, 3], p, rng, fill=1.0))
    return ImageModel(memory_basis, bases, **params)


def mixed_image(memory_basis, p, seed, swap=False, **params):
    rng = random.Random(seed)
    long_model = random_basis(4, 5, [4, 2], p, rng, fill=0.6)
    long_model.row_mask = 0b10
    long_model.final_mask = 0b1010_1010_1010
    short_model = random_basis(7, 1, [1, 0], p, rng, fill=0.7)
    short_model.row_mask = 0b01

    # Swap the bases to put the 1-beat row in X and the 4-beat and 2-beat rows in Z
    bases = [short_model, long_model] if swap else [long_model, short_model]
    return ImageModel(memory_basis, bases, **params)


def describe(model):
    lines = [f"Z={model.z} l={model.l} m={model.m} beats={model.beats} banks={model.banks}"]
    for row in range(ROWS):
        for beat, position, entry in model.entries(row):
            lines.append(f"  row {row} beat {beat} pos {position} slot "
                         f"{model.slot(entry[0], entry[1])} entry {entry}")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description="Print a detector error model")
    parser.add_argument("--code", default="bb72")
    parser.add_argument("--memory-basis", type=int, default=0)
    parser.add_argument("--p", type=float, default=0.003)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    image, _ = css_image(args.code, args.memory_basis, args.p, args.seed)
    for basis, model in enumerate(image.bases):
        print(f"basis {basis}: {describe(model)}")


if __name__ == "__main__":
    main()
