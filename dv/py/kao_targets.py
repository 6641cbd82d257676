#!/usr/bin/env python3
"""Customer target measurements"""

import argparse
import concurrent.futures
import functools
import glob
import json
import math
import os
import re
import shutil
import subprocess
import sys
import threading
import time

import gen_cases
import kao_decode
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

# Protocol
LONG_ROUNDS = 20000
TRIALS = 400
TRIAL_ROUNDS = 50
BATCH = 20

# Counters of correlated mode, which every experiment with the mode set must write
PHASE2_COUNTERS = ("CNT_CORR_LEGS", "CNT_CORR_WINS")

# Port latency and CNT_MAX_LATENCY may differ by the frame path between commit and TLAST
COUNTER_TOLERANCE = 32

# Blocks of the largest build. The seed check always covers this many, whatever a run uses.
MAX_BLOCKS = 4

HERE = os.path.dirname(os.path.abspath(__file__))
DV = os.path.normpath(os.path.join(HERE, ".."))

# Each code keeps its own seed slot, so that adding or reordering codes moves no seed.
# The [[72,12,6]] code gives the target verdict and the others are reported beside it.
CODES = {
    "bb72": dict(slot=0, label="[[72,12,6]]"),
    "bb108": dict(slot=1, label="[[108,8,10]]"),
    "hgp": dict(slot=2, label="[[98,18,4]]"),
}
TARGET_CODE = "bb72"

GROUPS = {
    "t1": dict(p=0.003, base=3001, step=100, with_float=False, title="target 1"),
    "t3": dict(p=0.001, base=1001, step=100, with_float=False, title="target 3"),
    "t2": dict(p=0.003, base=5001, step=1000, with_float=True, title="target 2"),
}

# Benefit of correlated mode, each Y-correlated sample decoded with the mode set and clear
BENEFIT = dict(p=0.015, base=11001, step=1000, title="correlated-mode benefit")
BENEFIT_CAP = 10

# Calibration of the benefit rate, mode clear only, on seeds of its own
CALIBRATION = dict(base=41001, step=1000, trials=100, rates="0.008 0.010 0.012 0.015")


def wilson(failures, trials, z=Z95):
    """Wilson score interval of a binomial proportion."""
    if trials == 0:
        return 0.0, 1.0
    phat = failures / trials
    denominator = 1.0 + z * z / trials
    centre = (phat + z * z / (2 * trials)) / denominator
    half = z * math.sqrt(phat * (1.0 - phat) / trials + z * z / (4 * trials * trials)) / denominator

    # Pin the bounds when no trial or every trial fails, because rounding moves them off 0 and 1
    low = 0.0 if failures == 0 else max(0.0, centre - half)
    high = 1.0 if failures == trials else min(1.0, centre + half)
    return low, high


class Plan:
    """One experiment from RUN to its readout round with its named seed. A phase-2 cap above 0
    sets correlated mode, and correlated noise draws Y-correlated faults."""

    def __init__(self, group, code, memory, p, rounds, seed, with_float, corr_cap=0,
                 correlated_noise=False, blocks=1):
        self.group = group
        self.code = code
        self.memory = memory
        self.p = p
        self.rounds = rounds
        self.seed = seed
        self.with_float = with_float
        self.corr_cap = corr_cap
        self.correlated_noise = correlated_noise
        self.blocks = blocks
        self.name = f"{group}_{code}_{'xz'[memory]}_{seed}"
        if group == "b2":
            self.name += "_set" if corr_cap else "_clear"
        elif correlated_noise:
            self.name += "_corr"

    def spec(self):
        return (f"{self.group} {self.code} {self.memory} {self.p} {self.rounds} {self.seed} "
                f"{int(self.with_float)} {self.corr_cap} {int(self.correlated_noise)} "
                f"{self.blocks}")

    @classmethod
    def parse(cls, text):
        group, code, memory, p, rounds, seed, with_float, corr_cap, noise, blocks = text.split()
        return cls(group, code, int(memory), float(p), int(rounds), int(seed), with_float == "1",
                   int(corr_cap), noise == "1", int(blocks))

    def fault_seed(self, block):
        """Block 0 keeps the fault seed of the one-block protocol, and every further block draws
        its own from that seed and its index."""
        if block == 0:
            return self.seed + 1
        return kao_stim.block_seed(self.seed + 1, block)

    def folder(self, out, block):
        """Stimulus and observations of one block. A one-block run keeps the flat layout."""
        if self.blocks == 1:
            return os.path.join(out, self.name)
        return os.path.join(out, self.name, f"block{block}")


def make_plan(codes, rounds, trials, trial_rounds, corr_cap=0, blocks=1):
    """Experiments of every figure, per code and memory basis. With a phase-2 cap every
    experiment runs in correlated mode on Y-correlated noise, and each experiment runs that many
    blocks at once on streams of their own."""
    plans = []
    for group, setting in GROUPS.items():
        for code in codes:
            for memory in (0, 1):
                first = setting["base"] + setting["step"] * (2 * CODES[code]["slot"] + memory)
                if group == "t2":
                    seeds = [first + 2 * index for index in range(trials)]
                    length = trial_rounds
                else:
                    seeds = [first]
                    length = rounds
                for seed in seeds:
                    plans.append(Plan(group, code, memory, setting["p"], length, seed,
                                      setting["with_float"], corr_cap, corr_cap > 0, blocks))
    return plans


def short_correlated_plans(group, setting, p, codes, trials, trial_rounds, caps):
    """Short Y-correlated experiments on the odd seeds of a setting, once for each phase-2 cap."""
    plans = []
    for code in codes:
        for memory in (0, 1):
            first = setting["base"] + setting["step"] * (2 * CODES[code]["slot"] + memory)
            for index in range(trials):
                for cap in caps:
                    plans.append(Plan(group, code, memory, p, trial_rounds, first + 2 * index,
                                      False, cap, True))
    return plans


def make_benefit_plan(codes, trials, trial_rounds, corr_cap):
    """Short Y-correlated experiments, each once with the mode set and once with it clear."""
    return short_correlated_plans("b2", BENEFIT, BENEFIT["p"], codes, trials, trial_rounds,
                                  (corr_cap, 0))


def make_calibration_plan(codes, p, trials, trial_rounds):
    """Short Y-correlated experiments with the mode clear. Every rate takes the same seeds."""
    return short_correlated_plans("c2", CALIBRATION, p, codes, trials, trial_rounds, (0,))


@functools.lru_cache(maxsize=None)
def observable_count(code_name, basis):
    code = kao_dem.kao_codes.CODES[code_name]()
    return min(16, len(code.observables(basis)))


# Seed check
def plan_seeds(plan):
    """Image seed and the fault seed of every block. A simulation takes the image seed of its
    first experiment."""
    return [plan.seed] + [plan.fault_seed(block) for block in range(plan.blocks)]


def read_text(path):
    with open(path) as handle:
        return handle.read()


def other_seeds():
    """Every seed of the other tests and generators in dv, with where it is used."""
    found = {}

    def add(seed, where):
        found.setdefault(int(seed), where)

    # Collect the top-level, unit and generated-case seeds of the test makefile
    text = read_text(os.path.join(DV, "tests.mk"))
    listing = re.search(r"^TOP_SEEDS\s*:=((?:.*\\\n)*.*)$", text, re.M)
    top = re.findall(r"(\w+):(\d+)", listing.group(1)) if listing else []
    generated = re.findall(r"^(\w+)_GEN\s*:=.*--seed\s+(\d+)", text, re.M)
    unit = re.findall(r"^SEED\s*\?=\s*(\d+)", text, re.M)
    if not top or not generated or not unit:
        raise ValueError("dv/tests.mk: TOP_SEEDS, a --seed of a generated case or SEED not found")
    for name, seed in top:
        add(seed, f"top-level test {name}")
    for name, seed in generated:
        add(seed, f"generated case {name}")
        add(int(seed) + 1, f"faults of generated case {name}")

    # Collect the block streams of the multi-block cases, each drawn from the seed and its index
    for name, options in re.findall(r"^(\w+)_GEN\s*:=(.*--blocks.*)$", text, re.M):
        seed = re.search(r"--seed\s+(\d+)", options)
        count = re.search(r"--blocks\s+(\d+)", options)
        if not seed or not count:
            raise ValueError(f"dv/tests.mk: {name}_GEN has --blocks without --seed")
        for block in range(int(count.group(1))):
            add(kao_stim.block_seed(int(seed.group(1)), block),
                f"block {block} of generated case {name}")
    for seed in unit:
        add(seed, "unit tests")

    # Collect the cases of the generator with their fault and image-noise seeds
    for name, case in gen_cases.build_cases().items():
        add(case["seed"], f"case {name}")
        add(case["seed"] + 1, f"faults of case {name}")
        add(case["seed"] + 7, f"image noise of case {name}")

    # Collect the committed cases, which must agree with the generator but are read anyway
    paths = sorted(glob.glob(os.path.join(DV, "tests", "cases", "*", "case.txt")))
    if not paths:
        raise ValueError("dv/tests/cases: no case.txt found")
    for path in paths:
        name = os.path.basename(os.path.dirname(path))
        for seed in re.findall(r"^seed (\d+)$", read_text(path), re.M):
            add(seed, f"committed case {name}")
            add(int(seed) + 1, f"faults of committed case {name}")

    # Collect the mutant draw
    draw = re.search(r'"--seed",\s*type=int,\s*default=(\d+)',
                     read_text(os.path.join(DV, "mutants", "draw.py")))
    if not draw:
        raise ValueError("dv/mutants/draw.py: default --seed not found")
    add(draw.group(1), "mutant draw")
    add(int(draw.group(1)) + 1, "mutant draw")
    return found


