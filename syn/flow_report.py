#!/usr/bin/env python3
"""Flow report summary"""

import argparse
import json
import re
import sys
from collections import namedtuple
from pathlib import Path

RULE = re.compile(r"^=+\n(.+)\n-+\n", re.MULTILINE)
SLACK = re.compile(r"^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)", re.MULTILINE)
INSTANCE = re.compile(r"\b((?:kao|fake)\w+|ICG\w+)\s*"
                      r"(?:#\s*\((?:[^()]|\((?:[^()]|\([^()]*\))*\))*\))?\s*(u_\w+)\s*\(")
PATH_COUNT = 10
SUPPLIES = ("VDD", "VSS")
IR_REPORT = re.compile(r"^#+ IR report #+\n(.*?)^#+\n", re.MULTILINE | re.DOTALL)
IR_FIELD = re.compile(r"^(Net|Corner|Worstcase IR drop)\s*:\s*(\S+)", re.MULTILINE)
CLOCK_PORTS = ("clk_i",)
PORT_ROW = re.compile(r"^(clock|input|output)\s+(\S+)\s+(\S+)\s+(\S+)$")
PORT_COUNTS = re.compile(r"^ports (\d+) clock (\d+) input (\d+) output (\d+)$")
SETUP_WARNING = re.compile(r"^Warning: There (?:is|are) (\d+) (.+)\.$")
STEP = re.compile(r"^Elapsed time: (\S+)\[h:\]min:sec\..*Peak memory: (\d+)KB", re.MULTILINE)
CTS_LATENCY = re.compile(r"^kao_cts_latency: clk_ext source latency (\S+) to (\S+) ps, (.+)$",
                         re.MULTILINE)
BRACKET_LATENCY = re.compile(r"^latency early (-?[0-9.]+) late (-?[0-9.]+)$")
BRACKET_WORST = re.compile(r"^worst (setup|hold) (-?[0-9.]+) (MET|VIOLATED) from (\S+) to (\S+)$")
CHECKS = {"max": "setup", "min": "hold"}

TimingPath = namedtuple("TimingPath", "slack start end status")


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


def path_order(timing_path):
    # Sort by slack, a violated path ahead of a met one of the same slack
    return timing_path.slack, timing_path.status != "VIOLATED"


def failing(timing_path):
    # OpenSTA can print a tiny negative slack as -0.00, so its word counts too
    return timing_path.slack < 0 or timing_path.status != "MET"


def path_text(timing_path):
    return f"{timing_path.slack:.1f} ps, {timing_path.status}"


def paths_in(text, where, path):
    # Start, end, slack and status of every path of report_checks output
    paths = []
    for chunk in text.split("Startpoint: ")[1:]:
        start = chunk.split(None, 1)[0]
        end = find(chunk, r"^Endpoint: (\S+)", f"an endpoint{where}", path).group(1)
        slack = SLACK.search(chunk)
        if not slack:
            fail(f"{path} lacks the slack of the path from {start}{where}")
        paths.append(TimingPath(float(slack.group(1)), start, end, slack.group(2)))
    if not paths:
        fail(f"{path} lists no path{where}")
    return sorted(paths, key=path_order)


def path_of(found, key, path):
    # Worst path of a report_checks section
    # The section holds one path per path group (clk and asynchronous after
    # placement), so take the one with the least slack.
    matches = [title for title in found if title.endswith(key)]
    if not matches:
        fail(f"{path} lacks the section '{key}'")
    return paths_in(found[matches[0]], f" in '{key}'", path)[0]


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
    if abs(setup.slack - setup_worst) > 0.01:
        fail(f"{path}: worst setup path slack {setup.slack} differs from worst slack {setup_worst}")
    return dict(setup=setup, setup_tns=setup_tns, hold=hold)


def print_timing(stage, reports, corners, report_name):
    print(f"{'corner':<8}{'setup WNS':>12}{'setup TNS':>14}{'hold WNS':>11}  (ps)")
    timing = {}
    for corner in corners:
        timing[corner] = corner_timing(reports / f"{report_name}_{corner}.rpt")
        entry = timing[corner]
        print(f"{corner:<8}{entry['setup'].slack:>12.1f}{entry['setup_tns']:>14.1f}"
              f"{entry['hold'].slack:>11.1f}")
    for corner in corners:
        for check in ("setup", "hold"):
            worst = timing[corner][check]
            print(f"-- {stage} {corner}: worst {check} path {worst.start} -> {worst.end} "
                  f"({path_text(worst)})")
    return timing


