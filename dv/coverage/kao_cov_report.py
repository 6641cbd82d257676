#!/usr/bin/env python3
"""Coverage report for make coverage"""

import argparse
import fnmatch
import os
import re
import sys

SECTIONS = ("Line coverage", "Branch coverage", "Exclusions", "Cover points", "Not reached",
            "Result")

# Cover points of the test plan, by plan item, as paths below the bound DUT modules. The
# per-block units count over every block.
PLAN = [
    ("Layer lengths and pass kinds for both contexts", [
        f"u_sched.u_cov.Layer{basis}{beats}Beat{'s' if beats > 1 else ''}"
        for basis in "XZ" for beats in (1, 2, 3, 4)
    ] + [
        f"u_sched.u_cov.{kind}Pass{basis}"
        for basis in "XZ" for kind in ("Inject", "Solve", "Capture")
    ]),
    ("X/Z layer alternation with both contexts ready", [
        "u_sched.u_cov.AlternateXToZ",
        "u_sched.u_cov.AlternateZToX",
    ]),
    ("Scoreboard stall", ["u_sched.u_cov.ScoreboardStall"]),
    ("Merge of a repeated column", ["u_post.u_fwd.u_cov.ColumnMerge"]),
    ("min1 equal to min2, |Q| clipped and saturated", [
        "u_cnu.u_cov.Min1EqualsMin2",
        "u_cnu.u_cov.QClipped",
        "u_post.u_fwd.u_cov.QSaturated",
    ]),
    ("Window outcomes, restart leg and solution selection", [
        "u_sched.u_cov.WindowConverged",
        "u_sched.u_cov.WindowUnconverged",
        "u_sched.u_cov.WindowSkipped",
        "u_sched.u_cov.WindowWatermarkCut",
        "u_sched.u_cov.WindowDeadlineCut",
        "u_sched.u_cov.RestartLeg",
        "u_relay.u_cov.SecondSolutionWins",
        "u_relay.u_cov.SecondSolutionLosesTie",
    ]),
    ("Commit choice of a window without a solution", [
        "u_sched.u_cov.FallbackOverCompletedLeg",
        "u_sched.u_cov.FallbackOverCutLeg",
        "u_sched.u_cov.CaptureBeatsFallback",
        "u_sched.u_cov.CaptureAfterLeg0Cut",
    ]),
    ("Residual forward", [
        "g_block[*].u_window.u_cov.ForwardX",
        "g_block[*].u_window.u_cov.ForwardZ",
        "g_block[*].u_window.u_cov.ForwardWithoutRound0",
        "g_block[*].u_window.u_cov.ForwardIntoFinal",
    ]),
    ("Last round from the flag, and a stream without it", [
        "g_block[*].u_ingress.u_cov.LastFromFlag",
        "g_block[*].u_ingress.u_cov.StreamWithoutFlag",
    ]),
    ("Watermark crossing during a restart leg", ["u_sched.u_cov.WatermarkInRestartLeg"]),
    ("Window ending at the last round, of each length", [
        f"u_sched.u_cov.EndWindow{rounds}Round{'s' if rounds > 1 else ''}"
        for rounds in range(1, 9)
    ]),
    ("FIFO full, overflow and sequence errors", [
        "g_block[*].u_ingress.u_cov.FifoFull",
        "g_block[*].u_ingress.u_cov.Overflow",
        "g_block[*].u_ingress.u_cov.SeqErrRound",
        "g_block[*].u_ingress.u_cov.SeqErrBasis",
        "g_block[*].u_ingress.u_cov.SeqErrLast",
        "g_block[*].u_ingress.u_cov.SeqErrFinal",
        "g_block[*].u_ingress.u_cov.SeqErrAfterReadout",
        "g_block[*].u_ingress.u_cov.SeqErrFlagOnReadout",
        "g_block[*].u_ingress.u_cov.SeqErrFlagMismatch",
        "g_block[*].u_ingress.u_cov.SeqErrAfterFlag",
    ]),
    ("Image error codes", [
        f"u_csr.u_loader.u_cov.ImageErr{code}"
        for code in ("Length", "Magic", "Param", "Size", "Column", "Shift", "Degree", "Conflict",
                     "Duplicate", "Placement", "Entries", "Crc", "Bus", "Partner", "Pairing",
                     "Geometry")
    ]),
    ("Store checks, corrected per SECDED store and detected per store", [
        f"u_cov_ecc.{store}Corrected"
        for store in ("Fifo", "Best", "Prior", "Strength", "Obs")
    ] + [
        f"u_cov_ecc.{store}Detected"
        for store in ("Fifo", "Best", "Prior", "Strength", "Obs", "Post", "LinePost", "LineMsg",
                      "Msg")
    ]),
    ("Correlated mode: every end of a phase 2, as the reference model reads it", [
        f"u_cov_corr.Phase2End{end}"
        for end in ("Lower", "NotLower", "Rescue", "Cap", "Cut")
    ]),
    ("Correlated mode: every reason for no phase 2, as the reference model reads it", [
        f"u_cov_corr.Skip{reason}"
        for reason in ("ModeClear", "AllZero", "StoreErr", "TokenAllZero", "TokenNoPaired",
                       "TokenStoreErr", "NoPartner", "PartnerCut", "Watermark", "Deadline")
    ]),
    ("Correlated mode: an all-zero window cut in its token wait", [
        "u_cov_corr.SkipAllZeroCut"
    ]),
    ("Escalation records", [
        "u_dma.u_queue.u_cov.RecordWritten",
        "u_dma.u_queue.u_cov.DropQueueFull",
        "u_dma.u_queue.u_cov.DropRingFull",
        "u_dma.u_queue.u_cov.WriteError",
        "u_dma.u_queue.u_cov.WriteErrorInGroup",
        "u_dma.u_queue.u_cov.ResponseIgnored",
        "u_dma.u_queue.u_cov.DropUncorrectable",
        "u_dma.u_queue.u_cov.QueueCorrected",
        "u_dma.u_queue.u_cov.QueueFull",
        "u_dma.u_queue.u_cov.WritesPipelined",
    ]),
    ("Several blocks sharing the engine", [
        "u_sched.u_cov.g_blocks.GrantOverOtherBlock",
        "u_sched.u_cov.g_blocks.GrantWraps",
        "u_post.u_fwd.u_cov.g_blocks.BlocksInterleaved",
        "u_relay.u_cov.g_block[*].SelectionInBlock",
        "u_relay.u_cov.g_block[*].CopyInBlock",
        "g_block[*].u_window.u_cov.DeadlineShared",
        "g_block[*].u_window.u_cov.RecordAwaitsGrant",
        "u_dma.u_queue.u_cov.g_block[*].BlockStarts",
    ]),
]


