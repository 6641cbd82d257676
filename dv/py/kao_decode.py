#!/usr/bin/env python3
"""Second implementation of the decoding algorithm, vectorized over lanes, for cross-checks."""

import argparse
import sys

import numpy as np

import kao_image

ROUND_ORDER = (0, 2, 4, 6, 1, 3, 5, 7)
COLS = 12
LANES = 64
POST_MAX = 127
MAG_MAX = 31

# Check-node and saturation events counted over every natural iteration
EVENTS = ("layers", "lanes", "ties", "ties_below_max", "q_saturated", "q_at_max", "q_clipped",
          "post_saturated")


class Basis:
    def __init__(self, words, base):
        geometry = words[base]
        self.z = geometry & 0x7F
        self.l = (geometry >> 8) & 0x7F
        self.m = (geometry >> 16) & 0x7F
        self.beats = [(geometry >> 24) & 7, (geometry >> 28) & 7]
        self.row_mask = (geometry >> 32) & 3
        self.final_mask = (geometry >> 36) & 0xFFF
        self.banks = [(words[base + 1] >> (3 * j)) & 7 for j in range(COLS)]
        self.entries = []
        for row in range(2):
            for beat in range(4):
                for position in range(8):
                    field = (words[kao_image.table_word_index(base, row, beat, position)]
                             >> (32 * (position % 2))) & 0xFFFFFFFF
                    if field & 1:
                        self.entries.append(dict(row=row, beat=beat, o=(field >> 1) & 1,
                                                 j=(field >> 4) & 0xF, a=(field >> 8) & 0x3F,
                                                 b=(field >> 16) & 0x3F))
        lanes = range(LANES)

        def lane_field(index, width, c):
            return (words[index] >> (width * (c % (64 // width)))) & ((1 << width) - 1)

        self.prior = np.array([[lane_field(kao_image.prior_word_index(base, j, c), 8, c) & 0x3F
                                for c in lanes] for j in range(COLS)], dtype=np.int64)
        self.prior1 = np.array([[lane_field(kao_image.prior_word_index(base, j, c, True), 8, c)
                                 & 0x3F for c in lanes] for j in range(COLS)], dtype=np.int64)
        self.obs = np.array([[lane_field(kao_image.obs_word_index(base, j, c), 16, c)
                              for c in lanes] for j in range(COLS)], dtype=np.int64)
        self.strength = np.zeros((4, COLS, LANES), dtype=np.int64)
        for s in range(4):
            for j in range(COLS):
                for c in lanes:
                    nibble = lane_field(kao_image.strength_word_index(base, s, j, c), 4, c)
                    self.strength[s, j, c] = nibble - 16 if nibble & 8 else nibble
        self.partner = kao_image.partners_of(words[base + kao_image.PARTNER_OFFSET])
        self.prior[:, self.z:] = 0
        self.prior1[:, self.z:] = 0
        self.obs[:, self.z:] = 0
        self.strength[:, :, self.z:] = 0

    def permutation(self, a, b):
        c = np.arange(self.z)
        return ((c // self.m + a) % self.l) * self.m + (c % self.m + b) % self.m


class Decoder:
    def __init__(self, words):
        code, index = kao_image.check(words)
        if code:
            raise ValueError(f"image rejected, code {code} at word {index}")
        self.memory = words[1] & 1
        self.leg_limit = (words[1] >> 4) & 0xF
        self.sol_count = (words[1] >> 8) & 0xF
        self.scale_mode = (words[1] >> 12) & 1
        self.scale_param = (words[1] >> 16) & 0x1F
        self.caps = [(words[2] >> (6 * n)) & 0x3F for n in range(8)]
        self.corr_mode = (words[1] >> kao_image.CORR_MODE_BIT) & 1
        self.corr_cap = (words[1] >> kao_image.CORR_CAP_SHIFT) & 0x3F
        self.bases = [Basis(words, kao_image.SECTION_BASE[b]) for b in range(2)]
        self.events = dict.fromkeys(EVENTS, 0)
        self.readout = True
        self.cuts = {}

    def scale(self, values):
        if self.scale_mode == 0:
            return np.maximum(values - self.scale_param, 0)
        return (values * self.scale_param) // 16

    # Detectors of every round of one basis, shape (rounds, 2, lanes)
    def detectors(self, basis, raw):
        model = self.bases[basis]
        words = np.array([[[(w[row] >> c) & 1 for c in range(LANES)] for row in range(2)]
                          for w in raw], dtype=np.int64).reshape(len(raw), 2, LANES)
        dets = words.copy()
        dets[1:] ^= words[:-1]
        if len(raw):
            for row in range(2):
                if basis != self.memory or not (model.row_mask >> row) & 1:
                    dets[0, row] = 0
        dets[:, :, model.z:] = 0
        for row in range(2):
            if model.beats[row] == 0:
                dets[:, row] = 0
        return dets

    def decode(self, basis, raw, last):
        """All windows of one basis; returns a list of window results."""
        if self.corr_mode:
            raise ValueError("correlated mode couples the bases, decode them with decode_pair")
        raws = [[], []]
        lasts = [-1, -1]
        raws[basis] = raw
        lasts[basis] = last
        return self.decode_pair(raws, lasts)[basis]

    def decode_pair(self, raws, lasts):
        """All windows of both bases, window index by window index; returns both result lists."""
        if self.corr_mode and self.cuts:
            raise ValueError("cut points are not modelled in correlated mode")
        dets = [self.detectors(basis, raws[basis]) for basis in (0, 1)]
        counts = [last // 4 + 1 if last >= 0 else 0 for last in lasts]
        results = [[], []]
        for k in range(max(counts)):
            phase1 = {}
            for basis in (0, 1):
                if k < counts[basis]:
                    phase1[basis] = self.window(basis, k, min(8, lasts[basis] - 4 * k + 1),
                                                lasts[basis], self.window_syndrome(
                                                    basis, k, lasts[basis], dets[basis],
                                                    results[basis]))

            # Exchange D1 between the windows of index k, then run phase 2
            if self.corr_mode:
                copies = {basis: self.copy(basis, k, phase1) for basis in phase1}
                for basis, result in phase1.items():
                    self.phase2(basis, result, phase1.get(1 - basis), copies.get(1 - basis))

            # Forward the residual of an unconverged window that is not the last
            for basis, result in phase1.items():
                residual = None
                last = lasts[basis]
                if not result["skipped"] and result["solutions"] == 0 and k < last // 4:
                    residual = self.forward(basis, k, last, result["syndrome"], result["hard"])
                result["forwarded"] = residual is not None
                result["forward"] = (residual if residual is not None
                                     else np.zeros((2, LANES), dtype=np.int64))
                results[basis].append(result)
        return results

    # Detectors of window k after the patch and the forward of window k - 1
    def window_syndrome(self, basis, k, last, dets, previous):
        model = self.bases[basis]
        held = min(8, last - 4 * k + 1)
        syndrome = np.zeros((8, 2, LANES), dtype=np.int64)
        syndrome[:held] = dets[4 * k:4 * k + held]
        if k > 0:
            for entry in model.entries:
                if entry["o"] == 1:
                    perm = model.permutation(entry["a"], entry["b"])
                    syndrome[0, entry["row"], :model.z] ^= previous[-1]["hard"][3, entry["j"], perm]
            syndrome[0] ^= previous[-1]["forward"]
        return syndrome

    def copy(self, basis, k, phase1):
        """Copy content that window k of a basis offers the other basis, or None for a token
        or for nothing sent."""
        other = 1 - basis
        if other not in phase1:
            return None
        sender = phase1[basis]
        receiver = self.bases[other]
        content = np.zeros((8, COLS, LANES), dtype=np.int64)
        shared = [q for q in range(min(sender["held"], phase1[other]["held"])) if 4 * k + q != 0]
        for j, partner in enumerate(receiver.partner):
            if partner is not None:
                for q in shared:
                    content[q, j, :receiver.z] = sender["hard"][q, partner, :receiver.z]
        if sender["skipped"]:
            sender["sent"] = "token (skipped)"
        elif not content.any():
            sender["sent"] = "token (no paired bit of D1 in a shared round)"
        else:
            sender["sent"] = f"copy of {int(content.sum())} bits"
        return content if content.any() else None

    @staticmethod
    def phase2_gate(result, partner, cond):
        """Keep D1 and return the reason why a window runs no phase 2, or None."""
        result["d1"] = result["hard"]
        result["phase2"] = None
        if result["skipped"]:
            result["no_phase2"] = "skipped"
        elif partner is None:
            result["no_phase2"] = "no partner window"
        elif cond is None:
            result["no_phase2"] = f"partner window sent a {partner['sent']}"
        else:
            result["no_phase2"] = None
        return result["no_phase2"]

    def phase2(self, basis, result, partner, cond):
        """Decide and run phase 2 of one window from the conditioning word of its partner."""
        model = self.bases[basis]
        if self.phase2_gate(result, partner, cond):
            return

        # Inject Lambda' and run one leg like leg 0
        exists = result["exists"][:, :, None]
        lambda_prime = np.where(exists, np.where(cond == 1, model.prior1[None],
                                                 model.prior[None]), 0)
        post = lambda_prime.copy()
        messages = {}
        iterations = 0
        converged = False
        while iterations < self.corr_cap:
            unsatisfied, flipped = self.iterate(basis, result["layers"], result["syndrome"], post,
                                                messages, iterations == 0, self.events)
            iterations += 1
            if unsatisfied == 0 and not flipped:
                converged = True
                break
        hard = (post < 0).astype(np.int64)
        if converged:
            trial_post = post.copy()
            trial_messages = {key: value.copy() for key, value in messages.items()}
            self.iterate(basis, result["layers"], result["syndrome"], trial_post, trial_messages,
                         False, None)
            changed = int(((trial_post < 0).astype(np.int64) != hard).sum())
            if changed:
                result["extra_flips"].append((result["legs"], result["iterations"] + iterations,
                                              changed))

        # Weigh both decisions under Lambda' and keep the lower
        w1 = int((result["d1"] * lambda_prime).sum())
        w2 = int((hard * lambda_prime).sum())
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

    # Tell whether layer (row, q) of window k is decoded
    def in_order(self, basis, k, held, row, q):
        model = self.bases[basis]
        if q >= held or model.beats[row] == 0:
            return False
        if 4 * k + q == 0 and (basis != self.memory or not (model.row_mask >> row) & 1):
            return False
        return True

    # Form the residual F(i, c) of window k layer by layer and edge by edge
    def forward(self, basis, k, last, syndrome, hard):
        model = self.bases[basis]
        z = model.z
        residual = np.zeros((2, LANES), dtype=np.int64)
        for row in range(2):
            for q in range(4):
                if not self.in_order(basis, k, 8, row, q):
                    continue
                parity = syndrome[q, row, :z].copy()
                for entry in model.entries:
                    if entry["row"] != row:
                        continue
                    fault_q = q - entry["o"]
                    if fault_q < 0:
                        continue
                    if (self.readout and basis == self.memory and 4 * k + fault_q == last
                            and not (model.final_mask >> entry["j"]) & 1):
                        continue
                    perm = model.permutation(entry["a"], entry["b"])
                    parity ^= hard[fault_q, entry["j"], perm]
                residual[row, :z] ^= parity
        return residual

    def layers(self, basis, k, held, exists):
        model = self.bases[basis]
        found = []
        for row in range(2):
            for q in ROUND_ORDER:
                if not self.in_order(basis, k, held, row, q):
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

    def window(self, basis, k, held, last, syndrome):
        model = self.bases[basis]
        exists = np.zeros((8, COLS), dtype=bool)
        for q in range(held):
            for j in range(COLS):
                exists[q, j] = (4 * k + q != last or not self.readout or basis != self.memory
                                or (model.final_mask >> j) & 1)
        cut = self.cuts.get((basis, k))
        result = dict(k=k, held=held, syndrome=syndrome, final=(k == last // 4),
                      cut=cut[0] if cut else None, exists=exists, correlated=False)
        if not syndrome.any():
            result.update(iterations=0, legs=0, solutions=0, skipped=True,
                          hard=np.zeros((8, COLS, LANES), dtype=np.int64), extra_flips=[],
                          weights=[], better=0, better_seen=False, leg_ends=[], scores=[],
                          committed_leg=None, cut=None)
            return result

        layers = self.layers(basis, k, held, exists)
        result["layers"] = layers
        prior = np.where(exists[:, :, None], model.prior[None, :, :], 0)
        post = np.zeros((8, COLS, LANES), dtype=np.int64)
        messages = {}
        legs = 0
        iterations = 0
        solutions = 0
        best = None
        best_weight = None
        extra_flips = []
        weights = []
        better = 0
        first = None
        leg_ends = []
        scores = []
        leg_hard = []
        while legs < self.leg_limit and solutions < self.sol_count:
            if cut and legs == cut[2]:
                break

            # Inject the priors or the restart value
            if legs == 0:
                post = prior.copy()
            else:
                gamma = model.strength[(legs - 1) % 4][None, :, :]
                post = np.clip(prior + (gamma * (post - prior)) // 8, -POST_MAX, POST_MAX)
                post = np.where(exists[:, :, None], post, 0)
            legs += 1

            # Run the leg up to its cap or the cut
            cap = self.caps[legs - 1]
            converged = False
            unsatisfied = None
            leg_iterations = 0
            while leg_iterations < cap and not (cut and iterations == cut[1]):
                unsatisfied, flipped = self.iterate(basis, layers, syndrome, post, messages,
                                                    leg_iterations == 0, self.events)
                iterations += 1
                leg_iterations += 1
                if unsatisfied == 0 and not flipped:
                    converged = True
                    break

            # Classify the leg and keep its end-of-leg decision
            if converged:
                leg_ends.append("converged")
                scores.append(None)
            elif leg_iterations == cap:
                leg_ends.append("completed")
                scores.append(unsatisfied)
            else:
                leg_ends.append("cut")
                scores.append(None)
            leg_hard.append((post < 0).astype(np.int64))

            if converged:
                hard = leg_hard[-1]

                # Run one more iteration on copies to see whether it would flip a decision
                trial_post = post.copy()
                trial_messages = {key: value.copy() for key, value in messages.items()}
                self.iterate(basis, layers, syndrome, trial_post, trial_messages, False, None)
                changed = int(((trial_post < 0).astype(np.int64) != hard).sum())
                if changed:
                    extra_flips.append((legs - 1, iterations, changed))

                weight = int((hard * prior).sum())
                weights.append(weight)
                if first is None:
                    first = hard
                if best is not None and weight < best_weight:
                    better += 1
                if best is None or weight < best_weight:
                    best = hard
                    best_weight = weight
                solutions += 1

            if cut and leg_ends[-1] == "cut":
                break

        # Reject a cut point that the decode never reaches
        if cut:
            if cut[0] not in ("watermark", "deadline") or cut[1] < 1:
                raise ValueError(f"window {k} of basis {basis}: bad cut {cut}")
            if (iterations, legs) != (cut[1], cut[2]):
                raise ValueError(f"window {k} of basis {basis}: cut at {cut[1]} iterations and "
                                 f"{cut[2]} legs, decode ends at {iterations} and {legs}")
            if cut[0] == "watermark" and leg_ends[0] == "cut":
                raise ValueError(f"window {k} of basis {basis}: watermark cuts leg 0")

        # Commit the best solution, else the completed leg with the smallest score
        committed_leg = None
        if best is not None:
            hard = best
        else:
            completed = [n for n, score in enumerate(scores) if score is not None]
            if completed:
                committed_leg = min(completed, key=lambda n: (scores[n], n))
                hard = leg_hard[committed_leg]
            else:
                hard = (post < 0).astype(np.int64)
        commit = min(4, held)
        better_seen = bool(better and (best[:commit] != first[:commit]).any())
        result.update(better_seen=better_seen, iterations=iterations, legs=legs,
                      solutions=solutions, skipped=False, hard=hard, extra_flips=extra_flips,
                      weights=weights, better=better, leg_ends=leg_ends, scores=scores,
                      committed_leg=committed_leg, leg_hard=leg_hard)
        return result

    # Run one layered iteration in place and return the failed parity count and the flip flag.
    # Events are counted only when a dictionary is given.
    def iterate(self, basis, layers, syndrome, post, messages, first, events):
        z = self.bases[basis].z
        unsatisfied = 0
        flipped = False
        for row, q, edges in layers:
            s = syndrome[q, row, :z]
            count = len(edges)
            if count == 0:
                unsatisfied += int(s.sum())
                continue
            p_old = np.array([post[fq, j, perm] for _, fq, j, perm in edges])
            if first:
                r_old = np.zeros((count, z), dtype=np.int64)
            else:
                r_old = messages[(row, q)]
            parity = (s + (p_old < 0).sum(axis=0)) % 2
            unsatisfied += int(parity.sum())
            unsaturated = p_old - r_old
            q_values = np.clip(unsaturated, -POST_MAX, POST_MAX)
            magnitude = np.minimum(np.abs(q_values), MAG_MAX)
            signs = (q_values < 0).astype(np.int64)
            index = np.argmin(magnitude, axis=0)
            min1 = magnitude[index, np.arange(z)]
            others = magnitude.copy()
            others[index, np.arange(z)] = MAG_MAX
            min2 = others.min(axis=0) if count > 1 else np.full(z, MAG_MAX)
            if events is not None:
                events["layers"] += 1
                events["lanes"] += z
                if count > 1:
                    events["ties"] += int((min1 == min2).sum())
                    events["ties_below_max"] += int(((min1 == min2) & (min1 < MAG_MAX)).sum())
                events["q_saturated"] += int((np.abs(unsaturated) > POST_MAX).sum())
                events["q_at_max"] += int((np.abs(q_values) == POST_MAX).sum())
                events["q_clipped"] += int((np.abs(q_values) > MAG_MAX).sum())
            scaled = np.where(np.arange(count)[:, None] == index[None, :],
                              self.scale(min2)[None, :], self.scale(min1)[None, :])
            new_sign = (s[None, :] + signs.sum(axis=0)[None, :] + signs) % 2
            r_new = np.where(new_sign == 1, -scaled, scaled)
            messages[(row, q)] = r_new
            sums = {}
            for x, (_, fq, j, perm) in enumerate(edges):
                target = sums.setdefault((fq, j), np.zeros(LANES, dtype=np.int64))
                np.add.at(target, perm, r_new[x] - r_old[x])
            for (fq, j), total in sums.items():
                unsaturated_post = post[fq, j] + total
                new = np.clip(unsaturated_post, -POST_MAX, POST_MAX)
                if events is not None:
                    events["post_saturated"] += int((np.abs(unsaturated_post[:z]) > POST_MAX).sum())
                flipped |= bool(((new < 0) != (post[fq, j] < 0)).any())
                post[fq, j] = new
        return unsatisfied, flipped

    def record(self, basis, result, esc):
        status = self.frames(basis, result, 0, esc)[0][1]
        header = ((result["k"] & 0x3FFF) | ((4 * result["k"] & 0xFFFF) << 14)
                  | (result["held"] << 30) | (result["legs"] << 34) | (result["iterations"] << 38)
                  | (basis << 47) | ((status >> 25) << 48) | (((status >> 11) & 1) << 55)
                  | (((status >> 10) & 1) << 56))
        words = [header]
        for q in range(8):
            for row in range(2):
                value = 0
                for c in range(LANES):
                    value |= int(result["syndrome"][q, row, c]) << c
                words.append(value)
        return words

    def frames(self, basis, result, debug, esc):
        model = self.bases[basis]
        skipped = result["skipped"]
        store_err = bool(result.get("store_err", False))
        converged = not skipped and result["solutions"] > 0 and not store_err
        unconverged = store_err or (not skipped and result["solutions"] == 0)
        correlated = bool(result.get("correlated", False))
        status = ((result["k"] & 0x3FF) | (correlated << 10) | (store_err << 11)
                  | (result["iterations"] << 12)
                  | (result["legs"] << 21)
                  | (converged << 25) | (unconverged << 26)
                  | ((result.get("cut") == "watermark") << 27)
                  | ((result.get("cut") == "deadline") << 28) | (skipped << 29)
                  | (int(result["final"]) << 30) | (int(unconverged and esc) << 31))
        beats = [(0, status)]
        for q in range(min(4, result["held"])):
            frame = 0
            bits = 0
            for j in range(COLS):
                for c in range(model.z):
                    if result["hard"][q, j, c]:
                        frame ^= int(model.obs[j, c])
                        bits |= 1 << (j * 64 + c)
            beats.append((1, ((4 * result["k"] + q) & 0xFFFF) << 16 | frame))
            if debug:
                for n in range(24):
                    beats.append((2, (bits >> (32 * n)) & 0xFFFFFFFF))
        return beats


def read_rounds(path):
    raw = [[], []]
    last = [None, None]
    stopped = False
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("//"):
                continue
            if line == "stop":
                stopped = True
                continue

            # Ignore any field after the data, such as the last-round flag, which only moves
            # the time at which L is known
            fields = line.split()
            basis = int(fields[1])
            final = int(fields[2])
            value = int(fields[3], 16)
            raw[basis].append((value & ((1 << 64) - 1), value >> 64))
            if final:
                last[basis] = len(raw[basis]) - 1
                last[1 - basis] = len(raw[basis]) - 2
    for basis in range(2):
        if last[basis] is None:
            last[basis] = len(raw[basis]) - 1
    return raw, last, stopped


def parse_cut(text):
    fields = text.split(",")
    if len(fields) != 5 or fields[2] not in ("watermark", "deadline"):
        raise argparse.ArgumentTypeError("cut must be BASIS,WINDOW,watermark|deadline,"
                                         "ITERATIONS,LEGS")
    return (int(fields[0]), int(fields[1])), (fields[2], int(fields[3]), int(fields[4]))


def phase2_summary(result):
    phase2 = result.get("phase2")
    if phase2 is None:
        return f"no phase 2 ({result.get('no_phase2', 'mode clear')})"
    text = (f"phase 2 on {phase2['cond_bits']} conditioned lanes, {phase2['iterations']} "
            f"iterations, W1' {phase2['w1']}")
    if not phase2["converged"]:
        return text + ", unconverged, keeps D1"
    verdict = "commits the phase-2 decision" if phase2["committed"] else "keeps D1"
    return text + f", W2 {phase2['w2']}, {verdict}"


def lane_word(bits):
    value = 0
    for c in range(LANES):
        value |= int(bits[c]) << c
    return value


# Self-check on tiny codes

def tiny_words(z, l, m, entries, banks, prior, strengths, leg_limit, caps, memory=0,
               row_mask=1):
    """Image with one row of one beat in both bases, offset scaling with beta 0."""
    words = [0] * kao_image.IMAGE_WORDS
    words[0] = kao_image.MAGIC | (kao_image.VERSION << 32)
    words[1] = memory | (leg_limit << 4) | (1 << 8)
    for leg, cap in enumerate(caps):
        words[2] |= cap << (6 * leg)
    for base in kao_image.SECTION_BASE:
        words[base] = z | (l << 8) | (m << 16) | (1 << 24) | (row_mask << 32) | (0xFFF << 36)
        for j, bank in banks.items():
            words[base + 1] |= bank << (3 * j)
        for position, entry in enumerate(entries):
            index = kao_image.table_word_index(base, 0, 0, position)
            words[index] |= kao_image.entry_word(entry) << (32 * (position % 2))
        for (j, c), value in prior.items():
            words[kao_image.prior_word_index(base, j, c)] |= value << (8 * (c % 8))
        for (s, j, c), value in strengths.items():
            words[kao_image.strength_word_index(base, s, j, c)] |= (value & 0xF) << (4 * (c % 16))
    return kao_image.seal(words)


def correlated_words(prior_x, prior_z, lambda1, corr_cap=4):
    """Z 2 (l 1, m 2) with entries (0, 0, 0, 0) and (0, 1, 0, 1) in both bases, columns 0 and
    1 paired, and Lambda1 of both columns set to lambda1."""
    words = tiny_words(2, 1, 2, [(0, 0, 0, 0), (0, 1, 0, 1)], {0: 0, 1: 1}, {}, {}, 1, [8])
    words[1] |= (1 << kao_image.CORR_MODE_BIT) | (corr_cap << kao_image.CORR_CAP_SHIFT)
    for base, prior in zip(kao_image.SECTION_BASE, (prior_x, prior_z)):
        for (j, c), value in prior.items():
            words[kao_image.prior_word_index(base, j, c)] |= value << (8 * c)
            words[kao_image.prior_word_index(base, j, c, True)] |= lambda1 << (8 * c)
        words[base + kao_image.PARTNER_OFFSET] = kao_image.partner_word([0, 1] + [None] * 10)
    return kao_image.seal(words)


def ones(shape, *points):
    array = np.zeros(shape, dtype=np.int64)
    for point in points:
        array[point] = 1
    return array


def selftest():
    failures = 0

    def expect(name, got, want):
        nonlocal failures
        same = got == want
        print(f"{'PASS' if same else 'FAIL'} {name}: got {got!r}, expected {want!r}", flush=True)
        failures += not same

    def hard_bits(result):
        return sorted(tuple(int(x) for x in point) for point in np.argwhere(result["hard"]))

    # Check forwards with Z 3 (l 3, m 1) and entries (0, 0, 0, 0), (1, 0, 1, 0), (0, 2, 2, 0)
    words = tiny_words(3, 3, 1, [(0, 0, 0, 0), (1, 0, 1, 0), (0, 2, 2, 0)], {0: 0, 2: 2},
                       {}, {}, 1, [1])
    decoder = Decoder(words)
    decoder.readout = False
    shape = (8, COLS, LANES)
    hard = ones(shape, (0, 0, 0), (0, 0, 1), (1, 0, 1), (3, 0, 2), (1, 2, 2), (2, 2, 0))
    hard[4, 0, :3] = 1
    hard[7, 0, :3] = 1
    syndrome = ones((8, 2, LANES), (0, 0, 0), (2, 0, 1), (2, 0, 2), (0, 1, 0), (0, 1, 2))
    syndrome[5, 0, :3] = 1
    expect("forward, window 1 of the memory basis",
           decoder.forward(0, 1, 40, syndrome, hard)[:, :3].tolist(), [[1, 0, 1], [0, 0, 0]])
    expect("forward, window 0 of the memory basis",
           decoder.forward(0, 0, 40, syndrome, hard)[:, :3].tolist(), [[1, 0, 1], [0, 0, 0]])
    expect("forward, window 0 of the other basis",
           decoder.forward(1, 0, 40, syndrome, hard)[:, :3].tolist(), [[1, 1, 1], [0, 0, 0]])

    # Check scores with Z 2 (l 1, m 2), one entry (0, 0, 0, 1) and prior 5
    def single_edge(strengths, leg_limit, caps, lanes):
        decoder = Decoder(tiny_words(2, 1, 2, [(0, 0, 0, 1)], {0: 0},
                                     {(0, 0): 5, (0, 1): 5}, strengths, leg_limit, caps))
        syndrome = np.zeros((8, 2, LANES), dtype=np.int64)
        syndrome[1, 0, list(lanes)] = 1
        return decoder, syndrome

    negative = {(0, 0, 0): -8, (0, 0, 1): -8}
    decoder, syndrome = single_edge(negative, 2, [1, 1], [0])
    result = decoder.window(0, 1, 8, 40, syndrome)
    expect("scores with a negative restart", result["scores"], [1, 16])
    expect("committed leg with a negative restart", result["committed_leg"], 0)
    expect("committed decision with a negative restart", hard_bits(result), [(1, 0, 1)])

    decoder, syndrome = single_edge({}, 2, [1, 1], [0])
    result = decoder.window(0, 1, 8, 40, syndrome)
    expect("scores on a tie", result["scores"], [1, 1])
    expect("committed leg on a tie", result["committed_leg"], 0)

    mixed = {(0, 0, 0): 7, (1, 0, 0): -8, (1, 0, 1): -8}
    decoder, syndrome = single_edge(mixed, 3, [1, 1, 1], [0, 1])
    result = decoder.window(0, 1, 8, 40, syndrome)
    expect("scores with a better second leg", result["scores"], [2, 1, 16])
    expect("committed leg with a better second leg", result["committed_leg"], 1)
    expect("committed decision with a better second leg", hard_bits(result),
           [(1, 0, 0), (1, 0, 1)])

    # Check leg classes under cuts
    decoder, syndrome = single_edge(mixed, 3, [1, 1, 1], [0, 1])
    decoder.cuts[(0, 1)] = ("watermark", 2, 2)
    result = decoder.window(0, 1, 8, 40, syndrome)
    expect("leg ends with a cut on the cap", result["leg_ends"], ["completed", "completed"])
    expect("committed leg with a cut on the cap", result["committed_leg"], 1)

    decoder, syndrome = single_edge(negative, 2, [1, 3], [0])
    decoder.cuts[(0, 1)] = ("deadline", 2, 2)
    result = decoder.window(0, 1, 8, 40, syndrome)
    expect("leg ends with a cut restart leg", result["leg_ends"], ["completed", "cut"])
    expect("committed decision with a cut restart leg", hard_bits(result), [(1, 0, 1)])

    decoder, syndrome = single_edge(negative, 2, [1, 3], [0])
    decoder.cuts[(0, 1)] = ("watermark", 1, 2)
    result = decoder.window(0, 1, 8, 40, syndrome)
    expect("leg ends with a restart cut after injection", result["leg_ends"],
           ["completed", "cut"])
    expect("committed decision with a restart cut after injection", hard_bits(result),
           [(1, 0, 1)])

    decoder, syndrome = single_edge({}, 1, [3], [0])
    decoder.cuts[(0, 1)] = ("deadline", 1, 1)
    result = decoder.window(0, 1, 8, 40, syndrome)
    expect("committed leg with leg 0 cut", result["committed_leg"], None)
    expect("committed decision with leg 0 cut", hard_bits(result), [(1, 0, 1)])

    # Check forwards over a stream. Prior 63 leaves the detectors unexplained after one
    # iteration, so windows 0 and 1 forward.
    def stream(prior, caps):
        decoder = Decoder(tiny_words(2, 1, 2, [(0, 0, 0, 1)], {0: 0},
                                     {(0, 0): prior, (0, 1): prior}, {}, 1, caps))
        decoder.readout = False
        raw = [[(1, 0)] + [(2, 0)] * 8, [(0, 0)] * 9]
        return [decoder.decode(basis, raw[basis], 8) for basis in range(2)]

    results = stream(63, [1])
    x = results[0]
    expect("stream scores", [result["scores"] for result in x], [[3], [1], [1]])
    expect("stream forwards", [result["forwarded"] for result in x], [True, True, False])
    expect("stream residual of window 0", x[0]["forward"][:, :2].tolist(), [[0, 1], [0, 0]])
    expect("stream syndrome of window 1", x[1]["syndrome"][:, 0, :2].tolist(),
           [[0, 1]] + [[0, 0]] * 7)
    expect("stream syndrome of window 2", x[2]["syndrome"][:, 0, :2].tolist(),
           [[0, 1]] + [[0, 0]] * 7)
    expect("stream skips in the other basis", [result["skipped"] for result in results[1]],
           [True, True, True])

    results = stream(5, [3])
    x = results[0]
    expect("converged stream", [(result["solutions"], result["forwarded"], result["skipped"])
                                for result in x],
           [(1, False, False), (0, False, True), (0, False, True)])

    # Check the copy content: round 0 and rounds that one window lacks are not shared
    decoder = Decoder(correlated_words({(0, 0): 5, (0, 1): 5}, {(0, 0): 5, (0, 1): 5}, 1))
    sender = dict(held=8, skipped=False, hard=ones(shape, (0, 0, 1), (2, 0, 1), (2, 2, 1)))
    content = decoder.copy(0, 0, {0: sender, 1: dict(held=3)})
    expect("copy of shared paired rounds", [tuple(int(x) for x in point)
                                            for point in np.argwhere(content)], [(2, 0, 1)])
    expect("token when no shared round holds a bit",
           decoder.copy(0, 0, {0: sender, 1: dict(held=2)}), None)

    # Check phase 2 on one detector event in round 1 of both bases. Phase 1 of X takes
    # column 0 and phase 1 of Z column 1, and each copy makes the other column free.
    def pair_stream(lambda1):
        words = correlated_words({(0, 0): 5, (0, 1): 5, (1, 0): 6, (1, 1): 6},
                                 {(0, 0): 6, (0, 1): 6, (1, 0): 5, (1, 1): 5}, lambda1)
        decoder = Decoder(words)
        decoder.readout = False
        raw = [(0, 0)] + [(1, 0)] * 8
        return decoder, decoder.decode_pair([raw, raw], [8, 8])

    decoder, results = pair_stream(0)
    x, z = results[0][0], results[1][0]
    expect("phase 2 commits a lower weight", (x["correlated"], x["phase2"]["w1"],
                                              x["phase2"]["w2"]), (True, 5, 0))
    expect("phase-2 decision of X", hard_bits(x), [(1, 1, 1)])
    expect("phase-2 decision of Z", hard_bits(z), [(1, 0, 0)])
    expect("counts with phase 2", (x["iterations"], x["legs"], x["solutions"]), (4, 2, 2))
    status = decoder.frames(0, x, 0, 1)[0][1]
    expect("CORRELATED and converged bits", (status >> 10 & 1, status >> 25 & 1), (1, 1))
    expect("later windows skipped", [result.get("no_phase2") for result in results[0][1:]],
           ["skipped", "skipped"])

    decoder, results = pair_stream(6)
    x = results[0][0]
    expect("phase 2 on a tie keeps D1", (x["correlated"], x["phase2"]["converged"],
                                        x["phase2"]["w1"], x["phase2"]["w2"]), (False, True, 5, 5))
    expect("D1 kept on a tie", hard_bits(x), [(1, 0, 0)])
    status = decoder.frames(0, x, 0, 1)[0][1]
    expect("CORRELATED clear on a tie", status >> 10 & 1, 0)

    print(f"selftest: {failures} failed", flush=True)
    return failures


def main():
    parser = argparse.ArgumentParser(description="Decode one case and write the expected frames")
    parser.add_argument("case_dir", nargs="?")
    parser.add_argument("--out")
    parser.add_argument("--debug", type=int, default=0)
    parser.add_argument("--esc", type=int, default=1)
    parser.add_argument("--cut", type=parse_cut, action="append", default=[],
                        help="BASIS,WINDOW,watermark|deadline,ITERATIONS,LEGS")
    parser.add_argument("--selftest", action="store_true")
    args = parser.parse_args()
    if args.selftest:
        sys.exit(1 if selftest() else 0)
    if not args.case_dir or not args.out:
        parser.error("case_dir and --out are needed")
    words = kao_image.read_hex(f"{args.case_dir}/image.hex")
    decoder = Decoder(words)
    decoder.cuts = dict(args.cut)
    raw, last, stopped = read_rounds(f"{args.case_dir}/rounds.txt")
    decoder.readout = not stopped
    lines = [f"image 0 0"]
    failures = 0
    both = decoder.decode_pair(raw, last)
    for basis in range(2):
        results = both[basis]
        lines.append(f"windows {basis} {len(results)}")
        frame_total = 0
        for result in results:
            for kind, value in decoder.frames(basis, result, args.debug, args.esc):
                lines.append(f"beat {basis} {kind} {value:08x}")
                if kind == 1:
                    frame_total ^= value & 0xFFFF
            lines.append(f"natural {basis} {result['k']} {result['iterations']} {result['legs']} "
                         f"{result['solutions']}")
            if not result["skipped"] and result["solutions"] == 0:
                lines.append(f"record {basis} {result['k']} " + " ".join(
                    f"{word:016x}" for word in decoder.record(basis, result, args.esc)))
            if result["forwarded"]:
                lines.append(f"forward {basis} {result['k']} "
                             f"{lane_word(result['forward'][0]):016x} "
                             f"{lane_word(result['forward'][1]):016x}")
            print(f"basis {basis} window {result['k']}: iterations {result['iterations']} "
                  f"legs {result['legs']} solutions {result['solutions']} "
                  f"forwarded {int(result['forwarded'])}", flush=True)
            if not result["skipped"] and result["solutions"] == 0:
                scores = " ".join("-" if score is None else str(score)
                                  for score in result["scores"])
                committed = ("final posterior" if result["committed_leg"] is None
                             else f"leg {result['committed_leg']}")
                print(f"basis {basis} window {result['k']}: leg scores {scores}, "
                      f"commits {committed}")
            if decoder.corr_mode:
                print(f"basis {basis} window {result['k']}: {phase2_summary(result)}")
            if result["extra_flips"]:
                leg, iteration, lanes = result["extra_flips"][0]
                print(f"flip_after_converge basis {basis} window {result['k']}: "
                      f"{len(result['extra_flips'])} converged legs flip, first in leg {leg} "
                      f"after iteration {iteration} ({lanes} lanes)")

        # Summarize the basis and what follows each forward
        unconverged = sum(1 for result in results
                          if not result["skipped"] and result["solutions"] == 0)
        forwarded = [result["k"] for result in results if result["forwarded"]]
        print(f"basis {basis}: {len(results)} windows, {unconverged} unconverged, "
              f"{len(forwarded)} forwarded")
        for k in forwarded:
            after = results[k + 1]
            state = ("skipped" if after["skipped"]
                     else "converged" if after["solutions"] else "unconverged")
            print(f"basis {basis}: window {k + 1} after the forward of window {k} is {state}")
        if basis == decoder.memory:
            truth = 0
            with open(f"{args.case_dir}/faults.txt") as handle:
                for line in handle:
                    if line.startswith("//"):
                        continue
                    fields = line.split()
                    if int(fields[1]) == basis:
                        truth ^= int(fields[2], 16)
            failures = int(truth != frame_total)
            print(f"memory basis {basis}: decoded observable flips {frame_total:04x}, "
                  f"true {truth:04x}, logical failure {failures}")
    events = decoder.events
    print(f"events: {events['layers']} layers, {events['lanes']} lanes, {events['ties']} ties "
          f"({events['ties_below_max']} below 31)")
    print(f"events: {events['q_saturated']} q saturated, {events['q_at_max']} q at 127, "
          f"{events['q_clipped']} q clipped, {events['post_saturated']} posteriors saturated")
    with open(args.out, "w") as handle:
        handle.write(f"// kao_decode.py {args.case_dir} --debug {args.debug} --esc {args.esc}\n")
        handle.write("\n".join(lines) + "\n")
    sys.exit(0)


if __name__ == "__main__":
    main()