def worst_paths(path):
    # Worst paths of a report_checks file
    return paths_in(read_text(path), "", path)[:PATH_COUNT]


def instance_tables(rtl):
    # Module of every named instance, per module of the RTL
    tables = {}
    for source in sorted(rtl.glob("*.sv")):
        text = read_text(source)
        for module in re.finditer(r"^module\s+(\w+)(.*?)^endmodule", text, re.MULTILINE | re.DOTALL):
            tables[module.group(1)] = {instance: name for name, instance
                                       in INSTANCE.findall(module.group(2))}
    if "kao_top" not in tables:
        fail(f"no kao_top module in {rtl}")
    return tables


def rtl_name(pin, tables):
    # Map a flat netlist pin back to the RTL module, scope and register
    name = pin.replace("\\", "")
    if "/" not in name:
        return f"port {name}"
    name = re.sub(r"\$.*$", "", name.rsplit("/", 1)[0])
    parts = re.split(r"\.(?![^\[]*\])", name)
    module = "kao_top"
    for part in parts[:-1]:
        module = tables.get(module, {}).get(part.split("[", 1)[0], module)
    scope = ".".join(parts[:-1]) or "top"
    macro = tables.get(module, {}).get(parts[-1])
    if macro:
        return f"{macro} ({scope}.{parts[-1]})"
    return f"{module} ({scope}) {parts[-1]}"


def print_paths(stage, args, corner, kind, timing, prefix="paths"):
    # Ten worst paths of one kind, checked against the corner's worst slack
    if corner not in timing:
        fail(f"corner {corner} was not reported")
    check = "setup" if kind == "max" else "hold"
    paths = worst_paths(args.reports / f"{prefix}_{kind}_{corner}.rpt")
    worst = timing[corner][check]
    if abs(paths[0].slack - worst.slack) > 0.01 or paths[0].status != worst.status:
        fail(f"worst {check} path slack {path_text(paths[0])} at {corner} differs from "
             f"{path_text(worst)}")
    print(f"-- {stage} {corner}: {len(paths)} worst {check} paths (ps)")

    tables = instance_tables(args.rtl)
    for timing_path in paths:
        print(f"{timing_path.slack:>10.1f}  {timing_path.start} -> {timing_path.end}"
              + ("  VIOLATED" if timing_path.status == "VIOLATED" else ""))
        if failing(timing_path):
            print(f"{'':>12}from {rtl_name(timing_path.start, tables)}")
            print(f"{'':>12}to   {rtl_name(timing_path.end, tables)}")


def synth(args):
    stat_path = args.reports / "synth_stat.txt"
    text = read_text(stat_path)
    # Take the totals over the kept modules of a hierarchical netlist
    if "=== design hierarchy ===" in text:
        hierarchy = text.split("=== design hierarchy ===", 1)[1]
        cells = find(hierarchy, r"^\s*(\d+)\s+\S+\s+kao_top\s*$", "a cell count of the hierarchy",
                     stat_path)
        area = find(text, r"Chip area for top module '\\?kao_top': ([0-9.]+)", "the chip area",
                    stat_path)
    else:
        cells = find(text, r"^\s*(\d+)\s+(?:\S+\s+)?cells\s*$", "a cell count", stat_path)
        area = find(text, r"Chip area for (?:top )?module '\\?kao_top': ([0-9.]+)", "the chip area",
                    stat_path)
    # Count the macros once, in the totals of a hierarchical netlist
    listing = text.split("=== design hierarchy ===", 1)[-1]
    macros = sum(int(count) for count, _ in
                 re.findall(r"^\s*(\d+)\s+(?:\S+\s+)?(fake\w+)\s*$", listing, re.MULTILINE))
    print(f"== synth: {int(cells.group(1))} cells, {float(area.group(1)):.1f} um2 with macros, "
          f"{macros} macros (Yosys statistics)")
    timing = print_timing("synth", args.reports, args.corners, "1_Post_synthesis")
    print_paths("synth", args, "WC", "max", timing)
    print_paths("synth", args, "BC", "min", timing)
    print("== synth: reset pins untimed before placement, see syn/constraint.sdc")


