#!/usr/bin/env python3
"""Customer target measurements"""

import argparse
import concurrent.futures
import math
import os
import re
import shutil
import subprocess
import sys
import threading
import time

import gen_cases
import kao_dem
import kao_float
import kao_image
import kao_stim

Z95 = 1.959963984540054
ROUND_CYCLES = 533

# Customer figures
LATENCY_TYPICAL = 2132
LATENCY_FRACTION = 0.999
LATENCY_LIMIT = 4264
ENGINE_FRACTION_LIMIT = 0.25
SRAM_PER_ROUND_LIMIT = 2000
ROUNDS_PER_FIGURE = 20000
MIN_EXPERIMENT_ROUNDS = 2500

# Port latency and CNT_MAX_LATENCY may differ by the frame path between commit and TLAST
COUNTER_TOLERANCE = 32

HERE = os.path.dirname(os.path.abspath(__file__))


def wilson(failures, trials, z=Z95):
    """Wilson score interval of a binomial proportion."""
    if trials == 0:
        return 0.0, 1.0
    phat = failures / trials
    denominator = 1.0 + z * z / trials
    centre = (phat + z * z / (2 * trials)) / denominator
    half = z * math.sqrt(phat * (1.0 - phat) / trials + z * z / (4 * trials * trials)) / denominator
    return max(0.0, centre - half), min(1.0, centre + half)


class Plan:
    """One experiment from RUN to STOP with its named seed."""

    def __init__(self, group, code, memory, p, rounds, seed, with_float):
        self.group = group
        self.code = code
        self.memory = memory
        self.p = p
        self.rounds = rounds
        self.seed = seed
        self.with_float = with_float
        self.name = f"{group}_{code}_{'xz'[memory]}_{seed}"


def make_plan(codes, rounds, count):
    """Experiments of every figure: count per code and memory basis at each noise rate."""
    plans = []
    for group, p, base, with_float in (("p3", 0.003, 3000, True), ("p1", 0.001, 1000, False)):
        for code_index, code in enumerate(codes):
            for memory in (0, 1):
                for index in range(count):
                    seed = base + 100 * (2 * code_index + memory) + index + 1
                    plans.append(Plan(group, code, memory, p, rounds, seed, with_float))
    return plans


def observable_count(code_name, basis):
    code = kao_dem.kao_codes.CODES[code_name]()
    return min(16, len(code.observables(basis)))


# Stimulus, truth and the floating-point decoding of one experiment
def prepare(plan, folder):
    os.makedirs(folder, exist_ok=True)
    image, _ = kao_dem.css_image(plan.code, plan.memory, plan.p, plan.seed,
                                 **gen_cases.DEFAULT_PARAMS)
    words = kao_image.build(image)
    experiment = kao_stim.Experiment(image, plan.rounds, True, plan.seed + 1)
    header = (f"kao_targets.py {plan.name}: {plan.code}, memory basis {plan.memory}, "
              f"p {plan.p}, {plan.rounds} rounds, image seed {plan.seed}, fault seed {plan.seed + 1}")
    kao_image.write_hex(os.path.join(folder, "image.hex"), words, header)
    experiment.write(os.path.join(folder, "rounds.txt"), os.path.join(folder, "faults.txt"), header)

    # Write the true observable flips of every round
    with open(os.path.join(folder, "truth.txt"), "w") as handle:
        handle.write(f"// {header}\n")
        for basis in (0, 1):
            for round_number, flips in enumerate(experiment.observable_flips(basis)):
                handle.write(f"truth {basis} {round_number} {flips:04x}\n")
    print(f"{plan.name}: stimulus written, last rounds {experiment.last}", flush=True)
    if not plan.with_float:
        return

    # Decode both bases in floating point on the same samples
    priors = [kao_float.real_priors(model) for model in image.bases]
    decoder = kao_float.FloatDecoder(words, priors)
    with open(os.path.join(folder, "float.tmp"), "w") as handle:
        handle.write(f"// {header}\n")
        for basis in (0, 1):
            start = time.time()
            results = decoder.decode(basis, experiment.raw[basis], experiment.last[basis])
            model = decoder.bases[basis]
            for result in results:
                k = result["k"]
                handle.write(f"window {basis} {k} {result['iterations']} {result['legs']} "
                             f"{result['solutions']} {int(result['skipped'])}\n")
                for q in range(min(4, result["held"])):
                    committed = result["hard"][q, :, :model.z].astype(bool)
                    frame = 0
                    for value in model.obs[:, :model.z][committed]:
                        frame ^= int(value)
                    handle.write(f"frame {basis} {k} {4 * k + q} {frame:04x}\n")
            print(f"{plan.name}: float basis {basis}, {len(results)} windows, "
                  f"{sum(r['iterations'] for r in results)} iterations, "
                  f"{time.time() - start:.0f} s", flush=True)
        handle.write("end\n")
    os.replace(os.path.join(folder, "float.tmp"), os.path.join(folder, "float.txt"))


