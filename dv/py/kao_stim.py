#!/usr/bin/env python3
"""Fault sampling and the raw measurement stream of one experiment."""

import argparse
import os
import random

import numpy as np

import kao_dem
import kao_image

ROUND_MASK = 0xFFFF


class Experiment:
    """Syndrome rounds 0 to rounds - 1 of both bases, then a readout round or STOP."""

    def __init__(self, image, rounds, readout, seed, garbage=False, round_p=None,
                 correlated=False):
        self.image = image
        self.correlated = correlated
        self.round_p = dict(round_p or {})
        self.rounds = rounds
        self.readout = readout
        self.seed = seed
        self.garbage = garbage
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        memory = image.memory_basis
        self.last = [rounds - 1, rounds - 1]
        if readout:
            self.last[memory] = rounds
        if correlated:
            self.faults = self.sample_correlated()
        else:
            self.faults = [self.sample(basis) for basis in (0, 1)]
        self.detectors = [self.syndrome(basis) for basis in (0, 1)]
        self.raw = [self.measurements(basis) for basis in (0, 1)]

    # Draw independent flips over the columns that exist (round_p overrides p in some rounds)
    def sample(self, basis):
        model = self.image.bases[basis]
        count = self.last[basis] + 1
        faults = np.zeros((max(count, 0), kao_dem.COLS, kao_dem.LANES), dtype=np.uint8)
        for r in range(count):
            for j in range(kao_dem.COLS):
                p = model.fault_prob[j]
                if p > 0.0 and r in self.round_p:
                    p = self.round_p[r]
                if p <= 0.0 or not model.column_exists(j, r, self.last[basis]):
                    continue
                draws = self.np_rng.random(model.z)
                faults[r, j, :model.z] = draws < p
        return faults

    def rate(self, basis, j, r):
        p = self.image.bases[basis].fault_prob[j]
        return self.round_p[r] if p > 0.0 and r in self.round_p else p

    def sample_correlated(self):
        """Every data qubit suffers X, Y or Z with probability p/2 each, so both of its paired
        columns flip together on Y. Unpaired columns flip on their own with probability p."""
        models = self.image.bases
        faults = [np.zeros((max(self.last[basis] + 1, 0), kao_dem.COLS, kao_dem.LANES),
                           dtype=np.uint8) for basis in (0, 1)]
        for r in range(max(self.last) + 1):
            for basis in (0, 1):
                model = models[basis]
                for j in range(kao_dem.COLS):
                    partner = model.partner[j]
                    p = self.rate(basis, j, r)

                    # Draw each pair once, from the X side
                    if partner is not None and basis == 1:
                        continue
                    if p <= 0.0:
                        continue
                    draws = self.np_rng.random(model.z)
                    if partner is None:
                        flips = [draws < p, None]
                    else:
                        flips = [draws < p, (draws >= p / 2) & (draws < 3 * p / 2)]
                    targets = [(basis, j), (1, partner)]
                    for (target, column), flip in zip(targets, flips):
                        if flip is None or r > self.last[target]:
                            continue
                        if not models[target].column_exists(column, r, self.last[target]):
                            continue
                        faults[target][r, column, :model.z] = flip
        return faults

    # Detectors as the decoder forms them, before any patch
    def syndrome(self, basis):
        model = self.image.bases[basis]
        count = self.last[basis] + 1
        detectors = np.zeros((max(count, 0), kao_dem.ROWS, kao_dem.LANES), dtype=np.uint8)
        for r in range(count):
            for row in range(kao_dem.ROWS):
                for _, _, (o, j, a, b) in model.entries(row):
                    fault_round = r - o
                    if fault_round < 0:
                        continue
                    for c in range(model.z):
                        detectors[r, row, c] ^= self.faults[basis][fault_round, j, model.pi(c, a, b)]
        return detectors

    def round0_has_detectors(self, basis, row):
        return basis == self.image.memory_basis and (self.image.bases[basis].row_mask >> row) & 1

    # Raw words whose round-to-round XOR gives the detectors
    def measurements(self, basis):
        model = self.image.bases[basis]
        count = self.last[basis] + 1
        raw = []
        previous = [0, 0]
        for r in range(count):
            word = [0, 0]
            for row in range(kao_dem.ROWS):
                bits = 0
                for c in range(model.z):
                    bits |= int(self.detectors[basis][r, row, c]) << c
                if r == 0 and not self.round0_has_detectors(basis, row) and model.beats[row]:
                    bits = self.rng.getrandbits(model.z)
                word[row] = previous[row] ^ bits if r > 0 else bits
            previous = list(word)
            raw.append(word)
        return raw

    def noisy(self, basis, word):
        """Add bits in lanes and rows that the decoder must force to zero."""
        if not self.garbage:
            return word
        model = self.image.bases[basis]
        out = list(word)
        for row in range(kao_dem.ROWS):
            if model.beats[row] == 0:
                out[row] = self.rng.getrandbits(64)
            else:
                out[row] |= (self.rng.getrandbits(64) >> model.z) << model.z
        return out

    def beats(self):
        """Stream beats as (round, basis, final, data)."""
        memory = self.image.memory_basis
        for r in range(self.rounds):
            for basis in (0, 1):
                word = self.noisy(basis, self.raw[basis][r])
                yield r & ROUND_MASK, basis, 0, word[0] | (word[1] << 64)
        if self.readout:
            word = self.noisy(memory, self.raw[memory][self.rounds])
            yield self.rounds & ROUND_MASK, memory, 1, word[0] | (word[1] << 64)

    def observable_flips(self, basis):
        model = self.image.bases[basis]
        flips = []
        for r in range(self.last[basis] + 1):
            mask = 0
            for j in range(kao_dem.COLS):
                for c in range(model.z):
                    if self.faults[basis][r, j, c]:
                        mask ^= int(model.obs[j, c])
            flips.append(mask)
        return flips

    def write(self, rounds_path, faults_path, header):
        with open(rounds_path, "w") as handle:
            handle.write(f"// {header}\n")
            for round_number, basis, final, data in self.beats():
                handle.write(f"{round_number} {basis} {final} {data:032x}\n")
            if not self.readout:
                handle.write("stop\n")
        with open(faults_path, "w") as handle:
            handle.write(f"// {header}\n")
            handle.write("// round basis observable_flips fault_bits (bit j*64+c, column 11 first)\n")
            for basis in (0, 1):
                flips = self.observable_flips(basis)
                for r in range(self.last[basis] + 1):
                    bits = 0
                    for j in range(kao_dem.COLS):
                        for c in range(kao_dem.LANES):
                            bits |= int(self.faults[basis][r, j, c]) << (j * 64 + c)
                    handle.write(f"{r} {basis} {flips[r]:04x} {bits:0192x}\n")