def grid_check(log, where):
    # Supply check written by a flow hook, one block per supply net
    text = read_text(log)
    for net in SUPPLIES:
        check = text.split(f"Power grid check of {net}\n", 1)
        if len(check) < 2:
            fail(f"{log} lacks the power grid check of {net}")
        check = check[1].split("Power grid check of ", 1)[0]
        if f"[INFO PSM-0040] All shapes on net {net} are connected." not in check:
            print(f"== pnr: power grid check {where} FAILED, {net} is not reported connected")
            return True
    errors = re.findall(r"^\[ERROR PSM-\d+\].*$", text, re.MULTILINE)
    if errors:
        print(f"== pnr: power grid check {where} FAILED: {errors[0]}")
        return True
    print(f"== pnr: power grid check {where} passed for " + " and ".join(SUPPLIES))
    return False


def power_grid(args):
    # Grid checks after floorplan and placement, IR drop of the final report
    failed = grid_check(args.logs / "2_4_floorplan_pdn.log", "on the floorplan")
    failed |= grid_check(args.logs / "3_5_place_dp.log", "after detailed placement")

    # Take the worst drop of each supply net over the corner runs of the report
    # Each corner run of the final report analyzes the grid at its own corner.
    figures = {}
    for corner in args.corners:
        report_log = args.logs / f"report_{corner}.log"
        report_text = read_text(report_log)
        errors = re.findall(r"^\[ERROR PSM-\d+\].*$", report_text, re.MULTILINE)
        if errors:
            print(f"== pnr: power grid analysis at {corner} FAILED: {errors[0]}")
            failed = True
        seen = set()
        for block in IR_REPORT.findall(report_text):
            fields = dict(IR_FIELD.findall(block))
            if "Net" not in fields or "Worstcase IR drop" not in fields:
                fail(f"{report_log} has an IR report without its net or worst IR drop")
            net = fields["Net"]
            if net in seen:
                fail(f"{report_log} gives the IR drop of {net} twice")
            seen.add(net)
            if not re.fullmatch(r"[0-9.]+(?:[eE][-+]?\d+)?", fields["Worstcase IR drop"]):
                fail(f"{report_log} gives no number for the worst IR drop of {net}")
            drop = float(fields["Worstcase IR drop"]) * 1000
            figures[net] = max(drop, figures.get(net, drop))
            print(f"== pnr: worst IR drop of {net} {drop:.2f} mV at {fields.get('Corner', corner)}")
        for net in SUPPLIES:
            if net not in seen:
                fail(f"{report_log} lacks the worst IR drop of {net}")
            if f"[INFO PSM-0040] All shapes on net {net} are connected." not in report_text:
                print(f"== pnr: power grid analysis at {corner} FAILED, {net} is not reported "
                      "connected")
                failed = True
    return failed, {net: figures[net] for net in SUPPLIES}


def port_check(path):
    # Ports without both delays and unconstrained endpoints, from kao_paths.tcl
    lines = read_text(path).splitlines()
    if len(lines) < 4 or not lines[0].startswith("Port delays of "):
        fail(f"{path} lacks its title")
    counts = PORT_COUNTS.match(lines[1])
    if not counts:
        fail(f"{path} lacks the port counts")
    total, *expected = (int(count) for count in counts.groups())
    rows = lines[3:3 + total]
    found = {"clock": [], "input": [], "output": []}
    missing = []
    for row in rows:
        match = PORT_ROW.match(row)
        if not match:
            fail(f"{path}: unparsed line '{row}'")
        direction, late, early, port = match.groups()
        found[direction].append(port)
        if direction == "clock":
            continue
        for limit, value in (("max", late), ("min", early)):
            if value == "none":
                missing.append(f"-{limit} delay on {direction} {port}")
            elif not re.fullmatch(r"-?[0-9.]+", value):
                fail(f"{path}: unparsed delay '{value}' of {port}")
    if [len(found[direction]) for direction in ("clock", "input", "output")] != expected:
        fail(f"{path} lists other port counts than it states")
    if tuple(found["clock"]) != CLOCK_PORTS:
        fail(f"{path} gives the clock ports {' '.join(found['clock']) or 'none'}, "
             f"not {' '.join(CLOCK_PORTS)}")

    # Warnings of check_setup, each followed by its ports or pins
    tail = lines[3 + total:]
    if not tail or not tail[0].startswith("check_setup "):
        fail(f"{path} lacks the check_setup section")
    if tail[-1] != "end of report":
        fail(f"{path} ends before the end of its report")
    warnings = []
    for line in tail[1:-1]:
        warning = SETUP_WARNING.match(line)
        if warning:
            warnings.append([f"{warning.group(1)} {warning.group(2)}"])
        elif line.startswith("  ") and warnings:
            warnings[-1].append(line.strip())
        else:
            fail(f"{path}: unparsed line '{line}'")
    return len(found["input"]), len(found["output"]), missing, warnings