def parse_dat(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            match = pattern.match(line.rstrip("\n"))
            if not match:
                if line.startswith("#") or not line.strip():
                    continue
                sys.exit(f"coverage: {path}:{number}: line not understood")
            fields = {}
            for item in match.group(1).split("\001"):
                if "\002" in item:
                    key, value = item.split("\002", 1)
                    fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def line_set(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        else:
            lines.add(int(part))
    return lines


def ranges(numbers):
    numbers = sorted(numbers)
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return spans


def read_exclusions(path):
    entries = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            parts = [part.strip() for part in line.split("|")]
            if len(parts) != 4 or parts[1] not in ("region", "function", "line", "taken") or not parts[3]:
                sys.exit(f"coverage: {path}:{number}: expected 'files | region, function, line or "
                         "taken | text | reason'")
            entries.append({"files": parts[0], "kind": parts[1], "text": parts[2],
                            "reason": parts[3], "where": number, "lines": 0})
    return entries


def excluded_lines(entries, relative):
    with open(relative, encoding="utf-8") as handle:
        text = handle.read().splitlines()
    excluded = {}
    for entry in entries:
        if not fnmatch.fnmatch(relative, entry["files"]):
            continue
        index = 0
        while index < len(text):
            stripped = text[index].strip()
            if entry["kind"] in ("line", "taken") and entry["text"] in text[index]:
                excluded[index + 1] = entry
                entry["lines"] += 1
            elif entry["kind"] == "function" and stripped.startswith(entry["text"]):
                start = index
                while index < len(text) and not text[index].strip().startswith("endfunction"):
                    index += 1
                for line in range(start + 1, index + 2):
                    excluded[line] = entry
                entry["lines"] += index + 1 - start
            elif entry["kind"] == "region" and stripped.startswith(entry["text"]):
                depth = 0
                start = index
                while index < len(text):
                    token = text[index].strip()
                    if re.match(r"`if(n?def)\b", token):
                        depth += 1
                    elif token.startswith("`endif"):
                        depth -= 1
                        if depth == 0:
                            break
                    index += 1
                for line in range(start + 1, index + 2):
                    excluded[line] = entry
                entry["lines"] += index + 1 - start
            index += 1
    return excluded


def main():
    parser = argparse.ArgumentParser(description="Summarize RTL line, branch and cover-point data")
    parser.add_argument("dat", help="merged coverage database")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--dut", default="kao_tb_top.u_dut")
    parser.add_argument("--min-line", type=float, default=90.0)
    parser.add_argument("--min-branch", type=float, default=90.0)
    parser.add_argument("--run", action="append", default=[], metavar="TEST=DAT",
                        help="database of one test, to name the tests that hit each cover point")
    args = parser.parse_args()

    # Load the database
    if not os.path.isfile(args.dat):
        sys.exit(f"coverage: {args.dat} not found")
    points = parse_dat(args.dat)
    print(f"coverage: {len(points)} points read from {args.dat}")
    entries = read_exclusions(args.exclusions)
    failures = []

    # Group RTL points by file
    files = {}
    for point in points:
        name = point.get("f", "")
        relative = os.path.relpath(name) if os.path.isabs(name) else os.path.normpath(name)
        if os.path.dirname(relative) != os.path.normpath(args.rtl) or not relative.endswith(".sv"):
            continue
        files.setdefault(relative, []).append(point)

    line_hits = {}
    branch_hits = {}
    for relative in sorted(files):
        excluded = excluded_lines(entries, relative)
        taken_only = {line for line, entry in excluded.items() if entry["kind"] == "taken"}
        lines = {}
        branches = {}
        for point in files[relative]:
            kind = point.get("t")
            if kind == "line":
                for line in line_set(point.get("S", point.get("l", ""))):
                    if line not in excluded or line in taken_only:
                        lines[line] = lines.get(line, 0) + point["count"]
            elif kind == "branch":
                line = int(point.get("l", "0"))
                skip = line in excluded and (line not in taken_only or point.get("o") == "if")
                if not skip:
                    key = (line, point.get("n", ""), point.get("o", ""))
                    branches[key] = branches.get(key, 0) + point["count"]
        line_hits[relative] = lines
        branch_hits[relative] = branches

    def table(title, hits):
        print(f"== {title}")
        total = covered = 0
        for relative in sorted(hits):
            count = len(hits[relative])
            done = sum(1 for value in hits[relative].values() if value > 0)
            total += count
            covered += done
            percent = 100.0 * done / count if count else 100.0
            print(f"  {os.path.basename(relative):24s} {done:5d} / {count:5d}  {percent:6.2f} %")
        percent = 100.0 * covered / total if total else 0.0
        print(f"  {'total':24s} {covered:5d} / {total:5d}  {percent:6.2f} %")
        return total, percent

    # Report line and branch coverage per file
    line_total, line_percent = table("Line coverage", line_hits)
    branch_total, branch_percent = table("Branch coverage", branch_hits)
    if line_total == 0:
        failures.append("no RTL line points in the database")
    elif line_percent < args.min_line:
        failures.append(f"line coverage {line_percent:.2f} % is below {args.min_line:.0f} %")
    if branch_total == 0:
        failures.append("no RTL branch points in the database")
    elif branch_percent < args.min_branch:
        failures.append(f"branch coverage {branch_percent:.2f} % is below {args.min_branch:.0f} %")

    # List the exclusions with the lines they removed
    print("== Exclusions")
    stale = []
    for entry in entries:
        print(f"  {entry['files']} {entry['kind']} '{entry['text']}': {entry['lines']} lines, "
              f"{entry['reason']}")
        if entry["lines"] == 0:
            print(f"  warning: exclusion on line {entry['where']} matches no RTL line")
            stale.append(entry["where"])

    # Report every cover point of the plan
    print("== Cover points")

    # Verilator names the block instances g_block[*] and sums them; fold an indexed or escaped name the same way
    def cover_counts(database):
        counts = {}
        for point in database:
            if point.get("t") == "user" and point.get("h", "").startswith(args.dut + "."):
                path = re.sub(r"g_block\[\d+\]", "g_block[*]", point["h"][len(args.dut) + 1:])
                path = path.replace("__BRA__*__KET__", "[*]").replace("__DOT__", ".")
                counts[path] = counts.get(path, 0) + point["count"]
        return counts

    user = cover_counts(points)
    hit_by = {}
    for run in args.run:
        test, _, path = run.partition("=")
        for name, count in cover_counts(parse_dat(path)).items():
            if count > 0:
                hit_by.setdefault(name, []).append(test)
    planned = set()
    for item, names in PLAN:
        print(f"  {item}")
        for name in names:
            planned.add(name)
            label = name
            if name not in user:
                print(f"    {label:44s}    missing")
                failures.append(f"cover point {name} is missing from the database")
                continue
            tests = hit_by.get(name, [])
            shown = " ".join(tests[:3]) + (f" and {len(tests) - 3} more" if len(tests) > 3 else "")
            print(f"    {label:44s} {user[name]:10d}  {shown}")
            if user[name] == 0:
                failures.append(f"cover point {name} is never hit")
    for name in sorted(user):
        if ".u_cov." in name and name not in planned:
            failures.append(f"cover point {name} is not in the plan table")

    # List what was not reached
    print("== Not reached")
    for relative in sorted(line_hits):
        with open(relative, encoding="utf-8") as handle:
            source = handle.read().splitlines()
        missed = [line for line, value in line_hits[relative].items() if value == 0]
        for low, high in ranges(missed):
            span = f"{low}" if low == high else f"{low}-{high}"
            print(f"  {relative}:{span}  line  {source[low - 1].strip()[:70]}")
        for (line, _column, kind), value in sorted(branch_hits[relative].items()):
            if value == 0:
                print(f"  {relative}:{line}  {kind}  {source[line - 1].strip()[:70]}")

    # Give the verdict
    print("== Result")
    print(f"  line {line_percent:.2f} %, branch {branch_percent:.2f} %, "
          f"{sum(1 for name in planned if user.get(name, 0) > 0)} of {len(planned)} cover points "
          "hit")
    listed = []
    if os.path.isfile(os.path.join(args.rtl, "kao_sim.f")):
        with open(os.path.join(args.rtl, "kao_sim.f"), encoding="utf-8") as handle:
            listed = [os.path.normpath(line.strip()) for line in handle if line.strip().endswith(".sv")]
    for relative in listed:
        if relative not in files:
            print(f"  note: {relative} has no line or branch points, so it is not measured")
    for where in stale:
        print(f"  note: the exclusion on line {where} of {args.exclusions} matches no RTL line")
    for failure in failures:
        print(f"  FAIL {failure}")
    if failures:
        print("coverage: FAILED")
        return 1
    print("coverage: PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
