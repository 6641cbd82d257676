#!/usr/bin/env python3
"""Mutant runner"""

import argparse
import csv
import difflib
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

COLUMNS = ["id", "file", "line", "kind", "operator", "old", "new", "test", "waiver"]
COPY_ITEMS = ["rtl", "dv"]
MAX_WAIVERS = 2

KILLED = "killed"
SURVIVED = "survived"
WAIVED = "waived"
UNBUILT = "not built"
TIMEOUT = "time-out"
ERROR = "error"
EQUIVALENT = "equivalent"
UNPROVED = "unproved"


# Tests and proofs by the wall time of one mutant run, slowest first, so that the
# long runs start early and the short ones fill the end. Unlisted tests go last.
# The proofs lead because a test build takes most of its objects from ccache.
SLOW_FIRST = ["eqy:dv/mutants/kao_csr_loader.eqy", "eqy:dv/mutants/kao_dma.eqy",
              "eqy:dv/mutants/kao_window_patch.eqy", "eqy:dv/mutants/kao_cnu.eqy",
              "csr", "relay", "csr_settle", "window", "cnu", "commit", "ingress", "post", "secded",
              "sched", "msg", "dma", "conv"]


def build_rank(test):
    return SLOW_FIRST.index(test) if test in SLOW_FIRST else len(SLOW_FIRST)


def read_table(path):
    """Rows of the table, with every column filled in as the format asks."""
    problems = []
    with open(path, encoding="utf-8", newline="") as handle:
        text = [line for line in handle if not line.startswith("#")]
        reader = csv.DictReader(text, delimiter="\t")
        if reader.fieldnames != COLUMNS:
            sys.exit(f"mutants: {path} has columns {reader.fieldnames}, expected {COLUMNS}")
        rows = list(reader)
    seen = set()
    for number, row in enumerate(rows, start=1):
        if None in row or any(row[name] is None for name in COLUMNS):
            problems.append(f"row {number} has the wrong number of fields")
            continue
        for name in ("id", "file", "line", "kind", "operator", "old", "new", "test"):
            if not row[name].strip():
                problems.append(f"row {number} has an empty {name}")
        if row["id"] in seen:
            problems.append(f"row {number} repeats id {row['id']}")
        seen.add(row["id"])
        if not row["line"].isdigit():
            problems.append(f"row {number} has line '{row['line']}'")
        if row["kind"] not in ("control", "datapath"):
            problems.append(f"row {number} has kind '{row['kind']}'")
        if row["old"] == row["new"]:
            problems.append(f"row {number} changes nothing")
    waivers = [row["id"] for row in rows if row.get("waiver", "").strip()]
    if len(waivers) > MAX_WAIVERS:
        problems.append(f"{len(waivers)} rows are waived ({', '.join(waivers)}), at most {MAX_WAIVERS}")
    if problems:
        for problem in problems:
            print(f"mutants: {path}: {problem}")
        sys.exit(1)
    return rows


def locate(row, root):
    """Line index of the row's old text, and a note when it is not at the drawn line."""
    path = os.path.join(root, row["file"])
    if not os.path.isfile(path):
        return None, f"{row['file']} not found"
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if 0 <= index < len(lines) and lines[index].strip() == row["old"]:
        return index, ""
    found = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    if len(found) == 1:
        return found[0], f"old text moved to line {found[0] + 1}"
    if found:
        places = ", ".join(str(number + 1) for number in found)
        return None, f"old text not at line {row['line']} and found at {len(found)} lines ({places})"
    return None, f"old text not found in {row['file']}"