def port_delays(args):
    # Both delays on every port at every corner
    reasons = []
    for corner in args.corners:
        path = args.reports / f"ports_{corner}.rpt"
        inputs, outputs, missing, warnings = port_check(path)
        for entry in missing:
            print(f"== pnr: {corner}: no {entry}")
        if missing:
            reasons.append(f"{len(missing)} port delays missing at {corner}, "
                           f"the first no {missing[0]}")
        for message, *names in warnings:
            print(f"== pnr: {corner}: check_setup finds {message}: {' '.join(names[:10])}"
                  + (" ..." if len(names) > 10 else ""))
            reasons.append(f"{message} at {corner}")
        if not missing and not warnings:
            print(f"== pnr: {corner}: {inputs} inputs and {outputs} outputs with -max and -min "
                  "delays, no unconstrained endpoint")
    return reasons


def cts_latency(logs):
    # Latency of clk_ext that the hook set after clock tree synthesis
    log = logs / "4_1_cts.log"
    found = CTS_LATENCY.findall(read_text(log))
    if not found:
        fail(f"{log} lacks the clk_ext latency line of kao_cts_latency.tcl")
    if len(found) > 1:
        fail(f"{log} gives the clk_ext latency {len(found)} times")
    early, late, note = found[0]
    if not all(re.fullmatch(r"-?[0-9.]+", value) for value in (early, late)):
        fail(f"{log}: unparsed clk_ext latency '{early} to {late}'")
    if float(early) > float(late):
        fail(f"{log}: early clk_ext latency {early} ps above the late one, {late} ps")
    print(f"== pnr: clk_ext source latency {float(early):.1f} to {float(late):.1f} ps after clock "
          f"tree synthesis, {note}")


def bracket_check(path):
    # Early and late latency of clk_ext and the timing under them, from kao_paths.tcl
    lines = read_text(path).splitlines()
    if len(lines) < 10 or not lines[0].startswith("Clock bracket of "):
        fail(f"{path} lacks its title")
    if lines[-1] != "end of report":
        fail(f"{path} ends before the end of its report")
    sinks = re.fullmatch(r"sinks (\d+)", lines[1])
    latency = BRACKET_LATENCY.match(lines[2])
    if not sinks or not latency:
        fail(f"{path} lacks the sink count or the latencies")
    early, late = float(latency.group(1)), float(latency.group(2))
    if early > late or (int(sinks.group(1)) == 0 and late != 0):
        fail(f"{path} gives an early latency of {early} and a late one of {late} "
             f"over {sinks.group(1)} sinks")
    if not lines[3].startswith("early sink ") or not lines[4].startswith("late sink "):
        fail(f"{path} lacks the early and late sinks")
    bracket = dict(early=early, late=late, sinks=int(sinks.group(1)),
                   early_sink=lines[3].split(" ", 2)[2], late_sink=lines[4].split(" ", 2)[2])

    # Check each worst path against the first path of its report_checks section
    body = "\n".join(lines[7:-1])
    parts = re.split(r"^report_checks -path_delay (max|min)$", body, flags=re.MULTILINE)
    if parts[0].strip() or parts[1::2] != ["max", "min"]:
        fail(f"{path} lacks its setup and hold sections")
    for line, (kind, section) in zip(lines[5:7], zip(parts[1::2], parts[2::2])):
        worst = BRACKET_WORST.match(line)
        if not worst or worst.group(1) != CHECKS[kind]:
            fail(f"{path}: unparsed line '{line}', not the worst {CHECKS[kind]} path")
        listed = paths_in(section, f" in its {CHECKS[kind]} section", path)
        timing_path = TimingPath(float(worst.group(2)), worst.group(4), worst.group(5),
                                 worst.group(3))
        if (abs(listed[0].slack - timing_path.slack) > 0.01
                or listed[0].status != timing_path.status):
            fail(f"{path}: worst {CHECKS[kind]} slack {path_text(timing_path)} differs from "
                 f"{path_text(listed[0])} of its section")
        bracket[CHECKS[kind]] = timing_path
    return bracket


