#!/usr/bin/env python3
"""Correlated-mode case for the gate-level run"""

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "dv", "py"))

import gen_cases  # noqa: E402
import kao_decode  # noqa: E402
import kao_image  # noqa: E402
import kao_stim  # noqa: E402

# Seeds of Y-correlated streams on which at least one window of a case commits its phase-2
# decision at a phase-2 cap of 10, found by a search with the bit-exact model. A case with
# several blocks gives block b the stream of the seed that kao_stim.py draws from this seed
# and b, and every block must commit one.
# The seed of lanes1_b2 also keeps the long windows of the two blocks in different rounds and
# out of the last two windows of each basis. The budget of a window is 160 cycles shorter with
# two blocks running, and the model does not predict the deadline cuts that other seeds
# (57 and 217) gave on the RTL.
STREAM_SEEDS = {"lanes1": 362, "lanes1_b2": 801}


def fail(text):
    sys.exit(f"corr: FAIL {text}")


def main():
    parser = argparse.ArgumentParser(description="Write a case of a reduced-lane gate case "
                                     "with correlated mode set")
    parser.add_argument("--case", required=True)
    parser.add_argument("--cap", type=int, required=True)
    parser.add_argument("--seed", type=int)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if not 1 <= args.cap <= 63:
        fail(f"phase-2 cap {args.cap} is not 1 to 63")
    seed = args.seed if args.seed is not None else STREAM_SEEDS.get(args.case)
    if seed is None:
        fail(f"no stream seed for case {args.case} in STREAM_SEEDS")
    case = gen_cases.build_cases().get(args.case)
    if case is None or case.get("kind") in ("bad", "bad_entries"):
        fail(f"{args.case} is not a decoded case of gen_cases.py")

    # Rebuild the image of the case and compare it with the committed one
    image = gen_cases.make_image(case)
    committed = kao_image.read_hex(os.path.join(gen_cases.CASES_DIR, args.case, "image.hex"))
    if kao_image.build(image, case.get("layout", "given")) != committed:
        fail(f"gen_cases.py no longer builds the committed image of {args.case}")
    print(f"corr: image of {args.case} rebuilt, equal to the committed image", flush=True)

    # Pair every column that both bases use with the same column, and set the mode
    # The image builder then writes Lambda1 of every paired column.
    common = sorted(image.bases[0].used_cols & image.bases[1].used_cols)
    if not common:
        fail(f"the bases of {args.case} share no column to pair")
    for model in image.bases:
        for j in common:
            model.partner[j] = j
    image.corr_mode = 1
    image.corr_cap = args.cap
    words = kao_image.build(image, case.get("layout", "given"))
    found = kao_image.check(words)
    if found != (0, 0):
        names = {code: name for name, code in kao_image.CODES.items()}
        fail(f"image with correlated mode fails the check with {names.get(found[0], found[0])} "
             f"at word {found[1]}")
    print(f"corr: columns {','.join(map(str, common))} paired, phase-2 cap {args.cap}", flush=True)

    # Draw a Y-correlated stream for every block
    os.makedirs(args.out, exist_ok=True)
    header = f"kao_gate_corr.py --case {args.case} --cap {args.cap} --seed {seed}, generated"
    kao_image.write_hex(os.path.join(args.out, "image.hex"), words, header)
    blocks = case.get("blocks", 1)
    seeds = [kao_stim.block_seed(seed, block) for block in range(blocks)] if "blocks" in case \
        else [seed]
    counts = []
    for block, block_seed in enumerate(seeds):
        folder = os.path.join(args.out, f"block{block}")
        os.makedirs(folder, exist_ok=True)
        block_header = f"{header} (block {block}, seed {block_seed})"
        experiment = kao_stim.Experiment(image, case["rounds"], case["readout"], block_seed,
                                         correlated=True)
        kao_image.write_hex(os.path.join(folder, "image.hex"), words, block_header)
        experiment.write(os.path.join(folder, "rounds.txt"), os.path.join(folder, "faults.txt"),
                         block_header)

        # Decode it with the model and require a committed phase 2
        decoder = kao_decode.Decoder(words)
        raw, last, stopped = kao_decode.read_rounds(os.path.join(folder, "rounds.txt"))
        decoder.readout = not stopped
        results = decoder.decode_pair(raw, last)
        legs = wins = unconverged = 0
        for basis in (0, 1):
            for result in results[basis]:
                print(f"corr: block {block} basis {basis} window {result['k']}: iterations "
                      f"{result['iterations']}, {kao_decode.phase2_summary(result)}", flush=True)
                legs += result["phase2"] is not None
                wins += bool(result.get("correlated"))
                unconverged += not result["skipped"] and result["solutions"] == 0
        print(f"corr: block {block}: {legs} phase-2 legs, {wins} windows CORRELATED, "
              f"{unconverged} unconverged", flush=True)
        with open(os.path.join(folder, "counts.txt"), "w") as handle:
            handle.write(f"// {block_header}\ncorr_legs {legs}\ncorr_wins {wins}\n")
        counts.append((block_seed, legs, wins))

    with open(os.path.join(args.out, "case.txt"), "w") as handle:
        handle.write("\n".join([
            f"// {header}",
            f"name {args.case}_corr",
            f"base_case {args.case}",
            f"seed {seed}",
            f"blocks {blocks}",
            "corr_mode 1",
            f"corr_cap {args.cap}",
            f"pairs {','.join(map(str, common))}",
            "noise y_correlated",
        ] + [f"block {block} seed {block_seed} corr_legs {legs} corr_wins {wins}"
             for block, (block_seed, legs, wins) in enumerate(counts)]) + "\n")
    lacking = [block for block, (_, _, wins) in enumerate(counts) if wins == 0]
    if lacking:
        fail(f"block {','.join(map(str, lacking))}: no window commits a phase-2 decision at cap "
             f"{args.cap} with seed {seed}")
    print("corr: case written", flush=True)

if __name__ == "__main__":
    main()
