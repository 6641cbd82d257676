#!/usr/bin/env python3
"""Compare the SystemVerilog model against kao_decode.py on the committed cases."""

import argparse
import concurrent.futures
import os
import subprocess
import sys

import kao_decode
import kao_image

HERE = os.path.dirname(os.path.abspath(__file__))
CASES_DIR = os.path.normpath(os.path.join(HERE, "..", "tests", "cases"))
MODELS = ("sv", "py")
ONE_SIDED = {"sv": set(), "py": {"forward"}}


def content(path):
    with open(path) as handle:
        return [line.strip() for line in handle if line.strip() and not line.startswith("//")]


def hook_lines(text):
    return sorted(line.strip() for line in text.splitlines()
                  if line.startswith("events:") or line.startswith("flip_after_converge"))


def parse(lines):
    """Windows of both bases in output order, with status, decisions, record and forward."""
    windows = [[], []]
    for line in lines:
        fields = line.split()
        if fields[0] == "beat":
            basis, kind, value = int(fields[1]), int(fields[2]), int(fields[3], 16)
            if kind == 0:
                windows[basis].append(dict(status=value, rounds=[], record=None, forward=None))
            elif kind == 1:
                windows[basis][-1]["rounds"].append([value])
            else:
                windows[basis][-1]["rounds"][-1].append(value)
        elif fields[0] in ("record", "forward"):
            basis, k = int(fields[1]), int(fields[2])
            if len(windows[basis]) != k + 1:
                raise ValueError(f"{fields[0]} of window {k} of basis {basis} out of place")
            words = [int(word, 16) for word in fields[3:]]
            windows[basis][-1][fields[0]] = words if fields[0] == "record" else tuple(words)
    return windows


def unconverged(window):
    return bool(window["status"] >> 26 & 1)


def final(window):
    return bool(window["status"] >> 30 & 1)


def skipped(window):
    return bool(window["status"] >> 29 & 1)


# Unpack the committed fault bits of each round by column
def decision(window):
    rounds = []
    for beats in window["rounds"]:
        if len(beats) != 25:
            raise ValueError("a round beat without its 24 correction beats")
        bits = 0
        for n, word in enumerate(beats[1:]):
            bits |= word << (32 * n)
        rounds.append([(bits >> (64 * j)) & ((1 << 64) - 1) for j in range(kao_decode.COLS)])
    return rounds


# Unpack the patched detectors of each window round by row
def record_syndrome(window):
    words = window["record"]
    return [[words[1 + 2 * q], words[2 + 2 * q]] for q in range(8)]