def clock_bracket(args):
    # Timing with clk_ext between the earliest and the latest sink of clk
    reasons = []
    brackets = {}
    for corner in args.corners:
        bracket = bracket_check(args.reports / f"bracket_{corner}.rpt")
        brackets[corner] = bracket
        if bracket["sinks"] == 0:
            print(f"== pnr: {corner}: clk_ext at 0 ps, no register on clk, so clk_ext sits at "
                  "the clock port")
        else:
            print(f"== pnr: {corner}: clk_ext bracket {bracket['early']:.1f} to "
                  f"{bracket['late']:.1f} ps over {bracket['sinks']} clock sinks, "
                  f"earliest {bracket['early_sink']}, latest {bracket['late_sink']}")
        for check in ("setup", "hold"):
            worst = bracket[check]
            print(f"== pnr: {corner}: bracket worst {check} path {worst.start} -> {worst.end} "
                  f"({path_text(worst)})")
            if failing(worst):
                reasons.append(f"bracket {check} slack {path_text(worst)} at {corner}")
    return reasons, brackets


def grt(args):
    # Size and congestion after global routing
    route_log = args.logs / "5_1_grt.log"
    route_text = read_text(route_log)
    overflow = re.findall(r"^Total\s+\d+\s+\d+\s+[0-9.]+%\s+\d+\s*/\s*\d+\s*/\s*(\d+)\s*$", route_text,
                          re.MULTILINE)
    if not overflow:
        fail(f"{route_log} lacks the total overflow of the congestion report")
    report_log = route_log
    area = find(route_text, r"^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization",
                "the design area", report_log)
    print(f"== pnr: after global routing {float(area.group(1)):.1f} um2 at {area.group(2)} % "
          f"utilization, total overflow {int(overflow[-1])}")
    failed = grid_check(args.logs / "2_4_floorplan_pdn.log", "on the floorplan")
    failed |= grid_check(args.logs / "3_5_place_dp.log", "after detailed placement")
    print_steps(args.logs)
    # Worst slack of each corner from the paths of the flow's hook
    # The flow's own stage report gives the worst of both corners, and its TNS.
    found = sections(args.reports / "5_global_route.rpt")
    tns = [title for title in found if title.endswith("report_tns")]
    if not tns:
        fail(f"{args.reports / '5_global_route.rpt'} lacks report_tns")
    setup_tns = float(find(found[tns[0]], r"^tns max (\S+)", "tns max", args.reports).group(1))
    timing = {}
    print(f"{'corner':<8}{'setup WNS':>12}{'hold WNS':>11}  (ps), setup TNS of both corners {setup_tns:.1f}")
    for corner in args.corners:
        setup = worst_paths(args.reports / f"grt_paths_max_{corner}.rpt")[0]
        hold = worst_paths(args.reports / f"grt_paths_min_{corner}.rpt")[0]
        timing[corner] = dict(setup=setup, hold=hold)
        print(f"{corner:<8}{setup.slack:>12.1f}{hold.slack:>11.1f}")
    print_paths("grt", args, "WC", "max", timing, "grt_paths")
    print_paths("grt", args, "BC", "min", timing, "grt_paths")
    failed |= int(overflow[-1]) != 0
    for corner, entry in timing.items():
        if failing(entry["setup"]) or failing(entry["hold"]):
            failed = True
    if failed:
        print("== pnr: FAILED after global routing (overflow, power grid or negative or violated "
              "slack)")
        sys.exit(1)
    print("== pnr: global routing with no overflow, a connected power grid and no negative slack "
          "at either corner, detailed routing not run")


