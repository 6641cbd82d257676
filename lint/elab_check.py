#!/usr/bin/env python3
# Elaboration log judge

import json
import re
import sys

SECTIONS = ["read", "hierarchy", "latches", "netlist", "check", "stat"]
LATCH_MODULE = "kao_clk_gate"
LATCH_BITS_ALLOWED = 1

# Arrays above this size must sit in the RAM wrappers, which map them to macros
MEMORY_BITS_ALLOWED = 4096

FATAL_PATTERNS = [
    (re.compile(r"found logic loop", re.IGNORECASE), "combinational loop"),
    (re.compile(r"has no driver|is used but has no driver|undriven", re.IGNORECASE), "undriven net"),
    (re.compile(r"multiple conflicting drivers|multiply driven|conflicting driver", re.IGNORECASE),
     "multiply driven net"),
    (re.compile(r"^ERROR", re.MULTILINE), "Yosys error"),
    (re.compile(r"^Warning:"), "Yosys warning"),
    (re.compile(r"\b(error|warning): ", re.IGNORECASE), "front-end diagnostic"),
]


def split_sections(lines):
    sections = {}
    current = None
    done = False
    for line in lines:
        marker = re.match(r"^KAO-ELAB section (\S+)", line)
        if marker:
            current = marker.group(1)
            sections[current] = []
            continue
        if line.startswith("KAO-ELAB done"):
            current = None
            done = True
            continue
        if current is not None:
            sections[current].append(line)
    return sections, done


def load_top(netlist_path):
    with open(netlist_path, encoding="utf-8") as handle:
        design = json.load(handle)
    modules = design.get("modules", {})
    tops = [name for name, body in modules.items()
            if str(body.get("attributes", {}).get("top", "0")).strip("0") != ""]
    if len(tops) != 1:
        raise ValueError(f"expected one top module in the netlist, found {len(tops)}")
    return modules[tops[0]]


def parameter_value(value):
    if isinstance(value, int):
        return value
    return int(value, 2) if re.fullmatch(r"[01]+", value) else int(value)


def large_memories(top):
    """List arrays the front end kept as memories and that exceed the flop limit."""
    found = []
    for cell in top.get("cells", {}).values():
        if cell.get("type") not in ("$mem", "$mem_v2"):
            continue
        parameters = cell.get("parameters", {})
        bits = parameter_value(parameters["SIZE"]) * parameter_value(parameters["WIDTH"])
        if bits > MEMORY_BITS_ALLOWED:
            name = parameters.get("MEMID", "?")
            source = cell.get("attributes", {}).get("src", "?")
            found.append(f"{name} ({bits} bits, {source})")
    return sorted(found)


def undriven_nets(top):
    """Name the nets that the front end tied to x or z because nothing drives them."""

    # Map signal bits to readable names
    names = {}
    for name, net in top.get("netnames", {}).items():
        for bit in net.get("bits", []):
            if isinstance(bit, int) and (bit not in names or names[bit].startswith("$")):
                names[bit] = name

    # The front end drives an unassigned variable from a buffer of x bits.
    # Multiplexers may carry x as a don't-care, so only buffers count.
    found = {}
    for cell_name, cell in top.get("cells", {}).items():
        if cell.get("type") not in ("$buf", "$pos"):
            continue
        source_bits = cell.get("connections", {}).get("A", [])
        target_bits = cell.get("connections", {}).get("Y", [])
        for source_bit, target_bit in zip(source_bits, target_bits):
            if source_bit in ("x", "z"):
                label = names.get(target_bit, f"output of cell {cell_name}")
                net = top.get("netnames", {}).get(label, {})
                source = net.get("attributes", {}).get("src") or \
                    cell.get("attributes", {}).get("src", "?")
                found.setdefault(label, source)
    for port_name, port in top.get("ports", {}).items():
        if port.get("direction") == "output" and any(bit in ("x", "z") for bit in port["bits"]):
            found.setdefault(f"output port {port_name}", "top level")
    return found


def judge(path, netlist_path):
    failures = []
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        return [f"cannot read log: {error}"]
    if not lines:
        return ["log is empty"]

    # Check that every step ran and the script ended
    sections, done = split_sections(lines)
    for name in SECTIONS:
        if name not in sections:
            failures.append(f"section '{name}' missing")
    if not done:
        failures.append("script did not reach its end marker")
    if not any(line.startswith("End of script.") for line in lines):
        failures.append("Yosys did not finish the script")

    # Scan every line for fatal messages
    for number, line in enumerate(lines, 1):
        for pattern, label in FATAL_PATTERNS:
            if pattern.search(line):
                failures.append(f"{label} at line {number}: {line.strip()}")
                break

    # Allow one latch bit in each clock gate instance and none elsewhere
    latch_bits = {}
    for line in sections.get("latches", []):
        entry = re.match(r"^(\S+)/(\S+)$", line.strip())
        if entry:
            module = entry.group(1)
            latch_bits[module] = latch_bits.get(module, 0) + 1
    for module, bits in sorted(latch_bits.items()):
        definition = module.lstrip("\\").split("$", 1)[0]
        if definition != LATCH_MODULE:
            failures.append(f"unintended latch: {bits} bit(s) in module {module}")
        elif bits > LATCH_BITS_ALLOWED:
            failures.append(f"clock gate {module} holds {bits} latch bits, expected one")

    # Require the check pass summary with zero problems
    summary = [line for line in sections.get("check", []) if "Found and reported" in line]
    if not summary:
        failures.append("check pass printed no summary")
    for line in summary:
        count = re.search(r"Found and reported (\d+) problems", line)
        if not count or int(count.group(1)) != 0:
            failures.append(f"check pass: {line.strip()}")

    # Require a non-empty statistics report
    if not any(re.search(r"\bcells\b", line) for line in sections.get("stat", [])):
        failures.append("statistics report is empty")

    # Scan the flat netlist for nets tied to x or z and for large arrays
    try:
        top = load_top(netlist_path)
        nets = undriven_nets(top)
        memories = large_memories(top)
    except (OSError, ValueError, KeyError) as error:
        failures.append(f"cannot scan netlist {netlist_path}: {error}")
    else:
        for memory in memories:
            failures.append(f"array outside the RAM wrappers: {memory}")
        for index, (net, source) in enumerate(sorted(nets.items())):
            if index == 20:
                failures.append(f"undriven: {len(nets) - 20} more net(s)")
                break
            failures.append(f"undriven net {net}" + (f" ({source})" if source != "?" else ""))

    intended = sum(bits for module, bits in latch_bits.items()
                   if module.lstrip("\\").split("$", 1)[0] == LATCH_MODULE)
    print(f"elab_check: {path}: {intended} clock-gate latch bit(s), "
          f"{len(failures)} failure(s)")
    return failures


def main():
    if len(sys.argv) != 3:
        print("usage: elab_check.py LOG NETLIST", file=sys.stderr)
        return 2
    failures = judge(sys.argv[1], sys.argv[2])
    for failure in failures:
        print(f"  FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
