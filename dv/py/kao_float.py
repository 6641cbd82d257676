#!/usr/bin/env python3
"""Floating-point layered min-sum decoder on the decoder's window schedule."""

import argparse
import math

import numpy as np

import kao_decode
import kao_dem
import kao_image

ROUND_ORDER = kao_decode.ROUND_ORDER
COLS = kao_decode.COLS
LANES = kao_decode.LANES

# A check with one unmasked edge has no second minimum. Its message is held at this value,
# which is far above any sum of priors, so the edge is forced without producing inf - inf.
UNBOUNDED = 1.0e6


def real_priors(model):
    """Priors log((1 - p) / p) in nats from the fault probabilities of a kao_dem basis."""
    priors = np.zeros((COLS, LANES))
    for j in range(COLS):
        p = model.fault_prob[j]
        if p > 0.0:
            priors[j, :model.z] = math.log((1.0 - p) / p)
        else:
            priors[j, :model.z] = model.priors[j, :model.z] / kao_dem.PRIOR_SCALE
    return priors


class FloatDecoder(kao_decode.Decoder):
    """Same windows, layer order, legs, caps, patch, residual forward, selection and best hard
    decision as the fixed-point decoder, with real posteriors and messages and no clipping or
    saturation.

    Watermark and deadline cuts are not modelled. Every leg runs until it converges or reaches
    its cap, so an unconverged window always has completed legs to choose from.
    """

    def __init__(self, words, priors=None, prior_scale=kao_dem.PRIOR_SCALE):
        super().__init__(words)
        self.prior_scale = prior_scale
        self.real_prior = []
        for basis in range(2):
            if priors is not None and priors[basis] is not None:
                values = np.array(priors[basis], dtype=float)
            else:
                values = self.bases[basis].prior.astype(float) / prior_scale
            values[:, self.bases[basis].z:] = 0.0
            self.real_prior.append(values)

        # Take Lambda1 of the paired columns from the image, which holds it exactly (log 1)
        self.real_prior1 = []
        for basis, model in enumerate(self.bases):
            paired = np.array([partner is not None for partner in model.partner])[:, None]
            self.real_prior1.append(np.where(paired, model.prior1 / prior_scale,
                                             self.real_prior[basis]))

    def scale(self, values):
        if self.scale_mode == 0:
            return np.maximum(values - self.scale_param / self.prior_scale, 0.0)
        return values * (self.scale_param / 16.0)

    def layers(self, basis, k, held, exists):
        model = self.bases[basis]
        found = []
        for row in range(2):
            for q in ROUND_ORDER:
                if q >= held or model.beats[row] == 0:
                    continue
                if 4 * k + q == 0 and (basis != self.memory or not (model.row_mask >> row) & 1):
                    continue
                edges = []
                for entry in model.entries:
                    fault_q = q - entry["o"]
                    if entry["row"] != row or fault_q < 0 or not exists[fault_q, entry["j"]]:
                        continue
                    slot = (model.banks[entry["j"]] + q - entry["o"]) % 8
                    edges.append((entry["beat"] * 8 + slot, fault_q, entry["j"],
                                  model.permutation(entry["a"], entry["b"])))
                edges.sort(key=lambda item: item[0])
                found.append((row, q, edges))
        return found

    # One layered iteration; returns (held, flipped, failed parities)
    def iterate(self, basis, layers, syndrome, post, messages, first, events=None):
        z = self.bases[basis].z
        held_all = True
        flipped = False
        failures = 0
        for row, q, edges in layers:
            s = syndrome[q, row, :z]
            count = len(edges)
            if count == 0:
                held_all &= not s.any()
                failures += int(s.sum())
                continue
            p_old = np.array([post[fq, j, perm] for _, fq, j, perm in edges])
            r_old = np.zeros((count, z)) if first else messages[(row, q)]
            parity = (s + (p_old < 0).sum(axis=0)) % 2
            held_all &= not parity.any()
            failures += int(parity.sum())
            q_values = p_old - r_old
            magnitude = np.abs(q_values)
            signs = (q_values < 0).astype(np.int64)
            index = np.argmin(magnitude, axis=0)
            lanes = np.arange(z)
            min1 = magnitude[index, lanes]
            if count > 1:
                others = magnitude.copy()
                others[index, lanes] = np.inf
                min2 = others.min(axis=0)
            else:
                min2 = np.full(z, UNBOUNDED)
            scaled = np.where(np.arange(count)[:, None] == index[None, :],
                              self.scale(min2)[None, :], self.scale(min1)[None, :])
            new_sign = (s[None, :] + signs.sum(axis=0)[None, :] + signs) % 2
            r_new = np.where(new_sign == 1, -scaled, scaled)
            messages[(row, q)] = r_new
            sums = {}
            for x, (_, fq, j, perm) in enumerate(edges):
                target = sums.setdefault((fq, j), np.zeros(LANES))
                np.add.at(target, perm, r_new[x] - r_old[x])
            for (fq, j), total in sums.items():
                new = post[fq, j] + total
                flipped |= bool(((new < 0) != (post[fq, j] < 0)).any())
                post[fq, j] = new
        return held_all, flipped, failures

    def window(self, basis, k, held, last, syndrome):
        model = self.bases[basis]
        exists = np.zeros((8, COLS), dtype=bool)
        for q in range(held):
            for j in range(COLS):
                exists[q, j] = (4 * k + q != last or not self.readout or basis != self.memory
                                or (model.final_mask >> j) & 1)
        result = dict(k=k, held=held, syndrome=syndrome, final=(k == last // 4), layers=[],
                      exists=exists, correlated=False)
        if not syndrome.any():
            result.update(iterations=0, legs=0, solutions=0, skipped=True,
                          hard=np.zeros((8, COLS, LANES), dtype=np.int64))
            return result

        layers = self.layers(basis, k, held, exists)
        result["layers"] = layers
        prior = np.where(exists[:, :, None], self.real_prior[basis][None, :, :], 0.0)
        post = np.zeros((8, COLS, LANES))
        messages = {}
        legs = 0
        iterations = 0
        solutions = 0
        best = None
        best_weight = None
        fallback = None
        fallback_score = None
        while legs < self.leg_limit and solutions < self.sol_count:
            # Inject the priors or the restart value
            if legs == 0:
                post = prior.copy()
            else:
                gamma = model.strength[(legs - 1) % 4][None, :, :].astype(float)
                post = prior + gamma * (post - prior) / 8.0
                post = np.where(exists[:, :, None], post, 0.0)
            legs += 1
            converged = False
            for leg_iteration in range(self.caps[legs - 1]):
                held_all, flipped, failures = self.iterate(basis, layers, syndrome, post,
                                                           messages, leg_iteration == 0)
                iterations += 1
                if held_all and not flipped:
                    converged = True
                    break

            # Keep the completed leg with the fewest failed parities, the earlier on a tie
            if not converged and (fallback is None or failures < fallback_score):
                fallback = (post < 0).astype(np.int64)
                fallback_score = failures

            # Keep the lightest solution, the earlier one on a tie
            if converged:
                hard = (post < 0).astype(np.int64)
                weight = float((hard * prior).sum())
                if best is None or weight < best_weight:
                    best = hard
                    best_weight = weight
                solutions += 1
        hard = best if best is not None else fallback
        result.update(iterations=iterations, legs=legs, solutions=solutions, skipped=False,
                      hard=hard, score=fallback_score)
        return result

    def decode_pair(self, raws, lasts):
        """All windows of both bases with the boundary patch, the residual forward and, in
        correlated mode, the exchange and phase 2."""
        dets = [self.detectors(basis, raws[basis]) for basis in (0, 1)]
        counts = [last // 4 + 1 if last >= 0 else 0 for last in lasts]
        results = [[], []]
        for k in range(max(counts)):
            phase1 = {}
            for basis in (0, 1):
                if k >= counts[basis]:
                    continue
                model = self.bases[basis]
                held = min(8, lasts[basis] - 4 * k + 1)
                syndrome = np.zeros((8, 2, LANES), dtype=np.int64)
                syndrome[:held] = dets[basis][4 * k:4 * k + held]
                if k > 0:
                    previous = results[basis][-1]
                    self.patch(basis, previous, syndrome)
                    if not previous["skipped"] and previous["solutions"] == 0:
                        syndrome[0, :, :model.z] ^= self.residual(basis, previous)
                phase1[basis] = self.window(basis, k, held, lasts[basis], syndrome)

            # Exchange D1 and run phase 2
            if self.corr_mode:
                copies = {basis: self.copy(basis, k, phase1) for basis in phase1}
                for basis, result in phase1.items():
                    self.phase2(basis, result, phase1.get(1 - basis), copies.get(1 - basis))
            for basis, result in phase1.items():
                results[basis].append(result)
        return results

    def phase2(self, basis, result, partner, cond):
        if self.phase2_gate(result, partner, cond):
            return

        # Inject Lambda' and run one leg like leg 0
        exists = result["exists"][:, :, None]
        lambda_prime = np.where(exists, np.where(cond == 1, self.real_prior1[basis][None],
                                                 self.real_prior[basis][None]), 0.0)
        post = lambda_prime.copy()
        messages = {}
        converged = False
        iterations = 0
        while iterations < self.corr_cap:
            held_all, flipped, _ = self.iterate(basis, result["layers"], result["syndrome"], post,
                                                messages, iterations == 0)
            iterations += 1
            if held_all and not flipped:
                converged = True
                break

        # Keep the phase-2 decision only when it is lighter under Lambda'
        hard = (post < 0).astype(np.int64)
        w1 = float((result["d1"] * lambda_prime).sum())
        w2 = float((hard * lambda_prime).sum())
        commit = converged and (result["solutions"] == 0 or w2 < w1)
        result["phase2"] = dict(iterations=iterations, converged=converged, w1=w1, w2=w2,
                                committed=commit, cond_bits=int(cond.sum()),
                                after_solution=result["solutions"] > 0)
        result["iterations"] += iterations
        result["legs"] += 1
        if converged:
            result["solutions"] += 1
        if commit:
            result["hard"] = hard
            result["correlated"] = True

    # Round 3 of the committed decision through the offset-1 entries
    def patch(self, basis, previous, syndrome):
        model = self.bases[basis]
        for entry in model.entries:
            if entry["o"] == 1:
                perm = model.permutation(entry["a"], entry["b"])
                syndrome[0, entry["row"], :model.z] ^= previous["hard"][3, entry["j"], perm]

    def residual(self, basis, result):
        """Parity left by the committed decision on the layers of rounds 0 to 3."""
        z = self.bases[basis].z
        forward = np.zeros((2, z), dtype=np.int64)
        hard = result["hard"]
        for row, q, edges in result["layers"]:
            if q > 3:
                continue
            parity = result["syndrome"][q, row, :z].copy()
            for _, fault_q, j, perm in edges:
                parity ^= hard[fault_q, j, perm]
            forward[row] ^= parity
        return forward

    def observable_flips(self, basis, results):
        """Frame update of every committed round, in round order."""
        model = self.bases[basis]
        flips = []
        for result in results:
            for q in range(min(4, result["held"])):
                committed = result["hard"][q, :, :model.z].astype(bool)
                frame = 0
                for value in model.obs[:, :model.z][committed]:
                    frame ^= int(value)
                flips.append(frame)
        return flips


def main():
    parser = argparse.ArgumentParser(description="Decode one case with real-valued arithmetic")
    parser.add_argument("case_dir")
    parser.add_argument("--p", type=float, help="fault probability for real priors "
                        "(default: the image priors divided by the prior scale)")
    args = parser.parse_args()
    words = kao_image.read_hex(f"{args.case_dir}/image.hex")
    priors = None
    if args.p is not None:
        decoder = kao_decode.Decoder(words)
        priors = []
        for basis in decoder.bases:
            values = np.where(basis.prior > 0, math.log((1.0 - args.p) / args.p), 0.0)
            priors.append(values)
    decoder = FloatDecoder(words, priors)
    raw, last, stopped = kao_decode.read_rounds(f"{args.case_dir}/rounds.txt")
    decoder.readout = not stopped
    both = decoder.decode_pair(raw, last)
    for basis in range(2):
        results = both[basis]
        for result in results:
            print(f"basis {basis} window {result['k']}: iterations {result['iterations']} "
                  f"legs {result['legs']} solutions {result['solutions']}", flush=True)
            if decoder.corr_mode:
                print(f"basis {basis} window {result['k']}: "
                      f"{kao_decode.phase2_summary(result)}", flush=True)
        total = 0
        for frame in decoder.observable_flips(basis, results):
            total ^= frame
        print(f"basis {basis}: decoded observable flips {total:04x}")


if __name__ == "__main__":
    main()