def print_steps(logs):
    # Run time and peak memory of each flow step
    for log in sorted(logs.glob("[0-9]_*.log")):
        match = STEP.search(log.read_text())
        if match:
            print(f"== pnr: step {log.stem} took {match.group(1)} at a peak of "
                  f"{int(match.group(2)) / 1048576:.1f} GB")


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
    grid_failed, drops = power_grid(args)
    port_reasons = port_delays(args)
    print_steps(args.logs)
    timing = print_timing("pnr", args.reports, args.corners, "6_finish")
    print_paths("pnr", args, "WC", "max", timing)
    print_paths("pnr", args, "BC", "min", timing)

    # Check the latency hook and the clock bracket of a unit
    bracket_reasons, brackets = [], {}
    if args.name:
        cts_latency(args.logs)
        bracket_reasons, brackets = clock_bracket(args)

    # Collect the reasons of a failure
    reasons = []
    if violations != 0:
        reasons.append(f"{violations} router DRC violations")
    if grid_failed:
        reasons.append("power grid")
    reasons += port_reasons
    for corner, entry in timing.items():
        for check in ("setup", "hold"):
            if failing(entry[check]):
                reasons.append(f"{check} slack {path_text(entry[check])} at {corner}")
    reasons += bracket_reasons

    # Record the figures for the summary over units
    if args.name:
        result = dict(name=args.name, passed=not reasons, reasons=reasons, cells=metrics[key],
                      macros=macros, area=float(area.group(1)), utilization=float(area.group(2)),
                      violations=violations, ir_drop=drops,
                      setup={corner: slack_record(timing[corner]["setup"])
                             for corner in args.corners},
                      hold={corner: slack_record(timing[corner]["hold"])
                            for corner in args.corners},
                      bracket={corner: dict(early=entry["early"], late=entry["late"],
                                            sinks=entry["sinks"],
                                            setup=slack_record(entry["setup"]),
                                            hold=slack_record(entry["hold"]))
                               for corner, entry in brackets.items()})
        (args.logs / "pnr_result.json").write_text(json.dumps(result, indent=1) + "\n")
    if reasons:
        print(f"== pnr: FAILED ({', '.join(reasons)})")
        sys.exit(1)
    print("== pnr: routed with no router violation, a connected power grid, both delays on every "
          "port and no negative or violated slack at either corner"
          + (", also with clk_ext bracketed by the tree" if args.name else ""))


def slack_record(timing_path):
    return dict(slack=timing_path.slack, status=timing_path.status)


def unit_result(path, corners):
    # Figures of one unit and its bracket, or the reason they cannot be read
    try:
        result = json.loads(path.read_text())
        row = (f"{result['name']:<18}{result['cells']:>8}{result['macros']:>7}"
               f"{result['area']:>10.1f}{result['violations']:>5}"
               + "".join(f"{result['setup'][corner]['slack']:>11.1f}"
                         f"{result['hold'][corner]['slack']:>10.1f}" for corner in corners)
               + "".join(f"{result['ir_drop'][net]:>8.2f}" for net in SUPPLIES))
        bracket_row = f"{result['name']:<18}" + "".join(
            f"{result['bracket'][corner]['early']:>9.1f}{result['bracket'][corner]['late']:>9.1f}"
            f"{result['bracket'][corner]['setup']['slack']:>11.1f}"
            f"{result['bracket'][corner]['hold']['slack']:>10.1f}" for corner in corners)
    except (ValueError, KeyError, TypeError) as error:
        return None, f"unreadable result {path} ({error!r})", None
    return result, row, bracket_row