def follow(rows, table, root, revision):
    """Rewrite the file and line of rows whose old text moved unchanged since a revision."""
    sources = {}

    def lines_of(path):
        if path not in sources:
            with open(os.path.join(root, path), encoding="utf-8") as handle:
                sources[path] = handle.read().split("\n")
        return sources[path]

    moved = 0
    for row in rows:
        index, note = locate(row, root)
        if index is not None and not note:
            continue
        target = None
        # Map the drawn line through the changes of its own file
        if os.path.isfile(os.path.join(root, row["file"])):
            before = subprocess.run(["git", "show", f"{revision}:{row['file']}"], cwd=root,
                                    capture_output=True, text=True).stdout.split("\n")
            number = int(row["line"]) - 1
            if number < len(before) and before[number].strip() == row["old"]:
                after = lines_of(row["file"])
                matcher = difflib.SequenceMatcher(None, before, after, autojunk=False)
                for start, begin, size in matcher.get_matching_blocks():
                    if start <= number < start + size and after[begin + number - start].strip() == row["old"]:
                        target = (row["file"], begin + number - start)
        # Else take the only copy of the text in the RTL
        if target is None:
            found = []
            for name in sorted(os.listdir(os.path.join(root, "rtl"))):
                if name.endswith(".sv"):
                    path = f"rtl/{name}"
                    found += [(path, number) for number, text in enumerate(lines_of(path))
                              if text.strip() == row["old"]]
            if len(found) == 1:
                target = found[0]
        if target is None:
            print(f"mutants: row {row['id']} {row['file']}:{row['line']}: {note}, not followed")
            continue
        print(f"mutants: row {row['id']} {row['file']}:{row['line']} -> {target[0]}:{target[1] + 1}")
        row["file"], row["line"] = target[0], str(target[1] + 1)
        moved += 1

    # Rewrite only the file and line fields, keeping every other byte
    with open(table, encoding="utf-8") as handle:
        text = handle.read().split("\n")
    by_id = {row["id"]: row for row in rows}
    for position, line in enumerate(text):
        fields = line.split("\t")
        if len(fields) == len(COLUMNS) and fields[0] in by_id:
            fields[1], fields[2] = by_id[fields[0]]["file"], by_id[fields[0]]["line"]
            text[position] = "\t".join(fields)
    with open(table, "w", encoding="utf-8") as handle:
        handle.write("\n".join(text))
    print(f"mutants: {moved} rows followed")


def copy_tree(root, tree):
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    for item in COPY_ITEMS:
        shutil.copytree(os.path.join(root, item), os.path.join(tree, item),
                        ignore=shutil.ignore_patterns("build", "__pycache__"))


def run_test(tree, test, jobs, timeout, environment):
    """Build and run one test in a tree; returns the verdict word and a detail."""
    result = os.path.join("build", "test", test, "result")
    command = ["make", "-f", "dv/tests.mk", result, "TEST_DIR=build/test", f"JOBS={jobs}"]
    try:
        done = subprocess.run(command, cwd=tree, capture_output=True, text=True, timeout=timeout,
                              env=environment)
    except subprocess.TimeoutExpired:
        return TIMEOUT, f"no verdict within {timeout} s"
    output = done.stdout + done.stderr
    with open(os.path.join(tree, "..", "make.log"), "w", encoding="utf-8") as handle:
        handle.write(output)
    if "build failed" in output:
        return UNBUILT, "the build failed"
    try:
        with open(os.path.join(tree, result), encoding="utf-8") as handle:
            verdict = handle.read().strip()
    except OSError:
        return ERROR, f"no result file (make exit {done.returncode})"
    log = os.path.join(tree, "build", "test", test, "run.log")
    first = ""
    if os.path.isfile(log):
        with open(log, encoding="utf-8", errors="replace") as handle:
            text = handle.read().splitlines()
        failures = [line for line in text if re.match(r"^FAIL|.*(%Error|%Fatal)", line)]
        passes = [line for line in text if line.startswith("PASS")]
        first = (failures[0] if failures else passes[-1] if passes else "").strip()[:90]
        shutil.copy(log, os.path.join(tree, "..", "run.log"))
    if verdict == "PASS":
        return "PASS", first
    if verdict == "FAIL":
        return "FAIL", first or "no result line"
    return ERROR, f"unexpected result '{verdict}'"


def newest_source(root):
    """Modification time of the newest file that a mutant tree copies."""
    newest = 0.0
    for item in COPY_ITEMS:
        for folder, names, files in os.walk(os.path.join(root, item)):
            names[:] = [name for name in names if name not in ("build", "__pycache__")]
            for name in files:
                newest = max(newest, os.path.getmtime(os.path.join(folder, name)))
    return newest


def earlier_pass(root, results, test, since):
    """Detail of a PASS of the unchanged test written after since and after every source edit, or None."""
    folder = os.path.join(root, results, test)
    try:
        with open(os.path.join(folder, "result"), encoding="utf-8") as handle:
            verdict = handle.read().strip()
        with open(os.path.join(folder, "run.log"), encoding="utf-8", errors="replace") as handle:
            text = handle.read().splitlines()
        written = os.path.getmtime(os.path.join(folder, "result"))
    except OSError:
        return None
    if verdict != "PASS" or written < since or written <= newest_source(root):
        return None
    if any(re.match(r"^FAIL|.*(%Error|%Fatal)", line) for line in text):
        return None
    passes = [line.strip() for line in text if line.startswith("PASS")]
    return passes[-1][:90] if passes else None