def seed_clashes(args):
    """Seeds used twice by the protocol of every known code, or also by another test."""
    plans = make_plan(list(CODES), args.rounds, args.trials, args.trial_rounds, blocks=MAX_BLOCKS)

    # Count the seeds of each benefit pair once, because both halves decode the same samples
    plans += [plan for plan in make_benefit_plan(list(CODES), args.trials, args.trial_rounds,
                                                 BENEFIT_CAP) if plan.corr_cap]
    plans += make_calibration_plan(list(CODES), 0.0, CALIBRATION["step"] // 2, args.trial_rounds)
    owner = {}
    clashes = []
    for plan in plans:
        for seed in plan_seeds(plan):
            if seed in owner:
                clashes.append(f"seed {seed} of {plan.name} is also used by {owner[seed]}")
            else:
                owner[seed] = plan.name
    others = other_seeds()
    for seed, name in sorted(owner.items()):
        if seed in others:
            clashes.append(f"seed {seed} of {name} is also used by {others[seed]}")
    return clashes, len(owner), len(others)


def check_seeds(args):
    try:
        clashes, own, others = seed_clashes(args)
    except (OSError, ValueError) as error:
        sys.exit(f"targets: seed check could not run: {error}")
    if clashes:
        for text in clashes[:20]:
            print(f"seed clash: {text}", flush=True)
        sys.exit(f"targets: {len(clashes)} seed clashes, no experiment run or scored")
    print(f"targets: seed check passed, {own} seeds of the protocol of {', '.join(CODES)} "
          f"used once each and by none of the {others} seeds of the other tests", flush=True)


# Stimulus, truth and the floating-point decoding of one experiment
def plan_image(plan):
    image, _ = kao_dem.css_image(plan.code, plan.memory, plan.p, plan.seed,
                                 **gen_cases.DEFAULT_PARAMS, corr_mode=int(plan.corr_cap > 0),
                                 corr_cap=plan.corr_cap)
    return image, kao_image.build(image)


def stimulus(plan, block=0, image=None):
    """Image and samples of one block of a plan. The samples do not depend on the mode bit."""
    if image is None:
        image, words = plan_image(plan)
    else:
        words = kao_image.build(image)
    experiment = kao_stim.Experiment(image, plan.rounds, True, plan.fault_seed(block),
                                     correlated=plan.correlated_noise)
    return image, words, experiment


def seed_lines(plan):
    return [f"{plan.name} {block} {plan.seed} {plan.fault_seed(block)}"
            for block in range(plan.blocks)]


def prepare(plan, folder):
    """Stimulus of every block of a plan. A plan of several blocks keeps each block in a folder
    of its own, with the one image in each."""
    image, _ = plan_image(plan)
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "seeds.txt"), "w") as handle:
        handle.write("// experiment block image_seed fault_seed\n")
        handle.write("\n".join(seed_lines(plan)) + "\n")
    for block in range(plan.blocks):
        own = folder if plan.blocks == 1 else os.path.join(folder, f"block{block}")
        prepare_block(plan, own, block, image)


def prepare_block(plan, folder, block, image):
    os.makedirs(folder, exist_ok=True)
    _, words, experiment = stimulus(plan, block, image)
    label = plan.name if plan.blocks == 1 else f"{plan.name} block {block} of {plan.blocks}"
    header = (f"kao_targets.py {label}: {plan.code}, memory basis {plan.memory}, "
              f"p {plan.p}, {plan.rounds} rounds, image seed {plan.seed}, fault seed "
              f"{plan.fault_seed(block)}")
    if plan.corr_cap or plan.correlated_noise:
        header += (f", correlated mode {'set' if plan.corr_cap else 'clear'}, "
                   f"{'Y-correlated' if plan.correlated_noise else 'independent'} noise")
    kao_image.write_hex(os.path.join(folder, "image.hex"), words, header)
    experiment.write(os.path.join(folder, "rounds.txt"), os.path.join(folder, "faults.txt"), header)

    # Write the true observable flips of every round
    with open(os.path.join(folder, "truth.txt"), "w") as handle:
        handle.write(f"// {header}\n")
        for basis in (0, 1):
            for round_number, flips in enumerate(experiment.observable_flips(basis)):
                handle.write(f"truth {basis} {round_number} {flips:04x}\n")
    print(f"{label}: stimulus written, last rounds {experiment.last}", flush=True)
    if not plan.with_float:
        return

    # Decode both bases in floating point on the same samples
    priors = [kao_float.real_priors(model) for model in image.bases]
    decoder = kao_float.FloatDecoder(words, priors)
    with open(os.path.join(folder, "float.tmp"), "w") as handle:
        handle.write(f"// {header}\n")
        both = decoder.decode_pair(experiment.raw, experiment.last)
        for basis in (0, 1):
            results = both[basis]
            model = decoder.bases[basis]
            for result in results:
                k = result["k"]
                phase2 = result.get("phase2")
                handle.write(f"window {basis} {k} {result['iterations']} {result['legs']} "
                             f"{result['solutions']} {int(result['skipped'])} "
                             f"{int(phase2 is not None)} "
                             f"{int(bool(phase2 and phase2['committed']))}\n")
                for q in range(min(4, result["held"])):
                    committed = result["hard"][q, :, :model.z].astype(bool)
                    frame = 0
                    for value in model.obs[:, :model.z][committed]:
                        frame ^= int(value)
                    handle.write(f"frame {basis} {k} {4 * k + q} {frame:04x}\n")
            print(f"{label}: float basis {basis}, {len(results)} windows, "
                  f"{sum(r['iterations'] for r in results)} iterations", flush=True)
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
    """Window frames by (basis, k), as {round: flips}, and the windows of each basis that ran
    phase 2 and that committed its decision."""
    frames = {}
    phase2 = {0: [0, 0], 1: [0, 0]}
    complete = False
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "window":
                if len(fields) != 9:
                    raise ValueError(f"{path}: window line without its phase-2 fields")
                frames[(int(fields[1]), int(fields[2]))] = {}
                phase2[int(fields[1])][0] += int(fields[7])
                phase2[int(fields[1])][1] += int(fields[8])
            elif fields[0] == "frame":
                frames[(int(fields[1]), int(fields[2]))][int(fields[3])] = int(fields[4], 16)
            elif fields[0] == "end":
                complete = True
    if not complete:
        raise ValueError(f"{path} has no end line")
    return frames, phase2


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
                elif kind in ("memory", "blocks", "block", "rounds", "stalls", "cycles", "issued",
                              "last_frame", "mismatches", "errors"):
                    self.values[kind] = int(fields[1])
                elif kind == "end":
                    complete = True
                else:
                    raise ValueError(f"{path}:{number}: unparsed line '{line.strip()}'")
        if not complete:
            raise ValueError(f"{path} has no end line")

    def end_window(self, window):
        """True for a window whose last round is the last round of its basis."""
        last = self.last.get(window["basis"], -1)
        return last >= 0 and 4 * window["k"] + 7 >= last


# Running
def call_timed(command, handle):
    """Run a command to its end and give its exit code, processor seconds and peak resident
    megabytes."""
    process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT)
    peak = [0]
    stop = threading.Event()

    # Sample the high-water mark of the command itself, because ru_maxrss also counts the
    # runner's own memory from before the exec
    def sample():
        while not stop.wait(1.0):
            try:
                with open(f"/proc/{process.pid}/status") as status_file:
                    for line in status_file:
                        if line.startswith("VmHWM:"):
                            peak[0] = max(peak[0], int(line.split()[1]))
            except (OSError, ValueError):
                return

    sampler = threading.Thread(target=sample, daemon=True)
    sampler.start()
    _, status, usage = os.wait4(process.pid, 0)
    stop.set()
    sampler.join()
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime, peak[0] / 1024.0


class Job:
    """One simulation: a long experiment on its own, or a batch of short ones."""

    def __init__(self, name, plans):
        self.name = name
        self.plans = plans

    def folder(self, out):
        """Folder of the simulation: the experiment's own, or the batch's."""
        name = self.name if len(self.plans) > 1 else self.plans[0].name
        return os.path.join(out, name)


def make_jobs(plans, batch):
    jobs = [Job(plan.name, [plan]) for plan in plans if plan.group not in ("t2", "b2")]

    # Batch each code, memory basis and mode on its own, so that no batch and no testbench
    # seed depends on the other codes of the run
    keys = []
    for plan in plans:
        key = (plan.group, plan.code, plan.memory, plan.corr_cap)
        if plan.group in ("t2", "b2") and key not in keys:
            keys.append(key)
    for group, code, memory, corr_cap in keys:
        short = [plan for plan in plans if (plan.group, plan.code, plan.memory,
                                            plan.corr_cap) == (group, code, memory, corr_cap)]
        for start in range(0, len(short), batch):
            chunk = short[start:start + batch]
            jobs.append(Job(f"batch_{chunk[0].name}", chunk))
    return jobs


def simulation_passed(log):
    """The simulation reached its own verdict line, whatever the verdict.

    Each experiment then carries its own error count. A simulation that stopped without that
    line fails every experiment it ran.
    """
    try:
        with open(log) as handle:
            text = handle.read()
    except OSError:
        return False
    return re.search(r"^(PASS|FAIL) targets", text, re.M) is not None


