#!/usr/bin/env python3
"""Flow report summary"""

import argparse
import json
import re
import sys
from pathlib import Path

RULE = re.compile(r"^=+\n(.+)\n-+\n", re.MULTILINE)
SLACK = re.compile(r"^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)", re.MULTILINE)


def fail(message):
    print(f"flow_report: {message}")
    sys.exit(1)


def read_text(path):
    if not path.is_file():
        fail(f"{path} not found")
    return path.read_text()


def sections(path):
    # Split a report_metrics file at its section rules
    text = read_text(path)
    parts = RULE.split(text)
    found = {}
    for index in range(1, len(parts) - 1, 2):
        title = parts[index].strip()
        found[title.split(" ", 1)[1] if " " in title else title] = parts[index + 1]
    return found


def find(text, pattern, what, path):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        fail(f"{path} lacks {what}")
    return match


def path_of(found, key, path):
    # Worst path of a report_checks section: start, end and slack
    matches = [title for title in found if title.endswith(key)]
    if not matches:
        fail(f"{path} lacks the section '{key}'")
    text = found[matches[0]]
    start = find(text, r"^Startpoint: (\S+)", f"a startpoint in '{key}'", path).group(1)
    end = find(text, r"^Endpoint: (\S+)", f"an endpoint in '{key}'", path).group(1)
    slack = SLACK.search(text)
    if not slack:
        fail(f"{path} lacks a slack line in '{key}'")
    return float(slack.group(1)), start, end


def corner_timing(path):
    found = sections(path)
    worst = [title for title in found if title.endswith("report_worst_slack")]
    tns = [title for title in found if title.endswith("report_tns")]
    if not worst or not tns:
        fail(f"{path} lacks report_worst_slack or report_tns")
    setup_worst = float(find(found[worst[0]], r"^worst slack max (\S+)", "worst slack max",
                             path).group(1))
    setup_tns = float(find(found[tns[0]], r"^tns max (\S+)", "tns max", path).group(1))
    setup = path_of(found, "report_checks -path_delay max", path)
    hold = path_of(found, "report_checks -path_delay min", path)
    if abs(setup[0] - setup_worst) > 0.01:
        fail(f"{path}: worst setup path slack {setup[0]} differs from worst slack {setup_worst}")
    return dict(setup=setup, setup_tns=setup_tns, hold=hold)


def print_timing(stage, reports, corners, report_name):
    print(f"{'corner':<8}{'setup WNS':>12}{'setup TNS':>14}{'hold WNS':>11}  (ps)")
    timing = {}
    for corner in corners:
        timing[corner] = corner_timing(reports / f"{report_name}_{corner}.rpt")
        entry = timing[corner]
        print(f"{corner:<8}{entry['setup'][0]:>12.1f}{entry['setup_tns']:>14.1f}"
              f"{entry['hold'][0]:>11.1f}")
    for corner in corners:
        slack, start, end = timing[corner]["setup"]
        print(f"-- {stage} {corner}: worst setup path {start} -> {end} ({slack:.1f} ps)")
        slack, start, end = timing[corner]["hold"]
        print(f"-- {stage} {corner}: worst hold path {start} -> {end} ({slack:.1f} ps)")
    return timing


def synth(args):
    stat_path = args.reports / "synth_stat.txt"
    text = read_text(stat_path)
    cells = find(text, r"^\s*(\d+)\s+(?:\S+\s+)?cells\s*$", "a cell count", stat_path)
    area = find(text, r"Chip area for (?:top )?module '\\?kao_top': ([0-9.]+)", "the chip area",
                stat_path)
    macros = sum(int(count) for count, _ in
                 re.findall(r"^\s*(\d+)\s+(?:\S+\s+)?(fake\w+)\s*$", text, re.MULTILINE))
    print(f"== synth: {int(cells.group(1))} cells, {float(area.group(1)):.1f} um2 with macros, "
          f"{macros} macros (Yosys statistics)")
    print_timing("synth", args.reports, args.corners, "1_Post_synthesis")
    print("== synth: reset pins untimed before placement, see syn/constraint.sdc")


def pnr(args):
    # Router violations of the last detailed routing iteration
    route_log = args.logs / "5_2_route.log"
    counts = re.findall(r"Number of violations = (\d+)", read_text(route_log))
    if not counts:
        fail(f"{route_log} lacks a violation count")
    violations = int(counts[-1])

    # Size after layout
    report_log = args.logs / "6_report.log"
    area = find(read_text(report_log), r"^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization",
                "the design area", report_log)
    metrics_path = args.logs / "6_report.json"
    metrics = json.loads(read_text(metrics_path))
    key = "finish__design__instance__count__stdcell"
    if key not in metrics:
        fail(f"{metrics_path} lacks {key}")
    macros = metrics.get("finish__design__instance__count__macros")
    if macros is None:
        fail(f"{metrics_path} lacks the macro count")
    print(f"== pnr: {metrics[key]} standard cells, {macros} macros, {float(area.group(1)):.1f} um2 "
          f"at {area.group(2)} % utilization, {violations} router DRC violations")
    timing = print_timing("pnr", args.reports, args.corners, "6_finish")
    failed = violations != 0
    for corner, entry in timing.items():
        if entry["setup"][0] < 0 or entry["hold"][0] < 0:
            failed = True
    if failed:
        print("== pnr: FAILED (router violations or negative slack)")
        sys.exit(1)
    print("== pnr: routed with no router violation and no negative slack at either corner")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("stage", choices=("synth", "pnr"))
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--logs", type=Path)
    parser.add_argument("--corners", nargs="+", required=True)
    args = parser.parse_args()
    if args.stage == "synth":
        synth(args)
    else:
        if args.logs is None:
            fail("pnr needs --logs")
        pnr(args)


if __name__ == "__main__":
    main()