def units(args):
    # Summary of the unit layouts, failing unless every unit passed
    print(f"{'unit':<18}{'cells':>8}{'macros':>7}{'um2':>10}{'DRC':>5}"
          + "".join(f"{'setup ' + corner:>11}{'hold ' + corner:>10}" for corner in args.corners)
          + f"{'IR VDD':>8}{'IR VSS':>8}  (ps, mV)")
    failed = []
    bracket_rows = []
    for path in args.results:
        name = path.parent.parent.name
        if not path.is_file():
            print(f"{name:<18}  no result, its flow or reports failed (see its flow.log)")
            failed.append(f"{name} has no result")
            continue
        result, row, bracket_row = unit_result(path, args.corners)
        if result is None:
            print(f"{name:<18}  {row}")
            failed.append(f"{name} has an unreadable result")
            continue
        print(row)
        bracket_rows.append(bracket_row)

        # Check the figures again rather than take the recorded verdict alone
        reasons = list(result.get("reasons") or [])
        if result["violations"] != 0:
            reasons.append(f"{result['violations']} router DRC violations")
        for corner in args.corners:
            checks = [(check, result[check][corner]) for check in ("setup", "hold")]
            checks += [(f"bracket {check}", result["bracket"][corner][check])
                       for check in ("setup", "hold")]
            for check, entry in checks:
                if entry["slack"] < 0 or entry["status"] != "MET":
                    reasons.append(f"{check} slack {entry['slack']:.1f} ps, {entry['status']} "
                                   f"at {corner}")
        if result.get("passed") is not True and not reasons:
            reasons.append("not recorded as passed")
        if reasons:
            reasons = list(dict.fromkeys(reasons))
            print(f"{'':<18}  failed: {', '.join(reasons)}")
            failed.append(f"{result['name']}: {', '.join(reasons)}")

    # Print the bracket of clk_ext of every unit
    print(f"{'clk_ext bracket':<18}"
          + "".join(f"{'early ' + corner:>9}{'late ' + corner:>9}{'setup ' + corner:>11}"
                    f"{'hold ' + corner:>10}" for corner in args.corners) + "  (ps)")
    for bracket_row in bracket_rows:
        print(bracket_row)

    # Compare the units laid out with the list and with the instances of kao_top
    expected = sorted(args.units)
    names = sorted(json.loads(path.read_text()).get("name", "") for path in args.results
                   if path.is_file() and unit_result(path, args.corners)[0] is not None)
    if len(set(expected)) != len(expected):
        failed.append("a unit listed twice")
    missing = [name for name in expected if name not in names]
    if missing or len(args.results) != len(expected):
        print(f"== pnr: {len(names)} of the {len(expected)} units have a result, missing "
              + (", ".join(missing) or "none"))
        failed.append(f"{len(names)} of {len(expected)} units laid out")
    modules = {module for module in instance_tables(args.rtl)["kao_top"].values()
               if module.startswith("kao_")}
    unlisted = sorted(modules - {name.split(".", 1)[0] for name in expected})
    if unlisted:
        print(f"== pnr: kao_top instantiates units that are not laid out: {', '.join(unlisted)}")
        failed.append("units of kao_top not listed")
    if not args.synth.is_file():
        print("== pnr: the synthesis of the top for make gate did not pass in this run "
              f"({args.synth} missing)")
        failed.append("no top synthesis")
    if failed:
        print(f"== pnr: FAILED ({'; '.join(failed)})")
        sys.exit(1)
    print(f"== pnr: all {len(expected)} units routed with no router violation, a connected power "
          "grid, both delays on every port and no negative or violated slack at either corner, "
          "also with clk_ext bracketed by the tree")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("stage", choices=("synth", "grt", "pnr", "units"))
    parser.add_argument("--reports", type=Path)
    parser.add_argument("--logs", type=Path)
    parser.add_argument("--corners", nargs="+", default=["WC", "BC"])
    parser.add_argument("--name", help="unit name, which writes pnr_result.json into --logs")
    parser.add_argument("--results", type=Path, nargs="*", default=[])
    parser.add_argument("--units", nargs="*", default=[], help="every unit that must be laid out")
    parser.add_argument("--synth", type=Path)
    parser.add_argument("--rtl", type=Path, default=Path(__file__).resolve().parent.parent / "rtl")
    args = parser.parse_args()
    if args.stage == "units":
        if args.synth is None:
            fail("units needs --synth")
        units(args)
        return
    if args.reports is None:
        fail(f"{args.stage} needs --reports")
    if args.stage == "synth":
        synth(args)
    else:
        if args.logs is None:
            fail(f"{args.stage} needs --logs")
        grt(args) if args.stage == "grt" else pnr(args)


if __name__ == "__main__":
    main()