# Readers
def read_truth(path):
    truth = {0: {}, 1: {}}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields and fields[0] == "truth":
                truth[int(fields[1])][int(fields[2])] = int(fields[3], 16)
    return truth


def read_float(path):
    """Window frames by (basis, k), as {round: flips}."""
    frames = {}
    complete = False
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "window":
                frames[(int(fields[1]), int(fields[2]))] = {}
            elif fields[0] == "frame":
                frames[(int(fields[1]), int(fields[2]))][int(fields[3])] = int(fields[4], 16)
            elif fields[0] == "end":
                complete = True
    if not complete:
        raise ValueError(f"{path} has no end line")
    return frames


class HardwareRun:
    """Observations written by the targets test."""

    def __init__(self, path):
        self.counters = {}
        self.windows = []
        self.frames = {}
        self.last = {}
        self.values = {}
        complete = False
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                fields = line.split()
                if not fields:
                    continue
                kind = fields[0]
                if kind == "counter":
                    self.counters[fields[1]] = int(fields[2])
                elif kind == "window":
                    basis, k = int(fields[1]), int(fields[2])
                    self.windows.append(dict(basis=basis, k=k, latency=int(fields[3]),
                                             block_latency=int(fields[4]),
                                             status=int(fields[5], 16)))
                    self.frames[(basis, k)] = {}
                elif kind == "frame":
                    data = int(fields[3], 16)
                    self.frames[(int(fields[1]), int(fields[2]))][data >> 16] = data & 0xFFFF
                elif kind == "last":
                    self.last[int(fields[1])] = int(fields[2])
                elif kind in ("memory", "rounds", "stalls", "cycles", "mismatches", "errors"):
                    self.values[kind] = int(fields[1])
                elif kind == "end":
                    complete = True
                else:
                    raise ValueError(f"{path}:{number}: unparsed line '{line.strip()}'")
        if not complete:
            raise ValueError(f"{path} has no end line")