def run_eqy(tree, script, jobs, timeout):
    """Prove the mutant equal to the unchanged RTL, which the tree holds in gold/rtl."""
    command = ["eqy", "-f", "-j", str(jobs), "-d", "eqy", script]
    try:
        done = subprocess.run(command, cwd=tree, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return TIMEOUT, f"eqy gave no answer within {timeout} s"
    output = done.stdout + done.stderr
    with open(os.path.join(tree, "..", "eqy.log"), "w", encoding="utf-8") as handle:
        handle.write(output)
    if done.returncode == 0 and "DONE (PASS" in output:
        return EQUIVALENT, f"eqy {script} proved the mutant equal to the RTL"
    return UNPROVED, f"eqy {script} did not prove equality (exit {done.returncode})"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--build", default="build", help="build folder")
    parser.add_argument("--parallel", type=int, default=2, help="mutants run at once")
    parser.add_argument("--jobs", type=int, default=1, help="build jobs of each mutant")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit of one run in s")
    parser.add_argument("--only", default="", help="comma-separated mutant ids")
    parser.add_argument("--reuse", metavar="DIR", action="append", default=[],
                        help="take the unchanged verdict of a test from DIR/<test> when it passed there "
                             "(repeat for more folders, searched in order)")
    parser.add_argument("--since", type=float, default=0.0,
                        help="reuse only verdicts written after this time (seconds since the epoch)")
    parser.add_argument("--check", action="store_true", help="check the old text of every row and stop")
    parser.add_argument("--follow", metavar="REVISION",
                        help="update the file and line of rows whose text moved since REVISION, and stop")
    args = parser.parse_args()
    root = os.getcwd()
    start = time.time()

    # Read and check the table
    rows = read_table(args.table)
    if args.only:
        wanted = set(args.only.split(","))
        unknown = wanted - {row["id"] for row in rows}
        if unknown:
            sys.exit(f"mutants: no rows {', '.join(sorted(unknown))} in {args.table}")
        rows = [row for row in rows if row["id"] in wanted]
    kinds = {kind: sum(1 for row in rows if row["kind"] == kind) for kind in ("control", "datapath")}
    print(f"mutants: {len(rows)} rows ({kinds['control']} control, {kinds['datapath']} datapath), "
          f"{sum(1 for row in rows if row['waiver'])} waived", flush=True)

    if args.follow:
        follow(rows, args.table, root, args.follow)
        return 0

    # Find each row's old text in the tree
    located = {}
    for row in rows:
        index, note = locate(row, root)
        located[row["id"]] = (index, note)
        if note:
            print(f"mutants: row {row['id']} {row['file']}:{row['line']}: {note}", flush=True)
    if args.check:
        missing = sum(1 for index, _ in located.values() if index is None)
        print(f"mutants: {len(rows) - missing} rows found, {missing} not found")
        return 1 if missing else 0

    # Cache the C++ objects that the mutant builds share
    environment = dict(os.environ)
    if shutil.which("ccache"):
        environment.setdefault("OBJCACHE", "ccache")
        environment.setdefault("CCACHE_DIR", os.path.join(root, args.build, "ccache"))
        environment.setdefault("CCACHE_BASEDIR", root)
        environment.setdefault("CCACHE_NOHASHDIR", "1")
        print(f"mutants: ccache in {environment['CCACHE_DIR']}", flush=True)
    else:
        print("mutants: ccache not found, every build compiles from scratch", flush=True)
    work_root = os.path.join(root, args.build, "mutants")
    os.makedirs(work_root, exist_ok=True)

    # Run each test once unchanged before its mutants, unless this CI run already passed it
    tests = sorted({row["test"] for row in rows
                    if located[row["id"]][0] is not None and not row["test"].startswith("eqy:")},
                   key=build_rank)
    baseline = {test: threading.Event() for test in tests}
    baseline_verdict = {}
    print_lock = threading.Lock()
    if args.reuse:
        for test in list(tests):
            found = [(folder, earlier_pass(root, folder, test, args.since)) for folder in args.reuse]
            found = [(folder, detail) for folder, detail in found if detail is not None]
            if not found:
                print(f"mutants: test {test} has no reusable verdict in {', '.join(args.reuse)}, "
                      "it runs unchanged first", flush=True)
                continue
            folder, detail = found[0]
            baseline_verdict[test] = ("PASS", detail)
            baseline[test].set()
            tests.remove(test)
            print(f"mutants: test {test} without mutant: PASS {detail} (reused from {folder}/{test})",
                  flush=True)

    def say(text):
        with print_lock:
            print(text, flush=True)

    def run_baseline(test):
        began = time.time()
        tree = os.path.join(work_root, f"base_{test}", "tree")
        verdict, detail = ERROR, "the run stopped with an exception"
        try:
            copy_tree(root, tree)
            verdict, detail = run_test(tree, test, args.jobs, args.timeout, environment)
            shutil.rmtree(tree, ignore_errors=True)
        finally:
            baseline_verdict[test] = (verdict, detail)
            baseline[test].set()
        say(f"mutants: test {test} without mutant: {verdict} {detail} ({time.time() - began:.0f} s)")

    def run_mutant(row):
        began = time.time()
        index, note = located[row["id"]]
        if index is None:
            return row, UNBUILT, note, 0
        proof = row["test"][len("eqy:"):] if row["test"].startswith("eqy:") else ""
        if not proof:
            baseline[row["test"]].wait()
            base, _ = baseline_verdict[row["test"]]
            if base != "PASS":
                return row, ERROR, f"test {row['test']} does not pass without the mutant ({base})", 0
        tree = os.path.join(work_root, row["id"], "tree")
        copy_tree(root, tree)
        if proof:
            shutil.copytree(os.path.join(root, "rtl"), os.path.join(tree, "gold", "rtl"))
        path = os.path.join(tree, row["file"])
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().split("\n")
        if index >= len(lines) or lines[index].strip() != row["old"]:
            shutil.rmtree(tree, ignore_errors=True)
            return row, UNBUILT, "the tree changed during the run", 0
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"]
        with open(path, "w", encoding="utf-8") as handle:
            handle.write("\n".join(lines))
        if proof:
            verdict, detail = run_eqy(tree, proof, args.jobs, args.timeout)
        else:
            verdict, detail = run_test(tree, row["test"], args.jobs, args.timeout, environment)
        shutil.rmtree(tree, ignore_errors=True)
        if verdict == "FAIL":
            verdict = KILLED
        elif verdict == "PASS":
            verdict = WAIVED if row["waiver"] else SURVIVED
            detail = row["waiver"] if row["waiver"] else "the test passed"
        if note:
            detail = f"{detail}; {note}"
        return row, verdict, detail, time.time() - began

    # Run the baselines first, then every mutant
    print(f"mutants: {len(tests)} tests, {args.parallel} runs at a time, {args.jobs} build jobs each, "
          f"{args.timeout} s limit per run", flush=True)
    results = []
    with ThreadPoolExecutor(max_workers=args.parallel) as pool:
        for test in tests:
            pool.submit(run_baseline, test)
        order = sorted(rows, key=lambda row: (build_rank(row["test"]), int(row["id"])))
        futures = [pool.submit(run_mutant, row) for row in order]
        for future in as_completed(futures):
            row, verdict, detail, seconds = future.result()
            results.append((row, verdict, detail))
            say(f"mutant {row['id']:>3} {verdict:<9} {row['test']:<8} {row['file']}:{row['line']} "
                f"({seconds:.0f} s) {detail}")

    # Print the verdict table
    results.sort(key=lambda result: int(result[0]["id"]))
    print("mutants: verdicts (deliberate test bugs, each applied to a copy of the tree)")
    print(f"  {'id':>3}  {'kind':<8}  {'test':<8}  {'verdict':<9}  {'line':<28}  old -> new")
    for row, verdict, detail in results:
        place = f"{row['file'].replace('rtl/', '')}:{row['line']}"
        print(f"  {row['id']:>3}  {row['kind']:<8}  {row['test']:<8}  {verdict:<9}  {place:<28}  "
              f"{row['old'][:50]} -> {row['new'][:50]}")
    for row, verdict, detail in results:
        if verdict not in (KILLED,):
            print(f"  row {row['id']} {verdict}: {detail}")

    counts = {}
    for _, verdict, _ in results:
        counts[verdict] = counts.get(verdict, 0) + 1
    passed = counts.get(KILLED, 0) + counts.get(WAIVED, 0) + counts.get(EQUIVALENT, 0)
    failed = len(results) - passed
    print(f"mutants: {counts.get(KILLED, 0)} killed, {counts.get(SURVIVED, 0)} survived, "
          f"{counts.get(WAIVED, 0)} waived, {counts.get(EQUIVALENT, 0)} proved equivalent, "
          f"{counts.get(UNPROVED, 0)} not proved, {counts.get(UNBUILT, 0)} not built, "
          f"{counts.get(TIMEOUT, 0)} timed out, {counts.get(ERROR, 0)} errors")
    print(f"mutants: {passed} passed, {failed} failed")
    verdict = "PASS" if failed == 0 else "FAIL"
    print(f"== mutants: {verdict}, {passed} of {len(results)} rows killed, waived or equivalent "
          f"in {time.time() - start:.0f} s")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