def lane_of(model, entry, c):
    return (((c // model.m + entry["a"]) % model.l) * model.m
            + (c % model.m + entry["b"]) % model.m)


def residual(decoder, basis, k, syndrome, hard):
    model = decoder.bases[basis]
    words = [0, 0]
    for row in range(2):
        if model.beats[row] == 0:
            continue
        for q in range(4):
            if 4 * k + q == 0 and (basis != decoder.memory or not (model.row_mask >> row) & 1):
                continue
            for c in range(model.z):
                bit = syndrome[q][row] >> c & 1
                for entry in model.entries:
                    if entry["row"] == row and q - entry["o"] >= 0:
                        bit ^= hard[q - entry["o"]][entry["j"]] >> lane_of(model, entry, c) & 1
                words[row] ^= bit << c
    return words


def patch(decoder, basis, hard):
    model = decoder.bases[basis]
    words = [0, 0]
    for entry in model.entries:
        if entry["o"] == 1:
            for c in range(model.z):
                words[entry["row"]] ^= (hard[3][entry["j"]] >> lane_of(model, entry, c) & 1) << c
    return words


def forwards(decoder, windows):
    """Residual of every forwarding window and the problems found in the next window."""
    found = [{}, {}]
    problems = []
    for basis in range(2):
        for k, window in enumerate(windows[basis]):
            if not unconverged(window) or final(window):
                continue
            if window["record"] is None or k + 1 >= len(windows[basis]):
                problems.append(f"basis {basis} window {k}: no record or no next window")
                continue
            hard = decision(window)
            syndrome = record_syndrome(window)
            words = residual(decoder, basis, k, syndrome, hard)
            found[basis][k] = words
            if window["forward"] is not None and list(window["forward"]) != words:
                problems.append(f"basis {basis} window {k}: printed forward "
                                f"{window['forward'][0]:016x} {window['forward'][1]:016x}, "
                                f"formed from the output {words[0]:016x} {words[1]:016x}")

            # Round 0 of the next window is the raw detector, the patch and the forward
            after = windows[basis][k + 1]
            fixes = patch(decoder, basis, hard)
            expected = [syndrome[4][row] ^ fixes[row] ^ words[row] for row in range(2)]
            if after["record"] is not None:
                seen = record_syndrome(after)[0]
                if seen != expected:
                    problems.append(f"basis {basis} window {k + 1}: round 0 syndrome "
                                    f"{seen[0]:016x} {seen[1]:016x}, expected "
                                    f"{expected[0]:016x} {expected[1]:016x}")
            elif skipped(after) and (any(expected) or any(any(syndrome[q]) for q in (5, 6, 7))):
                problems.append(f"basis {basis} window {k + 1}: skipped with a nonzero "
                                f"syndrome after the forward")
    return found, problems


def status_problems(decoder, windows):
    """Check the index and CORRELATED fields of every status beat and record header."""
    problems = []
    for basis in range(2):
        for k, window in enumerate(windows[basis]):
            status = window["status"]
            correlated = status >> 10 & 1
            where = f"basis {basis} window {k}"
            if status & 0x3FF != k % 1024:
                problems.append(f"{where}: status index {status & 0x3FF}")
            if correlated and not decoder.corr_mode:
                problems.append(f"{where}: CORRELATED with the mode clear")
            if correlated and not (status >> 25 & 1 or status >> 11 & 1):
                problems.append(f"{where}: CORRELATED on a window that is not converged")
            if window["record"] is not None:
                header = window["record"][0]
                if header >> 56 & 1 != correlated or header & 0x3FFF != k:
                    problems.append(f"{where}: record header {header:016x} against status "
                                    f"{status:08x}")
    return problems


def compare_case(name, decoder, outputs, notes):
    """List the differences between the two model outputs of one case."""
    problems = []

    # Compare line by line every kind that both models print. Only the NumPy decoder
    # prints its forwards, which are checked below against the residual of the output.
    kinds = [set(line.split()[0] for line in outputs[model]) for model in MODELS]
    common = kinds[0] & kinds[1]
    for model, own in zip(MODELS, kinds):
        if own - common:
            notes.append(f"case {name}: only {model} prints {', '.join(sorted(own - common))}")
        if own - common - ONE_SIDED[model]:
            problems.append(f"only {model} prints {', '.join(sorted(own - common))}")
    lines = [[line for line in outputs[model] if line.split()[0] in common] for model in MODELS]
    mismatch = next((n for n, (a, b) in enumerate(zip(*lines)) if a != b), None)
    if mismatch is None and len(lines[0]) != len(lines[1]):
        mismatch = min(len(lines[0]), len(lines[1]))
    if mismatch is not None:
        texts = [lines[m][mismatch] if mismatch < len(lines[m]) else "<end>" for m in range(2)]
        problems.append(f"outputs differ at line {mismatch}:\n    sv: {texts[0][:160]}"
                        f"\n    py: {texts[1][:160]}")

    # Compare the committed decision of every window
    windows = {model: parse(outputs[model]) for model in MODELS}
    for basis in range(2):
        pairs = zip(windows["sv"][basis], windows["py"][basis])
        for k, (sv_window, py_window) in enumerate(pairs):
            sv_hard = decision(sv_window)
            py_hard = decision(py_window)
            if sv_hard != py_hard:
                rounds = [q for q in range(max(len(sv_hard), len(py_hard)))
                          if q >= len(sv_hard) or q >= len(py_hard) or sv_hard[q] != py_hard[q]]
                problems.append(f"basis {basis} window {k}: committed decisions differ in "
                                f"window rounds {rounds}")

    # Form the forward from each output and check it against the next window
    residuals = {}
    for model in MODELS:
        residuals[model], found = forwards(decoder, windows[model])
        problems += [f"{model} {text}" for text in found]
        problems += [f"{model} {text}" for text in status_problems(decoder, windows[model])]
        counts = [(len(windows[model][basis]), sum(map(unconverged, windows[model][basis])),
                   len(residuals[model][basis])) for basis in range(2)]
        notes.append(f"case {name}: {model} windows/unconverged/forwarded X {counts[0][0]}/"
                     f"{counts[0][1]}/{counts[0][2]}, Z {counts[1][0]}/{counts[1][1]}/"
                     f"{counts[1][2]}")
    for basis in range(2):
        for k in sorted(set(residuals["sv"][basis]) | set(residuals["py"][basis])):
            sv_words = residuals["sv"][basis].get(k)
            py_words = residuals["py"][basis].get(k)
            if sv_words != py_words:
                shown = ["none" if words is None else f"{words[0]:016x} {words[1]:016x}"
                         for words in (sv_words, py_words)]
                problems.append(f"basis {basis} window {k}: forward sv {shown[0]}, "
                                f"py {shown[1]}")
    return problems


def check_rounds_case(runner, work, name):
    """Run both models on one case with rounds and return its verdict and report lines."""
    case_dir = os.path.join(CASES_DIR, name)
    paths = {model: os.path.join(work, f"{name}.{model}.txt") for model in MODELS}
    lines = []
    for stale in paths.values():
        if os.path.exists(stale):
            os.remove(stale)

    # Run both models with the correction beats on
    run = subprocess.run([runner, f"+image={case_dir}/image.hex",
                          f"+rounds={case_dir}/rounds.txt", f"+out={paths['sv']}",
                          "+debug=1"], capture_output=True, text=True)
    if run.returncode or "PASS kao_model_run" not in run.stdout:
        lines.append(f"FAIL {name}: SystemVerilog model run failed\n{run.stdout}{run.stderr}")
        return False, lines
    sv_hooks = hook_lines(run.stdout)
    run = subprocess.run([sys.executable, os.path.join(HERE, "kao_decode.py"), case_dir,
                          "--out", paths["py"], "--debug", "1"],
                         capture_output=True, text=True)
    if run.returncode:
        lines.append(f"FAIL {name}: kao_decode.py failed\n{run.stdout}{run.stderr}")
        return False, lines
    py_hooks = hook_lines(run.stdout)

    # Check the event counts and flips after convergence, then the outputs
    problems = []
    if sv_hooks != py_hooks or len(sv_hooks) < 2:
        problems.append("model hooks differ:\n    sv: " + " | ".join(sv_hooks)
                        + "\n    py: " + " | ".join(py_hooks))
    decoder = kao_decode.Decoder(kao_image.read_hex(f"{case_dir}/image.hex"))
    outputs = {model: content(path) for model, path in paths.items()}
    try:
        problems += compare_case(name, decoder, outputs, lines)
    except (ValueError, IndexError) as error:
        problems.append(f"output cannot be read: {error}")

    # Fail a case that gives no beats, which would otherwise agree trivially
    beats = sum(1 for line in outputs["sv"] if line.startswith("beat"))
    if beats == 0:
        problems.append("no beats to compare")
    if problems:
        lines.append(f"FAIL {name}: {len(problems)} differences")
        lines += [f"  {text}" for text in problems]
        return False, lines
    records = sum(1 for line in outputs["sv"] if line.startswith("record"))
    lines.append(f"PASS {name}: {beats} beats, {records} records, the forwards and "
                 f"{len(sv_hooks)} hook lines agree")
    return True, lines


def check_image_case(runner, work, name):
    """Check the model's verdict on one faulty image against the generator's expectation."""
    case_dir = os.path.join(CASES_DIR, name)
    expect = {}
    with open(os.path.join(case_dir, "case.txt")) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 2:
                expect[fields[0]] = fields[1]
    sv_out = os.path.join(work, f"{name}.sv.txt")
    if os.path.exists(sv_out):
        os.remove(sv_out)
    subprocess.run([runner, f"+image={case_dir}/image.hex", "+rounds=/dev/null",
                    f"+out={sv_out}"], capture_output=True, text=True)
    got = content(sv_out) if os.path.exists(sv_out) else ["<no output>"]
    wanted = f"image {expect['expect_code']} {expect['expect_index']}"
    if got and got[0] == wanted:
        return True, [f"PASS {name}: {wanted}"]
    return False, [f"FAIL {name}: model says {got[0] if got else '<empty>'}, expected {wanted}"]


def main():
    parser = argparse.ArgumentParser(description="Cross-check the two decoder models")
    parser.add_argument("runner", help="built kao_model_run binary")
    parser.add_argument("--work", required=True, help="folder for the outputs")
    parser.add_argument("--case", action="append")
    parser.add_argument("--jobs", type=int, default=1, help="cases checked at a time")
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)
    runner = os.path.abspath(args.runner)
    work = os.path.abspath(args.work)

    # Take the cases with rounds, then the faulty images unless cases are named
    names = args.case or sorted(name for name in os.listdir(CASES_DIR)
                                if os.path.exists(os.path.join(CASES_DIR, name, "rounds.txt")))
    checks = [(check_rounds_case, name) for name in names]
    if not args.case:
        checks += [(check_image_case, name) for name in sorted(os.listdir(CASES_DIR))
                   if not os.path.exists(os.path.join(CASES_DIR, name, "rounds.txt"))]
    print(f"checking {len(checks)} cases, {args.jobs} at a time", flush=True)

    # Report each case in order as soon as it and the cases before it are done
    passed = 0
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(check, runner, work, name) for check, name in checks]
        for future in futures:
            ok, lines = future.result()
            print("\n".join(lines), flush=True)
            if ok:
                passed += 1
            else:
                failed += 1
    print(f"{passed} passed, {failed} failed")
    if passed == 0:
        print("FAIL check_model: no case compared")
    sys.exit(1 if failed or passed == 0 else 0)


if __name__ == "__main__":
    main()