# Running
class Runner:
    def __init__(self, args, plans):
        self.args = args
        self.plans = plans
        self.state = {plan.name: "waiting" for plan in plans}
        self.lock = threading.Lock()
        self.done = threading.Event()

    def folder(self, plan):
        return os.path.join(self.args.out, plan.name)

    def set_state(self, plan, text):
        with self.lock:
            self.state[plan.name] = text
        print(f"[{time.strftime('%H:%M:%S')}] {plan.name}: {text}", flush=True)

    def step(self, plan, what, command, log):
        start = time.time()
        with open(log, "w") as handle:
            code = subprocess.call(command, stdout=handle, stderr=subprocess.STDOUT)
        if code != 0:
            self.set_state(plan, f"{what} failed with exit code {code} after "
                                 f"{time.time() - start:.0f} s, see {log}")
            return False
        return True

    def run_one(self, plan):
        folder = self.folder(plan)
        os.makedirs(folder, exist_ok=True)
        self.set_state(plan, "generating stimulus" + (" and float decoding" if plan.with_float
                                                      else ""))
        command = [sys.executable, os.path.join(HERE, "kao_targets.py"), "prepare",
                   "--code", plan.code, "--memory-basis", str(plan.memory), "--p", str(plan.p),
                   "--rounds", str(plan.rounds), "--seed", str(plan.seed), "--group", plan.group,
                   "--out", folder]
        if not plan.with_float:
            command.append("--no-float")
        if not self.step(plan, "stimulus", command, os.path.join(folder, "prepare.log")):
            return False

        # Run the testbench with a watchdog of half again the paced length
        self.set_state(plan, "simulating")
        max_cycles = int(plan.rounds * ROUND_CYCLES * 1.5) + 500000
        command = [self.args.tb, "+test=targets", f"+seed={plan.seed}",
                   f"+max_cycles={max_cycles}", f"+target_case={folder}",
                   f"+target_out={os.path.join(folder, 'hw.txt')}",
                   f"+verilator+seed+{plan.seed}", "+verilator+rand+reset+2"]
        start = time.time()
        log = os.path.join(folder, "run.log")
        self.step(plan, "simulation", command, log)
        with open(log) as handle:
            text = handle.read()
        passed = re.search(r"^PASS targets$", text, re.M) is not None and \
            re.search(r"^FAIL|%Error|%Fatal", text, re.M) is None
        self.set_state(plan, f"simulation {'PASS' if passed else 'FAIL'} after "
                             f"{time.time() - start:.0f} s")
        return passed

    def progress(self):
        while not self.done.wait(self.args.progress):
            lines = []
            with self.lock:
                running = [name for name, text in self.state.items() if text == "simulating"]
            for name in running:
                position = "starting"
                try:
                    with open(os.path.join(self.args.out, name, "run.log")) as handle:
                        for line in handle:
                            if "targets: round" in line:
                                position = line.split("targets: ", 1)[1].strip()
                except OSError:
                    pass
                lines.append(f"{name} {position}")
            with self.lock:
                finished = sum(1 for text in self.state.values()
                               if text.startswith("simulation ") or "failed" in text)
            print(f"[{time.strftime('%H:%M:%S')}] progress: {finished} of {len(self.plans)} "
                  f"experiments finished" + ("; " + ", ".join(lines) if lines else ""), flush=True)

    def run(self):
        monitor = threading.Thread(target=self.progress, daemon=True)
        monitor.start()
        results = {}
        with concurrent.futures.ThreadPoolExecutor(self.args.parallel) as pool:
            futures = {pool.submit(self.run_one, plan): plan for plan in self.plans}
            for future in concurrent.futures.as_completed(futures):
                plan = futures[future]
                try:
                    results[plan.name] = future.result()
                except Exception as error:
                    self.set_state(plan, f"runner error {error}")
                    results[plan.name] = False
        self.done.set()
        return results


# Scoring
class Score:
    def __init__(self):
        self.lines = []
        self.verdicts = []

    def say(self, text=""):
        print(text, flush=True)
        self.lines.append(text)

    def verdict(self, name, ok, figure, target):
        word = "MET" if ok is True else ("MISSED" if ok is False else "NOT MEASURED")
        self.verdicts.append((name, word))
        self.say(f"{name}: {word}. {figure} (target: {target})")


def window_rounds(basis, k, last):
    return range(4 * k, min(4 * k + 3, last) + 1)