def job_finished(out, job):
    """True when an earlier run of the job reached its verdict and wrote every experiment."""
    folder = job.folder(out)
    return simulation_passed(os.path.join(folder, "run.log")) and all(
        os.path.isfile(os.path.join(plan.folder(out, block), "hw.txt"))
        for plan in job.plans for block in range(plan.blocks))


class Runner:
    def __init__(self, args, jobs):
        self.args = args
        self.jobs = jobs
        self.total = sum(len(job.plans) for job in jobs)
        self.finished = 0
        self.running = {}
        self.lock = threading.Lock()
        self.done = threading.Event()

    def note(self, text):
        print(f"[{time.strftime('%H:%M:%S')}] {text}", flush=True)

    def run_job(self, job):
        folder = job.folder(self.args.out)
        os.makedirs(folder, exist_ok=True)
        with self.lock:
            self.running[job.name] = folder
        self.note(f"{job.name}: preparing {len(job.plans)} experiment(s)")

        # Write the stimulus and the float decoding of every experiment of the job
        specs = os.path.join(folder, "plans.txt")
        with open(specs, "w") as handle:
            for plan in job.plans:
                handle.write(f"{plan.spec()} {os.path.join(self.args.out, plan.name)}\n")
        start = time.time()
        with open(os.path.join(folder, "prepare.log"), "w") as handle:
            code, prepare_cpu, prepare_peak = call_timed(
                [sys.executable, os.path.join(HERE, "kao_targets.py"), "prepare", "--plans", specs],
                handle)
        if code != 0:
            self.note(f"{job.name}: stimulus failed with exit code {code}, see "
                      f"{folder}/prepare.log")
            self.finish(job)
            return

        # Run the experiments of the job in one simulation, with a watchdog of half again
        # the paced length of each
        seed = job.plans[0].seed
        max_cycles = sum(int(plan.rounds * ROUND_CYCLES * 1.5) + 500000 for plan in job.plans)
        listing = os.path.join(folder, "experiments.txt")
        # With several blocks the testbench writes hw.txt in the folder of each block
        with open(listing, "w") as handle:
            for plan in job.plans:
                case = os.path.join(self.args.out, plan.name)
                out = os.path.join(case, "hw.txt") if plan.blocks == 1 else "hw.txt"
                handle.write(f"{case} {out}\n")
        command = [self.args.tb, "+test=targets", f"+seed={seed}", f"+max_cycles={max_cycles}",
                   f"+target_list={listing}", f"+target_blocks={self.args.blocks}",
                   f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
        self.note(f"{job.name}: simulating {len(job.plans)} experiment(s) on "
                  f"{self.args.blocks} block(s) after {time.time() - start:.0f} s of preparation "
                  f"({prepare_cpu:.0f} s of processor time, {prepare_peak:.0f} MB)")
        start = time.time()
        log = os.path.join(folder, "run.log")
        with open(log, "w") as handle:
            _, simulation_cpu, simulation_peak = call_timed(command, handle)
        verdict = "ended" if simulation_passed(log) else "ended without a verdict line"
        self.note(f"{job.name}: simulation {verdict} after {time.time() - start:.0f} s "
                  f"({simulation_cpu:.0f} s of processor time, {simulation_peak:.0f} MB)")
        self.finish(job)

    def finish(self, job):
        with self.lock:
            self.running.pop(job.name, None)
            self.finished += len(job.plans)

    def progress(self):
        while not self.done.wait(self.args.progress):
            lines = []
            with self.lock:
                running = dict(self.running)
                finished = self.finished
            for name, folder in running.items():
                position = "preparing"
                if os.path.exists(os.path.join(folder, "run.log")):
                    position = "starting"
                try:
                    with open(os.path.join(folder, "run.log")) as handle:
                        for line in handle:
                            if "targets: round" in line or "targets: experiment" in line:
                                position = line.split("targets: ", 1)[1].strip()
                except OSError:
                    pass
                lines.append(f"{name} {position}")
            self.note(f"progress: {finished} of {self.total} experiments finished"
                      + ("; " + ", ".join(lines) if lines else ""))

    def run(self):
        monitor = threading.Thread(target=self.progress, daemon=True)
        monitor.start()
        with concurrent.futures.ThreadPoolExecutor(self.args.parallel) as pool:
            futures = {pool.submit(self.run_job, job): job for job in self.jobs}
            for future in concurrent.futures.as_completed(futures):
                job = futures[future]
                try:
                    future.result()
                except Exception as error:
                    self.note(f"{job.name}: runner error {error}")
        self.done.set()


# Scoring
class Score:
    def __init__(self, cut_down, blocks=1):
        self.lines = []
        self.verdicts = []
        self.cut_down = cut_down
        self.blocks = blocks

    def say(self, text=""):
        print(text, flush=True)
        self.lines.append(text)

    def owner(self, code, block):
        return code if self.blocks == 1 or block is None else f"{code} block {block}"

    def verdict(self, code, name, ok, figure, target, details=(), value=None, lower=True,
                block=0):
        """A target figure of one block. The value ranks the blocks, lower or higher better."""
        word = "MET" if ok is True else ("MISSED" if ok is False else "NOT MEASURED")
        self.verdicts.append(dict(code=code, block=block, name=name, word=word, figure=figure,
                                  details=list(details), value=value, lower=lower, target=target))
        self.say(f"{self.owner(code, block)} {name}: {word}. {figure} (target: {target})")

    def figure(self, code, name, figure, details=(), block=0):
        """A figure that is reported with the targets but is not one."""
        self.verdicts.append(dict(code=code, block=block, name=name, word="REPORTED",
                                  figure=figure, details=list(details), value=None, lower=True,
                                  target=None))
        self.say(f"{self.owner(code, block)} {name}: {figure}")

    def combined(self, code):
        """Each figure of a code over its blocks, in the order first scored."""
        names = []
        for entry in self.verdicts:
            if entry["code"] == code and entry["name"] not in names:
                names.append(entry["name"])
        result = []
        for name in names:
            entries = [entry for entry in self.verdicts
                       if entry["code"] == code and entry["name"] == name]
            words = [entry["word"] for entry in entries]
            if "MISSED" in words:
                word = "MISSED"
            elif "NOT MEASURED" in words:
                word = "NOT MEASURED"
            elif all(item == "REPORTED" for item in words):
                word = "REPORTED"
            else:
                word = "MET"
            result.append(dict(name=name, word=word, entries=entries))
        return result


# Figures of release 1.3 on the 1-block build, mode clear and mode set (phase-2 cap 10)
RELEASE_13 = {
    False: {
        "bb72": ("CNT_BACKPRESSURE 0", "100.000 % (20,002 of 20,002)", "1,234 cycles, end windows "
                 "at most 524", "24 of 24", "9.78 %", "423.1"),
        "bb108": ("CNT_BACKPRESSURE 0", "100.000 % (20,002 of 20,002)", "1,448 cycles, end "
                  "windows at most 592", "16 of 16", "11.66 %", "522.2"),
        "hgp": ("CNT_BACKPRESSURE 0", "100.000 % (20,002 of 20,002)", "1,452 cycles, end windows "
                "at most 524", "32 of 32", "11.25 %", "499.5"),
    },
    True: {
        "bb72": ("CNT_BACKPRESSURE 0", "100.000 % (20,002 of 20,002)", "1,706 cycles, end windows "
                 "at most 730", "24 of 24", "12.60 %", "559.0"),
        "bb108": ("CNT_BACKPRESSURE 0", "100.000 % (20,002 of 20,002)", "2,041 cycles, end "
                  "windows at most 1,036", "16 of 16", "15.66 %", "704.5"),
        "hgp": ("CNT_BACKPRESSURE 0", "100.000 % (20,002 of 20,002)", "2,041 cycles, end windows "
                "at most 1,083", "32 of 32", "15.03 %", "672.5"),
    },
}

FIGURE_BACKPRESSURE = "target 1, no backpressure at p = 0.3 %"
FIGURE_WITHIN = "target 1, latency of 99.9 % of windows"
FIGURE_LARGEST = "target 1, largest latency"
FIGURE_FAILURES = "target 2, logical failures per observable at p = 0.3 %"
FIGURE_ENGINE = "target 3, engine-active fraction at p = 0.1 %"
FIGURE_ENGINE_BLOCK = "target 3, CNT_ENGINE_BLOCK over the block's CNT_CYCLES at p = 0.1 %"
FIGURE_SRAM = "target 3, SRAM accesses per round at p = 0.1 %"
RELEASE_FIGURES = (FIGURE_BACKPRESSURE, FIGURE_WITHIN, FIGURE_LARGEST, FIGURE_FAILURES,
                   FIGURE_ENGINE, FIGURE_SRAM)


def release_figure(code, name, correlated):
    figures = RELEASE_13[bool(correlated)].get(code)
    if figures is None or name not in RELEASE_FIGURES:
        return None
    return figures[RELEASE_FIGURES.index(name)]


def window_rounds(k, last):
    return range(4 * k, min(4 * k + 3, last) + 1)


def load_runs(args, plans, report):
    """Observations of every block of every experiment, keyed by experiment and block, and
    whether its testbench checks passed."""
    runs = {}
    passed = {}
    broken = []
    logs = {}
    for job in make_jobs(plans, args.batch):
        folder = job.folder(args.out)
        ended = simulation_passed(os.path.join(folder, "run.log"))
        for plan in job.plans:
            logs[plan.name] = (os.path.join(folder, "run.log"), ended)
    for plan in plans:
        log, ended = logs[plan.name]
        for block in range(plan.blocks):
            key = (plan.name, block)
            label = plan.name if plan.blocks == 1 else f"{plan.name} block {block}"
            try:
                run = HardwareRun(os.path.join(plan.folder(args.out, block), "hw.txt"))
            except (OSError, ValueError) as error:
                broken.append(f"{label}: no usable observations ({error}), see {log}")
                passed[key] = False
                continue

            # Observations of another block count do not score this run
            written = (run.values.get("blocks", 1), run.values.get("block", 0))
            if written != (plan.blocks, block):
                broken.append(f"{label}: observations of block {written[1]} of {written[0]}, "
                              f"see {log}")
                passed[key] = False
                continue
            runs[key] = run
            passed[key] = ended and run.values.get("errors", 1) == 0 and \
                run.values.get("mismatches", 1) == 0
            missing = [name for name in PHASE2_COUNTERS if name not in run.counters]
            if plan.corr_cap and missing:
                broken.append(f"{label}: {' and '.join(missing)} not in hw.txt, see {log}")
                passed[key] = False
            elif not passed[key]:
                broken.append(f"{label}: testbench checks failed ({run.values.get('errors')} "
                              f"errors, {run.values.get('mismatches')} model mismatches), see {log}")
    streams = sum(plan.blocks for plan in plans)
    report.say(f"== targets: {len(plans)} experiments, {streams} block streams, {len(runs)} with "
               f"observations, {sum(1 for ok in passed.values() if not ok)} with failed checks")
    for text in broken:
        report.say(f"failed experiment {text}")
    return runs, passed


def engine_counts(run):
    """Whole-engine active cycles and their denominator. Observations written before the
    block banks hold the global count as CNT_ENGINE over CNT_CYCLES."""
    if "CNT_ENGINE_ACTIVE" in run.counters:
        return run.counters["CNT_ENGINE_ACTIVE"], run.counters.get("CNT_TOTAL", 0)
    return run.counters.get("CNT_ENGINE", 0), run.counters.get("CNT_CYCLES", 0)


def experiment_line(report, plan, run, block=0):
    label = plan.name if plan.blocks == 1 else f"{plan.name} block {block}"
    if run is None:
        report.say(f"{label}: no observations")
        return
    counters = run.counters
    worst = max((w["latency"] for w in run.windows), default=-1)
    active, total = engine_counts(run)
    report.say(f"{label}: {counters.get('CNT_ROUNDS', 0)} rounds, {len(run.windows)} "
               f"windows, unconverged {counters.get('CNT_UNCONVERGED', 0)}, forwards "
               f"{counters.get('CNT_FORWARDS', 0)}, CNT_ENGINE_BLOCK "
               f"{counters.get('CNT_ENGINE_BLOCK', 'none')} (testbench "
               f"{run.values.get('issued', 'none')}) of CNT_CYCLES {counters.get('CNT_CYCLES', 0)}, "
               f"engine active {active} of {total}, SRAM {counters.get('CNT_SRAM', 0)}, "
               f"backpressure {counters.get('CNT_BACKPRESSURE', 0)}, deadline cuts "
               f"{counters.get('CNT_DL_CUTS', 0)}, watermark cuts {counters.get('CNT_WM_CUTS', 0)}, "
               f"worst port latency {worst}, CNT_MAX_LATENCY {counters.get('CNT_MAX_LATENCY', 0)}"
               + (f", phase 2 in {counters.get('CNT_CORR_LEGS', 'no')} windows, committed in "
                  f"{counters.get('CNT_CORR_WINS', 'no')}" if plan.corr_cap else ""))


def score_phase2(report, code, title, chosen, runs, block=0):
    """Windows that ran phase 2 and that committed its decision, from the counters."""
    legs = wins = windows = 0
    details = []
    for plan in chosen:
        run = runs.get(plan.name)
        if run is None or any(name not in run.counters for name in PHASE2_COUNTERS):
            continue
        legs += run.counters["CNT_CORR_LEGS"]
        wins += run.counters["CNT_CORR_WINS"]
        windows += run.counters.get("CNT_WINDOWS", 0)
        if plan.group != "t2":
            details.append(f"{basis_name(plan)}: CNT_CORR_LEGS {run.counters['CNT_CORR_LEGS']}, "
                           f"CNT_CORR_WINS {run.counters['CNT_CORR_WINS']} of CNT_WINDOWS "
                           f"{run.counters.get('CNT_WINDOWS', 0)}")
    if chosen and chosen[0].group == "t2":
        for memory in (0, 1):
            own = [runs[plan.name] for plan in chosen if plan.memory == memory and
                   plan.name in runs and all(name in runs[plan.name].counters
                                             for name in PHASE2_COUNTERS)]
            details.append(f"memory {'XZ'[memory]}, {len(own)} experiments: CNT_CORR_LEGS "
                           f"{sum(run.counters['CNT_CORR_LEGS'] for run in own)}, CNT_CORR_WINS "
                           f"{sum(run.counters['CNT_CORR_WINS'] for run in own)} of CNT_WINDOWS "
                           f"{sum(run.counters.get('CNT_WINDOWS', 0) for run in own)}")
    report.figure(code, f"{title}, phase-2 windows (not a target)",
                  f"phase 2 ran in {legs} and committed in {wins} of {windows} windows", details,
                  block)


def basis_name(plan):
    return f"memory {'XZ'[plan.memory]}"


def protocol_of(args):
    return dict(rounds=args.rounds, trials=args.trials, trial_rounds=args.trial_rounds,
                correlated=args.correlated)


def other_counts(args, codes):
    """Verdicts of the same protocol at other block counts, from the folders to compare."""
    found = []
    for folder in getattr(args, "compare", None) or []:
        path = os.path.join(folder, "verdicts.json")
        if os.path.abspath(folder) == os.path.abspath(args.out) or not os.path.isfile(path):
            continue
        try:
            with open(path) as handle:
                data = json.load(handle)
        except (OSError, ValueError):
            continue
        if data.get("protocol") != protocol_of(args) or data.get("blocks") == args.blocks:
            continue
        found.append((data["blocks"], folder, data.get("figures", {})))
    return sorted(found, key=lambda item: item[0])


def best_entry(entries):
    ranked = [entry for entry in entries if entry["value"] is not None]
    if not ranked:
        return None
    return (min if ranked[0]["lower"] else max)(ranked, key=lambda entry: entry["value"])


def worst_entry(entries):
    ranked = [entry for entry in entries if entry["value"] is not None]
    if not ranked:
        return None
    return (max if ranked[0]["lower"] else min)(ranked, key=lambda entry: entry["value"])


def score(args, plans):
    cut_down = args.rounds < LONG_ROUNDS or args.trials < TRIALS or \
        args.trial_rounds != TRIAL_ROUNDS
    blocks = args.blocks
    report = Score(cut_down, blocks)
    runs, passed = load_runs(args, plans, report)
    codes = []
    for plan in plans:
        if plan.code not in codes:
            codes.append(plan.code)

    # Score each code and each block on its own, so that its lines do not depend on the others
    for code in codes:
        for group in ("t1", "t2", "t3"):
            chosen = [plan for plan in plans if plan.group == group and plan.code == code]
            setting = GROUPS[group]
            rounds = sum(plan.rounds for plan in chosen)
            report.say()
            report.say(f"== {code} {CODES[code]['label']}, {setting['title']}, p = "
                       f"{setting['p'] * 100:.1f} %: {len(chosen)} experiments of {rounds} rounds "
                       f"on {blocks} block{'s' if blocks > 1 else ''} each")
            for block in range(blocks):
                own = {plan.name: runs[(plan.name, block)] for plan in chosen
                       if (plan.name, block) in runs}
                if blocks > 1:
                    report.say(f"-- {code} block {block}")
                for plan in chosen:
                    experiment_line(report, plan, own.get(plan.name), block)
                complete = len(chosen) > 0 and all(plan.name in own for plan in chosen)
                if any(plan.corr_cap for plan in chosen):
                    score_phase2(report, code, setting["title"], chosen, own, block)
                if group == "t1":
                    score_latency(report, code, chosen, own, complete, block)
                elif group == "t2":
                    score_failures(report, args, code, chosen, own, complete, block)
                else:
                    score_activity(report, code, chosen, own, complete, block)
            if group == "t3":
                score_engine(report, code, chosen, runs, blocks)

    # List every figure of every code, then the checks of its experiments
    report.say()
    report.say("== summary")
    if cut_down:
        report.say(f"cut-down run ({args.rounds} rounds per long experiment, {args.trials} "
                   f"trials of {args.trial_rounds} rounds), so these figures are not the "
                   f"target measurement")
    report.say(f"{blocks} block{'s' if blocks > 1 else ''} running, correlated mode "
               + (f"set (phase-2 cap {args.correlated}) on Y-correlated noise" if args.correlated
                  else "clear on independent noise"))
    others = other_counts(args, codes)
    failed = {}
    combined = {}
    for code in codes:
        role = "the target measurement" if code == TARGET_CODE else "beside the target measurement"
        report.say(f"{code} {CODES[code]['label']}, {role}:")
        combined[code] = report.combined(code)
        for figure in combined[code]:
            summary_figure(report, args, code, figure, others)
        own = [(plan.name, block) for plan in plans if plan.code == code
               for block in range(plan.blocks)]
        failed[code] = [name if blocks == 1 else f"{name} block {block}"
                        for name, block in own if not passed.get((name, block), False)]
        report.say(f"{'PASS' if not failed[code] else 'FAIL':13s} testbench checks of the "
                   f"{len(own)} {code} block streams" + listing(failed[code]))

    # Give the target verdict from the [[72,12,6]] code and every miss of the others
    report.say()
    report.say("== verdict")
    for code in codes:
        figures = [(figure["name"], figure["word"]) for figure in combined[code]
                   if figure["word"] != "REPORTED"]
        unmet = [name for name, word in figures if word != "MET"]
        if any(word == "MISSED" for _, word in figures):
            word = "MISSED"
        elif failed[code]:
            word = "FAIL"
        else:
            word = "NOT MEASURED" if unmet else "MET"
        role = "target verdict" if code == TARGET_CODE else "reported beside it"
        text = f"{len(figures) - len(unmet)} of {len(figures)} figures met"
        if blocks > 1:
            text += f" by every one of {blocks} blocks"
        if unmet:
            text += f", not met: {'; '.join(unmet)}"
        if failed[code]:
            count = len(failed[code])
            text += f", testbench checks failed in {count} block stream{'s' if count > 1 else ''}"
        report.say(f"{word:13s} {role}, {code} {CODES[code]['label']}: {text}")
    if TARGET_CODE not in codes:
        report.say(f"{'NOT MEASURED':13s} target verdict, {TARGET_CODE} "
                   f"{CODES[TARGET_CODE]['label']}: not in the codes of this run")
    if cut_down:
        report.say(f"{'NOT MEASURED':13s} cut-down run, no verdict is the target measurement")
    with open(os.path.join(args.out, "summary.txt"), "w") as handle:
        handle.write("\n".join(report.lines) + "\n")

    # Keep the verdicts, so that a run at another block count can name the largest that meets
    with open(os.path.join(args.out, "verdicts.json"), "w") as handle:
        json.dump(dict(protocol=protocol_of(args), blocks=blocks, cut_down=cut_down,
                       figures={code: {figure["name"]: figure["word"]
                                       for figure in combined[code]} for code in codes}),
                  handle, indent=1)
    print(f"summary written to {os.path.join(args.out, 'summary.txt')}")
    any_failed = any(failed.values())
    return not any_failed and not cut_down and TARGET_CODE in codes and \
        all(entry["word"] in ("MET", "REPORTED") for entry in report.verdicts)


def summary_figure(report, args, code, figure, others):
    """One figure of a code, over every block, with the release 1.3 figure of a 1-block run."""
    entries = figure["entries"]
    word, name = figure["word"], figure["name"]
    if args.blocks == 1:
        entry = entries[0]
        report.say(f"{word:13s} {name}: {entry['figure']}")
        for text in entry["details"]:
            report.say(f"{'':13s}   {text}")
        release = release_figure(code, name, args.correlated)
        if release is not None:
            report.say(f"{'':13s}   release 1.3 (1-block build): {release}")
    else:
        met = sum(1 for entry in entries if entry["word"] == "MET")
        worst = worst_entry(entries)
        if word == "REPORTED":
            report.say(f"{word:13s} {name}")
        else:
            text = f"{met} of {len(entries)} blocks met"
            if worst is not None:
                text += f", worst block {worst['block']}: {worst['figure']}"
            report.say(f"{word:13s} {name}: {text}")
        for entry in entries:
            mark = "" if entry["word"] == "REPORTED" else f"{entry['word']}. "
            owner = "all blocks" if entry["block"] is None else f"block {entry['block']}"
            report.say(f"{'':13s}   {owner}: {mark}{entry['figure']}")
            for text in entry["details"]:
                report.say(f"{'':13s}     {text}")

    # Name the best figure of a miss and the largest block count that meets it
    if word != "MISSED":
        return
    best = best_entry(entries)
    if best is not None and args.blocks > 1:
        report.say(f"{'':13s}   best figure, block {best['block']}: {best['figure']}")
    meeting = [(count, folder) for count, folder, figures in others
               if figures.get(code, {}).get(name) == "MET"]
    measured = sorted(count for count, _, figures in others if name in figures.get(code, {}))
    if meeting:
        count, folder = max(meeting)
        report.say(f"{'':13s}   largest block count that meets it: {count} (run in {folder})")
    elif measured:
        report.say(f"{'':13s}   largest block count that meets it: none of the runs at "
                   f"{', '.join(str(count) for count in measured)} block(s)")
    else:
        report.say(f"{'':13s}   largest block count that meets it: not measured, run the same "
                   f"protocol with fewer blocks (TARGETS_BLOCKS) and score again")


def listing(names):
    if not names:
        return ""
    return f" ({len(names)} failed: {', '.join(names[:10])}{' and more' if len(names) > 10 else ''})"


def latency_figures(chosen, runs):
    """Port latencies of every window of the given experiments, the end windows apart."""
    figures = dict(latencies=[], ends=[], missing=0, stalls=0, backpressure=0, cross=[],
                   unconverged=0, forwards=0)
    for plan in chosen:
        run = runs.get(plan.name)
        if run is None:
            continue
        figures["stalls"] += run.values.get("stalls", 0)
        figures["backpressure"] += run.counters.get("CNT_BACKPRESSURE", 0)
        figures["unconverged"] += run.counters.get("CNT_UNCONVERGED", 0)
        figures["forwards"] += run.counters.get("CNT_FORWARDS", 0)
        for window in run.windows:
            if window["latency"] < 0:
                figures["missing"] += 1
                continue
            figures["latencies"].append(window["latency"])
            if run.end_window(window):
                figures["ends"].append((plan.name, window["basis"], window["k"],
                                        window["latency"]))
        block_worst = max((w["block_latency"] for w in run.windows), default=-1)
        figures["cross"].append((plan, block_worst, run.counters.get("CNT_MAX_LATENCY", -1)))
    latencies = figures["latencies"]
    count = len(latencies)
    ordered = sorted(latencies)
    figures.update(
        count=count,
        over=sum(1 for value in latencies if value > LATENCY_TYPICAL),
        worst=max(latencies, default=-1),
        allowed=math.floor((1.0 - LATENCY_FRACTION) * count + 1e-9),
        percentile=ordered[min(count - 1, math.ceil(LATENCY_FRACTION * count) - 1)] if count else -1,
        mean=sum(latencies) / max(count, 1),
        end_worst=max((item[3] for item in figures["ends"]), default=-1))
    return figures


def score_latency(report, code, chosen, runs, complete, block=0):
    total = latency_figures(chosen, runs)
    count, over = total["count"], total["over"]
    ok = complete and count > 0 and total["missing"] == 0
    report.say(f"latency: {count} windows, {total['missing']} without a time, {over} above "
               f"{LATENCY_TYPICAL} cycles ({total['allowed']} allowed), 99.9th percentile "
               f"{total['percentile']}, largest {total['worst']}, mean {total['mean']:.0f}")
    report.say("end windows (last round L of their basis), counted above as well:")
    for name, basis, k, latency in total["ends"]:
        report.say(f"  {name} basis {'XZ'[basis]} window {k}: {latency} cycles")

    # Not a target: the port figure from the block's own reference against the counter
    cross = []
    for plan, block_worst, counter in total["cross"]:
        agree = abs(block_worst - counter) <= COUNTER_TOLERANCE
        report.say(f"cross-check {plan.name}{'' if plan.blocks == 1 else f' block {block}'}: port {block_worst} cycles from the block's "
                   f"reference (the flagged or readout beat for the last windows), "
                   f"CNT_MAX_LATENCY {counter}, {'agree' if agree else 'differ'} within "
                   f"{COUNTER_TOLERANCE}")
        cross.append(f"{basis_name(plan)}: port {block_worst}, CNT_MAX_LATENCY {counter}, "
                     f"{'agree' if agree else 'differ'} within {COUNTER_TOLERANCE}")

    # Break each figure down by memory basis
    backpressure, latency, largest = [], [], []
    for plan in chosen:
        if plan.name not in runs:
            continue
        one = latency_figures([plan], runs)
        ends = ", ".join(f"{'XZ'[basis]} window {k} {value}"
                         for _, basis, k, value in one["ends"]) or "none"
        backpressure.append(f"{basis_name(plan)}: CNT_BACKPRESSURE {one['backpressure']}, "
                            f"stream waited {one['stalls']} cycles")
        latency.append(f"{basis_name(plan)}: {one['count'] - one['over']} of {one['count']} "
                       f"windows within {LATENCY_TYPICAL} cycles, 99.9th percentile "
                       f"{one['percentile']}, mean {one['mean']:.0f}, unconverged "
                       f"{one['unconverged']}, forwards {one['forwards']}")
        largest.append(f"{basis_name(plan)}: largest {one['worst']}, end windows {ends}")

    report.verdict(code, FIGURE_BACKPRESSURE,
                   (total["backpressure"] == 0 and total["stalls"] == 0) if complete else None,
                   f"CNT_BACKPRESSURE summed {total['backpressure']}, stream waited "
                   f"{total['stalls']} cycles", "0", backpressure,
                   total["backpressure"] + total["stalls"], True, block)
    report.verdict(code, FIGURE_WITHIN,
                   (over <= total["allowed"]) if ok else None,
                   f"{count - over} of {count} windows "
                   f"({100.0 * (count - over) / max(count, 1):.3f} %) within {LATENCY_TYPICAL} "
                   f"cycles, 99.9th percentile {total['percentile']}",
                   f"at most {LATENCY_TYPICAL} cycles for 99.9 %", latency,
                   (count - over) / count if count else None, False, block)
    report.verdict(code, FIGURE_LARGEST,
                   (total["worst"] <= LATENCY_LIMIT) if ok else None,
                   f"largest {total['worst']} cycles, end windows at most {total['end_worst']}",
                   f"never above {LATENCY_LIMIT}", largest,
                   total["worst"] if count else None, True, block)
    report.figure(code, "target 1, port latency against CNT_MAX_LATENCY (not a target)",
                  f"{sum(1 for text in cross if 'agree' in text)} of {len(cross)} experiments "
                  f"agree within {COUNTER_TOLERANCE} cycles", cross, block)


def score_failures(report, args, code, chosen, runs, complete, block=0):
    # Per memory basis and observable: trials, hardware and model failures
    final = {}
    differ = {0: 0, 1: 0}
    trials = {0: 0, 1: 0}
    broken = not complete
    phase2 = dict(block=[0, 0], model=[0, 0])
    for plan in chosen:
        run = runs.get(plan.name)
        folder = plan.folder(args.out, block)
        if run is None:
            continue
        try:
            truth = read_truth(os.path.join(folder, "truth.txt"))
            model, model_phase2 = read_float(os.path.join(folder, "float.txt"))
        except (OSError, ValueError) as error:
            report.say(f"{plan.name}: float model output missing ({error})")
            broken = True
            continue
        basis = plan.memory
        last = run.last.get(basis, -1)
        expected = last // 4 + 1 if last >= 0 else 0
        hardware_windows = sorted(k for b, k in run.frames if b == basis)
        model_windows = sorted(k for b, k in model if b == basis)
        if expected == 0 or hardware_windows != list(range(expected)) or \
                model_windows != list(range(expected)):
            report.say(f"{plan.name}: {len(hardware_windows)} hardware and {len(model_windows)} "
                       f"model windows in the memory basis, expected {expected}")
            broken = True
            continue
        hardware = model_total = true = 0
        for k in range(expected):
            rounds = list(window_rounds(k, last))
            if sorted(run.frames[(basis, k)]) != rounds or sorted(model[(basis, k)]) != rounds:
                report.say(f"{plan.name} window {k}: committed rounds differ from {rounds[0]} "
                           f"to {rounds[-1]}")
                broken = True
            for r in rounds:
                hardware ^= run.frames[(basis, k)].get(r, 0)
                model_total ^= model[(basis, k)].get(r, 0)
                true ^= truth[basis].get(r, 0)
        trials[basis] += 1
        differ[basis] += int(hardware != model_total)
        if plan.corr_cap:
            phase2["block"][0] += run.counters.get("CNT_CORR_LEGS", 0)
            phase2["block"][1] += run.counters.get("CNT_CORR_WINS", 0)
            for basis_counts in model_phase2.values():
                phase2["model"][0] += basis_counts[0]
                phase2["model"][1] += basis_counts[1]
        for bit in range(observable_count(plan.code, basis)):
            entry = final.setdefault((basis, bit), [0, 0, 0])
            entry[0] += 1
            entry[1] += ((hardware ^ true) >> bit) & 1
            entry[2] += ((model_total ^ true) >> bit) & 1

    # Each experiment is one trial in its memory basis
    outside = []
    bases = {}
    report.say("logical failures per observable, one trial per experiment in its memory basis, "
               "the block against the float model's 95 % Wilson interval at the same trials:")
    for (basis, bit), (count, hardware, model_count) in sorted(final.items()):
        low, high = wilson(model_count, count)
        inside = count * low <= hardware <= count * high
        if not inside:
            outside.append(f"{'XZ'[basis]} observable {bit}")
        entry = bases.setdefault(basis, dict(observables=0, inside=0, block=0, model=0,
                                             widest=(0.0, 0.0)))
        entry["observables"] += 1
        entry["inside"] += int(inside)
        entry["block"] += hardware
        entry["model"] += model_count
        if count * high > entry["widest"][1]:
            entry["widest"] = (count * low, count * high)
        report.say(f"  {code} memory {'XZ'[basis]} observable {bit:2d}: block {hardware}, "
                   f"model {model_count} of {count} trials, interval "
                   f"[{count * low:.2f}, {count * high:.2f}]{'' if inside else ' OUTSIDE'}")
    report.say(f"experiments whose observable flips differ between the block and the model: "
               f"{differ[0] + differ[1]}")

    # Break the figure down by memory basis
    details = []
    comparison = []
    for basis in (0, 1):
        entry = bases.get(basis)
        if entry is None:
            details.append(f"memory {'XZ'[basis]}: no trials scored")
            continue
        low, high = entry["widest"]
        details.append(f"memory {'XZ'[basis]}: {entry['inside']} of {entry['observables']} "
                       f"observables inside, block {entry['block']} and model {entry['model']} "
                       f"failures in all, widest interval [{low:.2f}, {high:.2f}] of "
                       f"{trials[basis]} trials")
        comparison.append(f"memory {'XZ'[basis]}: {differ[basis]} of {trials[basis]} experiments")
    ok = None if (broken or not final) else not outside
    report.verdict(code, FIGURE_FAILURES, ok,
                   f"{len(final) - len(outside)} of {len(final)} observables inside"
                   + (f", outside: {', '.join(outside)}" if outside else ""),
                   "within the float model's 95 % interval", details,
                   (len(final) - len(outside)) / len(final) if final else None, False, block)
    report.figure(code, "target 2, observable flips that differ from the float model",
                  f"{differ[0] + differ[1]} of {trials[0] + trials[1]} experiments", comparison,
                  block)
    if any(plan.corr_cap for plan in chosen):
        report.figure(code, "target 2, phase-2 windows of the block and the float model "
                      "(not a target)",
                      f"phase 2 ran in {phase2['block'][0]} windows of the block and "
                      f"{phase2['model'][0]} of the model, committed in {phase2['block'][1]} "
                      f"and {phase2['model'][1]}", (), block)


def activity_figures(chosen, runs):
    """Per-block engine cycles and SRAM accesses over the experiments, with the testbench's own
    counts beside the counters."""
    totals = dict(engine=0, cycles=0, sram=0, rounds=0, issued=0, run_cycles=0, last_frame=0,
                  accepted=0, unchecked=0, disagree=[])
    for plan in chosen:
        run = runs.get(plan.name)
        if run is None:
            continue
        counters = run.counters
        engine = counters.get("CNT_ENGINE_BLOCK", -1)
        issued = run.values.get("issued", -1)
        cycles = counters.get("CNT_CYCLES", 0)
        run_cycles = run.values.get("cycles", 0)
        totals["engine"] += engine
        totals["cycles"] += cycles
        totals["sram"] += counters.get("CNT_SRAM", 0)
        totals["rounds"] += counters.get("CNT_ROUNDS", 0)
        totals["issued"] += issued
        totals["run_cycles"] += run_cycles
        totals["last_frame"] += run.values.get("last_frame", 0)
        totals["accepted"] += run.values.get("rounds", -1)

        # Take a counter only where the testbench's own count agrees with it
        if engine < 0 or issued < 0:
            totals["unchecked"] += 1
        elif issued != engine:
            totals["disagree"].append(f"{plan.name}: CNT_ENGINE_BLOCK {engine}, testbench "
                                      f"{issued} issue cycles")
        # The testbench sees DRAINED only at its next poll, after the other blocks' drains, so
        # CNT_CYCLES lies between the last frame beat and that poll
        last_frame = run.values.get("last_frame", -1)
        if last_frame < 0:
            totals["unchecked"] += 1
        elif not last_frame <= cycles <= run_cycles + 2:
            totals["disagree"].append(f"{plan.name}: CNT_CYCLES {cycles}, testbench last frame "
                                      f"beat {last_frame} and DRAINED poll {run_cycles} cycles "
                                      f"after RUN")
        if counters.get("CNT_ROUNDS", 0) != run.values.get("rounds", -1):
            totals["disagree"].append(f"{plan.name}: CNT_ROUNDS {counters.get('CNT_ROUNDS', 0)}, "
                                      f"testbench {run.values.get('rounds')} rounds accepted")
    totals["fraction"] = totals["engine"] / totals["cycles"] if totals["cycles"] else float("nan")
    totals["per_round"] = totals["sram"] / totals["rounds"] if totals["rounds"] else float("nan")
    return totals


def score_activity(report, code, chosen, runs, complete, block=0):
    total = activity_figures(chosen, runs)
    checked = complete and total["cycles"] > 0 and not total["disagree"] and \
        total["unchecked"] == 0
    for text in total["disagree"]:
        report.say(f"counter and testbench differ, {text}")
    if total["unchecked"]:
        report.say(f"{total['unchecked']} of the counters lack the testbench count to check them "
                   f"against, observations written before the block count")
    engine_details, sram_details = [], []
    for plan in chosen:
        if plan.name not in runs:
            continue
        one = activity_figures([plan], runs)
        engine_details.append(f"{basis_name(plan)}: CNT_ENGINE_BLOCK {one['engine']} (testbench "
                              f"{one['issued']}) of CNT_CYCLES {one['cycles']} (testbench "
                              f"{one['last_frame']} to {one['run_cycles']}), "
                              f"{100.0 * one['fraction']:.2f} %")
        sram_details.append(f"{basis_name(plan)}: CNT_SRAM {one['sram']} over CNT_ROUNDS "
                            f"{one['rounds']}, {one['per_round']:.1f} per round")
    report.verdict(code, FIGURE_ENGINE_BLOCK,
                   (total["fraction"] <= ENGINE_FRACTION_LIMIT) if checked else None,
                   f"CNT_ENGINE_BLOCK {total['engine']} of CNT_CYCLES {total['cycles']}, "
                   f"{100.0 * total['fraction']:.2f} %", "at most 25 %", engine_details,
                   total["fraction"] if total["cycles"] else None, True, block)
    report.verdict(code, FIGURE_SRAM,
                   (total["per_round"] < SRAM_PER_ROUND_LIMIT) if checked and total["rounds"]
                   else None,
                   f"CNT_SRAM {total['sram']} over CNT_ROUNDS {total['rounds']}, "
                   f"{total['per_round']:.1f} per round", "below 2,000", sram_details,
                   total["per_round"] if total["rounds"] else None, True, block)


def score_engine(report, code, chosen, runs, blocks):
    """The whole engine's active fraction, a target with one block running and reported beside
    the per-block figures with more. Every block's observations carry the same global counters,
    so block 0's are taken."""
    active = total = issued = 0
    complete = bool(chosen)
    details = []
    for plan in chosen:
        run = runs.get((plan.name, 0))
        if run is None:
            complete = False
            continue
        one_active, one_total = engine_counts(run)
        one_issued = sum(runs[(plan.name, block)].values.get("issued", 0)
                         for block in range(blocks) if (plan.name, block) in runs)
        active += one_active
        total += one_total
        issued += one_issued
        details.append(f"{basis_name(plan)}: CNT_ENGINE_ACTIVE {one_active} of CNT_TOTAL "
                       f"{one_total}, {100.0 * one_active / max(one_total, 1):.2f} %, {one_issued} "
                       f"issue cycles of all blocks in the testbench")
        if one_issued > one_active or one_active > one_total:
            report.say(f"{plan.name}: issue cycles {one_issued}, CNT_ENGINE_ACTIVE {one_active} "
                       f"and CNT_TOTAL {one_total} out of order")
            complete = False
    fraction = active / total if total else float("nan")
    figure = f"CNT_ENGINE_ACTIVE {active} of CNT_TOTAL {total}, {100.0 * fraction:.2f} %"
    if blocks == 1:
        report.verdict(code, FIGURE_ENGINE,
                       (fraction <= ENGINE_FRACTION_LIMIT) if complete and total else None,
                       figure, "at most 25 %", details, fraction if total else None, True, 0)
    else:
        report.figure(code, f"{FIGURE_ENGINE}, whole engine over {blocks} blocks (not a target)",
                      figure, details, None)


def memory_flips(frames, basis, last):
    """XOR of the frame updates of the memory basis over its committed rounds, or None when a
    window or a round is missing."""
    total = 0
    for k in range(last // 4 + 1):
        rounds = list(window_rounds(k, last))
        window = frames.get((basis, k))
        if window is None or sorted(window) != rounds:
            return None
        for r in rounds:
            total ^= window[r]
    return total


def truth_flips(truth, basis, last):
    total = 0
    for r in range(last + 1):
        total ^= truth[basis].get(r, 0)
    return total


def model_outcome(spec):
    """Bit-exact decode of one benefit plan without cuts: (flips, true flips)."""
    plan = Plan.parse(spec)
    image, words, experiment = stimulus(plan)
    decoder = kao_decode.Decoder(words)
    raws = [[tuple(word) for word in experiment.raw[basis]] for basis in (0, 1)]
    results = decoder.decode_pair(raws, experiment.last)
    basis = plan.memory
    model = decoder.bases[basis]
    frames = {}
    for result in results[basis]:
        window = frames.setdefault((basis, result["k"]), {})
        for q in range(min(4, result["held"])):
            frame = 0
            for value in model.obs[:, :model.z][result["hard"][q, :, :model.z].astype(bool)]:
                frame ^= int(value)
            window[4 * result["k"] + q] = frame
    last = experiment.last[basis]
    true = 0
    for flips in experiment.observable_flips(basis)[:last + 1]:
        true ^= flips
    return memory_flips(frames, basis, last), true


def score_benefit(report, plans, outcomes, source):
    """Logical failures per observable with the mode set and clear on the same samples."""
    complete = True
    for code in dict.fromkeys(plan.code for plan in plans):
        report.say()
        report.say(f"== {code} {CODES[code]['label']}, {BENEFIT['title']} at p = "
                   f"{BENEFIT['p'] * 100:.1f} % with Y-correlated noise, {source}")
        for memory in (0, 1):
            pairs = {}
            for plan in plans:
                if plan.code == code and plan.memory == memory:
                    pairs.setdefault(plan.seed, {})[plan.corr_cap > 0] = outcomes.get(plan.name)
            usable = [(pair[True], pair[False]) for pair in pairs.values()
                      if pair.get(True) and pair.get(False) and pair[True][1] == pair[False][1]]
            if len(usable) != len(pairs):
                report.say(f"memory {'XZ'[memory]}: {len(pairs) - len(usable)} of {len(pairs)} "
                           f"pairs without a usable outcome in both modes")
                complete = False
            if not usable:
                continue

            # Count failures and the trials that fail in one mode only
            worse_set = sum(1 for (flips, true), (other, _) in usable
                            if flips != true and other == true)
            worse_clear = sum(1 for (flips, true), (other, _) in usable
                              if flips == true and other != true)
            report.say(f"memory {'XZ'[memory]}: {len(usable)} trials, a logical failure with "
                       f"the mode set {sum(1 for (f, t), _ in usable if f != t)} times and "
                       f"clear {sum(1 for _, (f, t) in usable if f != t)} times, only set "
                       f"{worse_set}, only clear {worse_clear}")
            for bit in range(observable_count(code, memory)):
                counts = [sum(((flips ^ true) >> bit) & 1 for flips, true in side)
                          for side in zip(*usable)]
                intervals = [wilson(count, len(usable)) for count in counts]
                report.say(f"  observable {bit:2d}: set {counts[0]}, clear {counts[1]} of "
                           f"{len(usable)}, intervals [{intervals[0][0] * len(usable):.2f}, "
                           f"{intervals[0][1] * len(usable):.2f}] and "
                           f"[{intervals[1][0] * len(usable):.2f}, "
                           f"{intervals[1][1] * len(usable):.2f}]")
    return complete


def print_seeds(plans):
    for code in CODES:
        for group, setting in GROUPS.items():
            for memory in (0, 1):
                chosen = [plan for plan in plans
                          if plan.code == code and plan.group == group and plan.memory == memory]
                if chosen:
                    seeds = sorted(plan.seed for plan in chosen)
                    print(f"  {code} {setting['title']}: memory basis {'XZ'[memory]}, p "
                          f"{setting['p']}, {len(chosen)} experiment(s) of {chosen[0].rounds} "
                          f"rounds, seeds {seeds[0]}"
                          + (f" to {seeds[-1]}" if len(seeds) > 1 else ""), flush=True)
    blocks = max((plan.blocks for plan in plans), default=1)
    if blocks > 1:
        print(f"  {blocks} blocks per experiment: block 0 takes the fault seed above, and each "
              f"further block draws its own from that seed and its index (seeds.txt of the run)",
              flush=True)


def built_blocks(tb):
    """Block count of a testbench build, from the stamp beside its object folder."""
    try:
        with open(os.path.join(os.path.dirname(os.path.dirname(tb)), "blocks.txt")) as handle:
            return int(handle.read().split()[0])
    except (OSError, ValueError, IndexError):
        return None


def write_seeds(out, plans):
    """Image and fault seed of every block of every experiment of the run."""
    with open(os.path.join(out, "seeds.txt"), "w") as handle:
        handle.write("// experiment block image_seed fault_seed\n")
        for plan in plans:
            handle.write("\n".join(seed_lines(plan)) + "\n")
    print(f"targets: seeds of {sum(plan.blocks for plan in plans)} block streams written to "
          f"{os.path.join(out, 'seeds.txt')}", flush=True)


def add_protocol(parser):
    parser.add_argument("--codes", default="bb72")
    parser.add_argument("--rounds", type=int, default=LONG_ROUNDS,
                        help="syndrome rounds of each target 1 and 3 experiment")
    parser.add_argument("--trials", type=int, default=TRIALS,
                        help="target 2 experiments per code and memory basis")
    parser.add_argument("--trial-rounds", type=int, default=TRIAL_ROUNDS,
                        help="syndrome rounds of each target 2 experiment")
    parser.add_argument("--batch", type=int, default=BATCH,
                        help="target 2 experiments per simulation")
    parser.add_argument("--correlated", type=int, default=0, metavar="CAP",
                        help="phase-2 cap: run every experiment in correlated mode on "
                        "Y-correlated noise (0 keeps the mode clear and the noise independent)")
    parser.add_argument("--blocks", type=int, default=1,
                        help="blocks running at once in each experiment, each on a stream of "
                        "its own")
    parser.add_argument("--compare", nargs="*", default=[],
                        help="folders of runs at other block counts, for the largest count "
                        "that meets a missed figure")


def benefit(args, codes):
    """Run or score the benefit protocol, or decode it with the bit-exact model."""
    plans = make_benefit_plan(codes, args.trials, args.trial_rounds,
                              args.correlated or BENEFIT_CAP)
    print(f"targets: benefit protocol, {len(plans) // 2} Y-correlated experiments of "
          f"{args.trial_rounds} rounds, each with the mode set (phase-2 cap "
          f"{args.correlated or BENEFIT_CAP}) and clear", flush=True)
    report = Score(args.trials < TRIALS or args.trial_rounds != TRIAL_ROUNDS)
    outcomes = {}
    if args.command == "benefit-model":
        with concurrent.futures.ProcessPoolExecutor(max(1, args.parallel)) as pool:
            specs = [plan.spec() for plan in plans]
            for count, (plan, outcome) in enumerate(zip(plans, pool.map(model_outcome, specs)), 1):
                outcomes[plan.name] = outcome if outcome[0] is not None else None
                if count % 50 == 0 or count == len(plans):
                    print(f"targets: {count} of {len(plans)} decoded", flush=True)
        complete = score_benefit(report, plans, outcomes, "kao_decode.py without cuts")
        if report.cut_down:
            report.say("cut-down run, not the protocol of 400 trials of 50 rounds")
        return complete

    # Run the pairs on the testbench, then read their frames
    if args.command == "benefit":
        if not os.access(args.tb, os.X_OK):
            sys.exit(f"targets: testbench binary {args.tb} not found")
        if os.path.isdir(args.out):
            shutil.rmtree(args.out)
        os.makedirs(args.out)
        Runner(args, make_jobs(plans, args.batch)).run()
    runs, passed = load_runs(args, plans, report)
    for plan in plans:
        run = runs.get((plan.name, 0))
        if run is None or not passed[(plan.name, 0)]:
            continue
        try:
            truth = read_truth(os.path.join(args.out, plan.name, "truth.txt"))
        except OSError as error:
            report.say(f"{plan.name}: no truth ({error})")
            continue
        last = run.last.get(plan.memory, -1)
        flips = memory_flips(run.frames, plan.memory, last)
        if flips is not None and last >= 0:
            outcomes[plan.name] = (flips, truth_flips(truth, plan.memory, last))
    complete = score_benefit(report, plans, outcomes, "the block on the testbench")
    if report.cut_down:
        report.say("cut-down run, not the protocol of 400 trials of 50 rounds")
    with open(os.path.join(args.out, "benefit.txt"), "w") as handle:
        handle.write("\n".join(report.lines) + "\n")
    return complete and all(passed.values())


def calibrate(args, codes):
    """Mode-clear failures of the benefit samples at each candidate rate, on the model only."""
    rates = [float(rate) for rate in args.rates.replace(",", " ").split()]
    complete = True
    for p in rates:
        plans = make_calibration_plan(codes, p, args.trials, args.trial_rounds)
        print(f"targets: calibration at p = {p * 100:.2f} %, {len(plans)} Y-correlated "
              f"experiments of {args.trial_rounds} rounds with the mode clear", flush=True)
        outcomes = {}
        with concurrent.futures.ProcessPoolExecutor(max(1, args.parallel)) as pool:
            specs = [plan.spec() for plan in plans]
            for count, (plan, outcome) in enumerate(zip(plans, pool.map(model_outcome, specs)), 1):
                outcomes[plan.name] = outcome
                if count % 50 == 0 or count == len(plans):
                    print(f"targets: {count} of {len(plans)} decoded", flush=True)

        # Count the trials with a logical failure per code and memory basis
        for code in codes:
            for memory in (0, 1):
                chosen = [plan for plan in plans if plan.code == code and plan.memory == memory]
                usable = [outcomes[plan.name] for plan in chosen
                          if outcomes[plan.name][0] is not None]
                failures = sum(1 for flips, true in usable if flips != true)
                low, high = wilson(failures, len(usable))
                seeds = f"seeds {chosen[0].seed} to {chosen[-1].seed}"
                if len(usable) != len(chosen):
                    complete = False
                    seeds += f", {len(chosen) - len(usable)} without an outcome"
                fraction = failures / max(1, len(usable))
                print(f"calibration {code} memory {'XZ'[memory]} p {p}: {failures} of "
                      f"{len(usable)} fail with the mode clear ({fraction:.1%}, interval "
                      f"{low:.1%} to {high:.1%}), {seeds}", flush=True)
    return complete


def main():
    parser = argparse.ArgumentParser(description="Customer target measurements")
    commands = parser.add_subparsers(dest="command", required=True)

    run_parser = commands.add_parser("run", help="run every experiment, then score them")
    run_parser.add_argument("--tb", required=True, help="top-level testbench binary")
    run_parser.add_argument("--out", required=True)
    run_parser.add_argument("--parallel", type=int, default=4)
    run_parser.add_argument("--progress", type=float, default=60.0, help="seconds between reports")
    run_parser.add_argument("--resume", action="store_true",
                            help="keep the output folder and run only the simulations that "
                            "did not finish")
    add_protocol(run_parser)

    score_parser = commands.add_parser("score", help="score the experiments of a finished run")
    score_parser.add_argument("--out", required=True)
    add_protocol(score_parser)

    seeds_parser = commands.add_parser("seeds", help="list the seeds and check them for clashes")
    add_protocol(seeds_parser)

    benefit_parser = commands.add_parser(
        "benefit", help="run the benefit experiments on the testbench, then score them")
    benefit_parser.add_argument("--tb", required=True, help="top-level testbench binary")
    benefit_parser.add_argument("--out", required=True)
    benefit_parser.add_argument("--parallel", type=int, default=4)
    benefit_parser.add_argument("--progress", type=float, default=60.0)
    add_protocol(benefit_parser)

    benefit_score_parser = commands.add_parser("benefit-score",
                                               help="score the benefit experiments of a run")
    benefit_score_parser.add_argument("--out", required=True)
    add_protocol(benefit_score_parser)

    benefit_model_parser = commands.add_parser(
        "benefit-model", help="decode the benefit experiments with kao_decode.py, without cuts")
    benefit_model_parser.add_argument("--parallel", type=int, default=2)
    add_protocol(benefit_model_parser)

    calibrate_parser = commands.add_parser(
        "benefit-calibrate", help="mode-clear failures of the model at candidate benefit rates")
    calibrate_parser.add_argument("--rates", default=CALIBRATION["rates"])
    calibrate_parser.add_argument("--parallel", type=int, default=2)
    add_protocol(calibrate_parser)
    calibrate_parser.set_defaults(trials=CALIBRATION["trials"])

    prepare_parser = commands.add_parser("prepare", help="stimulus and float decoding")
    prepare_parser.add_argument("--plans", required=True,
                                help="file of experiments, one per line with its folder")
    args = parser.parse_args()

    if args.command == "prepare":
        with open(args.plans) as handle:
            for line in handle:
                if line.strip():
                    spec, folder = line.rsplit(None, 1)
                    prepare(Plan.parse(spec), folder)
        return

    # Round beats carry the round modulo 65,536
    for value in (args.rounds, args.trial_rounds):
        if not 0 < value < 65535:
            sys.exit(f"targets: {value} rounds per experiment, expected 1 to 65,534")
    if args.trials < 1 or args.batch < 1:
        sys.exit("targets: --trials and --batch must be at least 1")
    codes = args.codes.replace(",", " ").split()
    unknown = [code for code in codes if code not in CODES]
    if not codes or unknown or len(set(codes)) != len(codes):
        sys.exit(f"targets: codes '{args.codes}', expected each of {', '.join(CODES)} at most once")
    if not 0 <= args.correlated <= 63:
        sys.exit(f"targets: phase-2 cap {args.correlated}, expected 0 to 63")
    if not 1 <= args.blocks <= MAX_BLOCKS:
        sys.exit(f"targets: {args.blocks} blocks, expected 1 to {MAX_BLOCKS}")
    if args.blocks > 1 and args.command.startswith("benefit"):
        sys.exit("targets: the benefit protocol runs on one block")
    plans = make_plan(codes, args.rounds, args.trials, args.trial_rounds, args.correlated,
                      args.blocks)
    if args.command == "benefit-calibrate":
        if 2 * args.trials > CALIBRATION["step"]:
            sys.exit(f"targets: at most {CALIBRATION['step'] // 2} calibration trials per basis")

        # Check the seeds against the protocol as run, not against the calibration trials
        check_seeds(argparse.Namespace(**{**vars(args), "trials": TRIALS}))
        sys.exit(0 if calibrate(args, codes) else 1)
    if args.command.startswith("benefit"):
        check_seeds(args)
        sys.exit(0 if benefit(args, codes) else 1)

    # Refuse to run or score a protocol whose seeds clash
    if args.command == "seeds":
        print_seeds(plans)
    check_seeds(args)
    if args.command == "seeds":
        return
    if args.command == "score":
        sys.exit(0 if score(args, plans) else 1)

    # Start from an empty folder so no earlier experiment is mixed in
    if not os.access(args.tb, os.X_OK):
        sys.exit(f"targets: testbench binary {args.tb} not found")
    built = built_blocks(args.tb)
    if built is not None and built < args.blocks:
        sys.exit(f"targets: {args.blocks} blocks asked for, but {args.tb} has {built}")
    jobs = make_jobs(plans, args.batch)
    if args.resume and os.path.isdir(args.out):
        left = [job for job in jobs if not job_finished(args.out, job)]
        print(f"targets: resuming in {args.out}, {len(jobs) - len(left)} of {len(jobs)} "
              f"simulations finished before, {len(left)} to run", flush=True)
        jobs = left
    else:
        if os.path.isdir(args.out):
            shutil.rmtree(args.out)
        os.makedirs(args.out)
    print(f"targets: {len(plans)} experiments of {args.blocks} block(s) in {len(jobs)} simulations "
          f"on {args.parallel} parallel runs, codes {args.codes}, output in {args.out}",
          flush=True)
    print_seeds(plans)
    write_seeds(args.out, plans)
    start = time.time()
    Runner(args, jobs).run()
    print(f"targets: all simulations ended after {(time.time() - start) / 60:.1f} min", flush=True)
    sys.exit(0 if score(args, plans) else 1)


if __name__ == "__main__":
    main()