def main():
    parser = argparse.ArgumentParser(description="Write one experiment for a css code")
    parser.add_argument("--code", default="bb72")
    parser.add_argument("--memory-basis", type=int, default=0)
    parser.add_argument("--p", type=float, default=0.003)
    parser.add_argument("--rounds", type=int, default=40)
    parser.add_argument("--stop", action="store_true", help="end with STOP instead of a readout")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--correlated", type=int, default=0, metavar="CAP",
                        help="set correlated mode with this phase-2 cap and draw "
                        "Y-correlated noise")
    parser.add_argument("--out", default=".")
    parser.add_argument("--blocks", type=int, default=0,
                        help="write this many independent streams of the one image, stream b "
                        "under block<b>/ with a seed drawn from --seed and b")
    args = parser.parse_args()
    image, _ = kao_dem.css_image(args.code, args.memory_basis, args.p, args.seed,
                                 corr_mode=int(args.correlated > 0), corr_cap=args.correlated)
    header = "kao_stim.py " + " ".join(f"--{k.replace('_', '-')} {v}" for k, v in vars(args).items())
    words = kao_image.build(image)

    # Write one experiment in the folder itself
    if args.blocks == 0:
        experiment = Experiment(image, args.rounds, not args.stop, args.seed + 1,
                                correlated=args.correlated > 0)
        kao_image.write_hex(f"{args.out}/image.hex", words, header)
        experiment.write(f"{args.out}/rounds.txt", f"{args.out}/faults.txt", header)
        print(f"wrote {args.out}: {args.rounds} rounds, last rounds {experiment.last}")
        return

    # Write one experiment per block, each from a seed of its own
    os.makedirs(args.out, exist_ok=True)
    kao_image.write_hex(f"{args.out}/image.hex", words, header)
    seeds = []
    for block in range(args.blocks):
        seed = block_seed(args.seed, block)
        seeds.append(seed)
        folder = f"{args.out}/block{block}"
        os.makedirs(folder, exist_ok=True)
        block_header = f"{header} (block {block}, seed {seed})"
        experiment = Experiment(image, args.rounds, not args.stop, seed,
                                correlated=args.correlated > 0)
        kao_image.write_hex(f"{folder}/image.hex", words, block_header)
        experiment.write(f"{folder}/rounds.txt", f"{folder}/faults.txt", block_header)
        with open(f"{folder}/seed.txt", "w") as handle:
            handle.write(f"{seed}\n")
        print(f"wrote {folder}: seed {seed}, {args.rounds} rounds, last rounds {experiment.last}")
    with open(f"{args.out}/seeds.txt", "w") as handle:
        handle.write(f"// {header}\n// block seed\n")
        for block, seed in enumerate(seeds):
            handle.write(f"{block} {seed}\n")


def block_seed(seed, block):
    """Seed of block b's stream, drawn from the run seed and b so that streams never share one."""
    return int(np.random.SeedSequence([seed, block]).generate_state(1)[0])

if __name__ == "__main__":
    main()