def score(args, plans, passed):
    report = Score()
    runs = {}
    broken = []

    # Load every experiment; none is left out
    for plan in plans:
        folder = os.path.join(args.out, plan.name)
        try:
            run = HardwareRun(os.path.join(folder, "hw.txt"))
            if not passed.get(plan.name, False):
                broken.append(f"{plan.name}: testbench did not pass, see {folder}/run.log")
            runs[plan.name] = run
        except (OSError, ValueError) as error:
            broken.append(f"{plan.name}: no usable observations ({error})")
    report.say(f"== targets: {len(plans)} experiments, {len(runs)} with observations, "
               f"{len(broken)} broken")
    for text in broken:
        report.say(f"broken experiment {text}")

    for group, p in (("p3", 0.003), ("p1", 0.001)):
        chosen = [plan for plan in plans if plan.group == group]
        rounds = sum(plan.rounds for plan in chosen)
        report.say()
        kinds = sorted({f"{plan.code} memory {'XZ'[plan.memory]}" for plan in chosen})
        report.say(f"== p = {p * 100:.1f} %: {len(chosen)} experiments, {rounds} rounds "
                   f"({', '.join(kinds)})")
        for plan in chosen:
            run = runs.get(plan.name)
            if run is None:
                report.say(f"{plan.name}: no observations")
                continue
            counters = run.counters
            worst = max((w["latency"] for w in run.windows), default=-1)
            report.say(f"{plan.name}: {counters.get('CNT_ROUNDS', 0)} rounds, "
                       f"{len(run.windows)} windows, engine {counters.get('CNT_ENGINE', 0)} of "
                       f"{counters.get('CNT_CYCLES', 0)} cycles, SRAM {counters.get('CNT_SRAM', 0)}, "
                       f"backpressure {counters.get('CNT_BACKPRESSURE', 0)}, "
                       f"deadline cuts {counters.get('CNT_DL_CUTS', 0)}, "
                       f"watermark cuts {counters.get('CNT_WM_CUTS', 0)}, "
                       f"unconverged {counters.get('CNT_UNCONVERGED', 0)}, "
                       f"worst port latency {worst}, CNT_MAX_LATENCY "
                       f"{counters.get('CNT_MAX_LATENCY', 0)}")
        complete = len(chosen) > 0 and all(plan.name in runs for plan in chosen)
        short = rounds < ROUNDS_PER_FIGURE or any(plan.rounds < MIN_EXPERIMENT_ROUNDS
                                                 for plan in chosen)
        if short:
            report.say(f"note: {rounds} rounds is short of the {ROUNDS_PER_FIGURE} rounds in "
                       f"experiments of at least {MIN_EXPERIMENT_ROUNDS} of the targets, so the "
                       f"figures below are not the target measurement")
        if group == "p3":
            score_latency(report, chosen, runs, complete and not short)
            score_failures(report, args, chosen, runs, complete and not short)
        else:
            score_activity(report, chosen, runs, complete and not short)

    # A failed testbench check does not void the port figures, but the run does not pass
    report.say()
    report.say("== summary")
    for name, word in report.verdicts:
        report.say(f"{word:13s} {name}")
    failed = [plan.name for plan in plans if not passed.get(plan.name, False)]
    report.say(f"{'PASS' if not failed else 'FAIL':13s} testbench checks of every experiment"
               + (f" (failed: {', '.join(failed)})" if failed else ""))
    with open(os.path.join(args.out, "summary.txt"), "w") as handle:
        handle.write("\n".join(report.lines) + "\n")
    print(f"summary written to {os.path.join(args.out, 'summary.txt')}")
    return not failed and all(word == "MET" for _, word in report.verdicts)


def score_latency(report, chosen, runs, valid):
    latencies = []
    missing = 0
    stalls = 0
    backpressure = 0
    cross = []
    for plan in chosen:
        run = runs.get(plan.name)
        if run is None:
            continue
        stalls += run.values.get("stalls", 0)
        backpressure += run.counters.get("CNT_BACKPRESSURE", 0)
        for window in run.windows:
            if window["latency"] < 0:
                missing += 1
            else:
                latencies.append(window["latency"])

        # Check the port against CNT_MAX_LATENCY, both from the block's reference
        block_worst = max((w["block_latency"] for w in run.windows), default=-1)
        counter = run.counters.get("CNT_MAX_LATENCY", -1)
        cross.append((plan.name, block_worst, counter, abs(block_worst - counter)
                      <= COUNTER_TOLERANCE))
    count = len(latencies)
    over = sum(1 for value in latencies if value > LATENCY_TYPICAL)
    worst = max(latencies, default=-1)
    allowed = math.floor((1.0 - LATENCY_FRACTION) * count + 1e-9)
    ordered = sorted(latencies)
    percentile = ordered[min(count - 1, math.ceil(LATENCY_FRACTION * count) - 1)] if count else -1
    ok = valid and count > 0 and missing == 0
    report.say(f"latency: {count} windows, {missing} without a time, {over} above "
               f"{LATENCY_TYPICAL} cycles ({allowed} allowed), 99.9th percentile {percentile}, "
               f"largest {worst}, mean {sum(latencies) / max(count, 1):.0f}")
    for name, block_worst, counter, agree in cross:
        report.say(f"cross-check {name}: port {block_worst} cycles from the block's reference, "
                   f"CNT_MAX_LATENCY {counter}, {'agree' if agree else 'DISAGREE'} within "
                   f"{COUNTER_TOLERANCE}")
    report.verdict("target 1a, no backpressure at p = 0.3 %",
                   (backpressure == 0 and stalls == 0) if valid else None,
                   f"CNT_BACKPRESSURE summed {backpressure}, stream waited {stalls} cycles",
                   "0")
    report.verdict("target 1b, latency for 99.9 % of windows",
                   (over <= allowed) if ok else None,
                   f"{count - over} of {count} windows ({100.0 * (count - over) / max(count, 1):.3f} %)"
                   f" within {LATENCY_TYPICAL} cycles, 99.9th percentile {percentile}",
                   f"at most {LATENCY_TYPICAL} cycles for 99.9 %")
    report.verdict("target 1c, largest latency", (worst <= LATENCY_LIMIT) if ok else None,
                   f"largest {worst} cycles", f"never above {LATENCY_LIMIT}")
    report.verdict("target 1d, latency counter cross-check",
                   all(agree for _, _, _, agree in cross) if valid else None,
                   f"{sum(agree for _, _, _, agree in cross)} of {len(cross)} experiments agree",
                   f"CNT_MAX_LATENCY within {COUNTER_TOLERANCE} cycles of the port")


def score_failures(report, args, chosen, runs, valid):
    # Per basis and observable: trials, hardware and model failures
    tally = {}
    differ = 0
    final = {}
    broken = False
    for plan in chosen:
        run = runs.get(plan.name)
        folder = os.path.join(args.out, plan.name)
        if run is None:
            broken = True
            continue
        try:
            truth = read_truth(os.path.join(folder, "truth.txt"))
            model = read_float(os.path.join(folder, "float.txt"))
        except (OSError, ValueError) as error:
            report.say(f"{plan.name}: float model output missing ({error})")
            broken = True
            continue
        for basis in (0, 1):
            count = observable_count(plan.code, basis)
            last = run.last.get(basis, -1)
            expected = last // 4 + 1 if last >= 0 else 0
            hardware_windows = sorted(k for b, k in run.frames if b == basis)
            model_windows = sorted(k for b, k in model if b == basis)
            if hardware_windows != list(range(expected)) or model_windows != list(range(expected)):
                report.say(f"{plan.name} basis {basis}: {len(hardware_windows)} hardware and "
                           f"{len(model_windows)} model windows, expected {expected}")
                broken = True
                continue
            hardware_total = 0
            model_total = 0
            truth_total = 0
            for k in range(expected):
                rounds = list(window_rounds(basis, k, last))
                if sorted(run.frames[(basis, k)]) != rounds or sorted(model[(basis, k)]) != rounds:
                    report.say(f"{plan.name} basis {basis} window {k}: committed rounds differ "
                               f"from {rounds[0]} to {rounds[-1]}")
                    broken = True
                    continue
                hardware = model_frame = true = 0
                for r in rounds:
                    hardware ^= run.frames[(basis, k)][r]
                    model_frame ^= model[(basis, k)][r]
                    true ^= truth[basis][r]
                hardware_total ^= hardware
                model_total ^= model_frame
                truth_total ^= true
                differ += int(hardware != model_frame)
                for bit in range(count):
                    entry = tally.setdefault((plan.code, basis, bit), [0, 0, 0])
                    entry[0] += 1
                    entry[1] += ((hardware ^ true) >> bit) & 1
                    entry[2] += ((model_frame ^ true) >> bit) & 1

            # Whole-experiment outcome in the memory basis, after the readout round
            if basis == plan.memory:
                for bit in range(count):
                    entry = final.setdefault((plan.code, basis, bit), [0, 0, 0])
                    entry[0] += 1
                    entry[1] += ((hardware_total ^ truth_total) >> bit) & 1
                    entry[2] += ((model_total ^ truth_total) >> bit) & 1

    # Experiments are the trials of the target
    outside = []
    report.say("logical failures per observable, one trial per experiment in its memory basis "
               "(all committed frames against all sampled faults), hardware against the float "
               "model's 95 % Wilson interval at the same trials:")
    for (code, basis, bit), (trials, hardware, model_count) in sorted(final.items()):
        low, high = wilson(model_count, trials)
        inside = trials * low <= hardware <= trials * high
        if not inside:
            outside.append(f"{code} {'XZ'[basis]} observable {bit}")
        report.say(f"  {code} memory {'XZ'[basis]} observable {bit:2d}: hardware {hardware}, "
                   f"model {model_count} of {trials} experiments, interval "
                   f"[{trials * low:.2f}, {trials * high:.2f}]{'' if inside else ' OUTSIDE'}")

    # Windows give more trials, but a failed window can spoil the ones after it
    report.say("supplementary, not the target: failures per committed window (rounds 4k to "
               "4k + 3) in both bases, against the same kind of interval:")
    for (code, basis, bit), (trials, hardware, model_count) in sorted(tally.items()):
        low, high = wilson(model_count, trials)
        inside = trials * low <= hardware <= trials * high
        report.say(f"  {code} basis {'XZ'[basis]} observable {bit:2d}: hardware {hardware:4d}, "
                   f"model {model_count:4d} of {trials} windows, interval "
                   f"[{trials * low:.1f}, {trials * high:.1f}]{'' if inside else ' outside'}")
    report.say(f"windows whose committed frames differ between hardware and model: {differ}")
    ok = None if (broken or not valid or not final) else not outside
    report.verdict("target 2, logical failures per observable at p = 0.3 %", ok,
                   f"{len(final) - len(outside)} of {len(final)} observables inside"
                   + (f", outside: {', '.join(outside)}" if outside else ""),
                   "within the float model's 95 % interval")


def score_activity(report, chosen, runs, valid):
    engine = cycles = sram = rounds = 0
    for plan in chosen:
        run = runs.get(plan.name)
        if run is None:
            continue
        engine += run.counters.get("CNT_ENGINE", 0)
        cycles += run.counters.get("CNT_CYCLES", 0)
        sram += run.counters.get("CNT_SRAM", 0)
        rounds += run.counters.get("CNT_ROUNDS", 0)
    fraction = engine / cycles if cycles else float("nan")
    per_round = sram / rounds if rounds else float("nan")
    report.verdict("target 3a, engine-active fraction at p = 0.1 %",
                   (fraction <= ENGINE_FRACTION_LIMIT) if valid and cycles else None,
                   f"CNT_ENGINE {engine} of CNT_CYCLES {cycles}, {100.0 * fraction:.2f} %",
                   "at most 25 %")
    report.verdict("target 3b, SRAM accesses per round at p = 0.1 %",
                   (per_round < SRAM_PER_ROUND_LIMIT) if valid and rounds else None,
                   f"CNT_SRAM {sram} over CNT_ROUNDS {rounds}, {per_round:.1f} per round",
                   "below 2,000")


def main():
    parser = argparse.ArgumentParser(description="Customer target measurements")
    commands = parser.add_subparsers(dest="command", required=True)

    run_parser = commands.add_parser("run", help="run every experiment, then score them")
    run_parser.add_argument("--tb", required=True, help="top-level testbench binary")
    run_parser.add_argument("--out", required=True)
    run_parser.add_argument("--parallel", type=int, default=3)
    run_parser.add_argument("--codes", default="bb72")
    run_parser.add_argument("--rounds", type=int, default=MIN_EXPERIMENT_ROUNDS,
                            help="syndrome rounds per experiment")
    run_parser.add_argument("--experiments", type=int, default=4,
                            help="experiments per code, memory basis and noise rate")
    run_parser.add_argument("--progress", type=float, default=60.0, help="seconds between reports")

    score_parser = commands.add_parser("score", help="score the experiments of a finished run")
    score_parser.add_argument("--out", required=True)
    score_parser.add_argument("--codes", default="bb72")
    score_parser.add_argument("--rounds", type=int, default=MIN_EXPERIMENT_ROUNDS)
    score_parser.add_argument("--experiments", type=int, default=4)

    prepare_parser = commands.add_parser("prepare", help="stimulus and float decoding of one "
                                                         "experiment")
    prepare_parser.add_argument("--code", required=True)
    prepare_parser.add_argument("--memory-basis", type=int, required=True)
    prepare_parser.add_argument("--p", type=float, required=True)
    prepare_parser.add_argument("--rounds", type=int, required=True)
    prepare_parser.add_argument("--seed", type=int, required=True)
    prepare_parser.add_argument("--group", required=True)
    prepare_parser.add_argument("--no-float", action="store_true")
    prepare_parser.add_argument("--out", required=True)
    args = parser.parse_args()

    if args.command == "prepare":
        plan = Plan(args.group, args.code, args.memory_basis, args.p, args.rounds, args.seed,
                    not args.no_float)
        prepare(plan, args.out)
        return

    # Round beats carry the round modulo 65,536
    if not 0 < args.rounds < 65535:
        sys.exit(f"targets: {args.rounds} rounds per experiment, expected 1 to 65,534")
    plans = make_plan(args.codes.replace(",", " ").split(), args.rounds, args.experiments)
    if args.command == "score":
        passed = {}
        for plan in plans:
            try:
                with open(os.path.join(args.out, plan.name, "run.log")) as handle:
                    text = handle.read()
                passed[plan.name] = re.search(r"^PASS targets$", text, re.M) is not None and \
                    re.search(r"^FAIL|%Error|%Fatal", text, re.M) is None
            except OSError:
                passed[plan.name] = False
        sys.exit(0 if score(args, plans, passed) else 1)

    # Start from an empty folder so no earlier experiment is mixed in
    if not os.access(args.tb, os.X_OK):
        sys.exit(f"targets: testbench binary {args.tb} not found")
    if os.path.isdir(args.out):
        shutil.rmtree(args.out)
    os.makedirs(args.out)
    print(f"targets: {len(plans)} experiments of {args.rounds} rounds on {args.parallel} "
          f"parallel runs, codes {args.codes}, output in {args.out}", flush=True)
    for plan in plans:
        print(f"  {plan.name}: {plan.code}, memory basis {'XZ'[plan.memory]}, p {plan.p}, "
              f"seed {plan.seed}{', float model' if plan.with_float else ''}", flush=True)
    start = time.time()
    passed = Runner(args, plans).run()
    print(f"targets: all experiments ended after {(time.time() - start) / 60:.1f} min", flush=True)
    sys.exit(0 if score(args, plans, passed) else 1)


if __name__ == "__main__":
    main()
