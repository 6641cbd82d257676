#!/usr/bin/env python3
"""Macro pin fan-out check"""

import argparse
import collections
import json
import re
import sys

CONTROL_PINS = re.compile(r"^(raddr_in|waddr_in|ren_in|wen_in|addr_in|ce_in|we_in)$")
MACRO_TYPES = re.compile(r"^fake(ram|regfile)")


def load_module(path, top):
    with open(path, encoding="utf-8") as handle:
        netlist = json.load(handle)
    if top not in netlist["modules"]:
        sys.exit(f"fanout: module {top} not in {path}")
    directions = {
        name: {port: value["direction"] for port, value in module.get("ports", {}).items()}
        for name, module in netlist["modules"].items()
    }
    return netlist["modules"][top], directions


def net_users(module, directions):
    drivers = {}
    loads = collections.Counter()
    for name, cell in module["cells"].items():
        ports = cell.get("port_directions") or directions.get(cell["type"], {})
        for port, bits in cell["connections"].items():
            for bit in bits:
                if isinstance(bit, str):
                    continue
                if ports.get(port, "input") == "output":
                    drivers[bit] = (name, cell["type"])
                else:
                    loads[bit] += 1
    for name, port in module["ports"].items():
        for bit in port["bits"]:
            if isinstance(bit, str):
                continue
            if port["direction"] == "input":
                drivers[bit] = (name, "input port")
            else:
                loads[bit] += 1
    return drivers, loads


def net_names(module):
    names = {}
    for name, net in module["netnames"].items():
        for bit in net["bits"]:
            if isinstance(bit, str):
                continue
            if bit not in names or (names[bit].startswith("$") and not name.startswith("$")):
                names[bit] = name
    return names


def main():
    parser = argparse.ArgumentParser(
        description="Report, for every RAM instance and macro control pin, the largest fan-out "
        "of a net that drives the pin, from a Yosys JSON netlist.",
        epilog="syn/kao_fanout.tcl writes coarse.json (after synth -run :fine and opt -full) and "
        "mapped.json (after the flow's mapping) for one module, for example: "
        "KAO_FANOUT_TOP=kao_post KAO_FANOUT_OUT=build/fanout "
        "KAO_FANOUT_BLACKBOX='kao_shift kao_post_fwd kao_post_back kao_post_fifo' "
        "yosys -q -c syn/kao_fanout.tcl. KAO_FANOUT_LANES (64) and KAO_FANOUT_ABC "
        "(abc_area.script) are optional. Leaving out the datapath modules keeps Yosys "
        "near 300 MB at 64 lanes.")
    parser.add_argument("netlist", help="Yosys JSON netlist")
    parser.add_argument("--top", required=True, help="module to check")
    parser.add_argument("--limit", type=int, default=0,
                        help="fail when a net drives more loads than this (0: report only)")
    args = parser.parse_args()

    module, directions = load_module(args.netlist, args.top)
    drivers, loads = net_users(module, directions)
    names = net_names(module)

    # Find the worst net per RAM instance and pin
    worst = {}
    macros = 0
    for name, cell in module["cells"].items():
        if not MACRO_TYPES.match(cell["type"]):
            continue
        macros += 1
        ram = name.lstrip("\\").split(".g_macro")[0]
        for port, bits in cell["connections"].items():
            if not CONTROL_PINS.match(port):
                continue
            for bit in bits:
                if isinstance(bit, str) or bit not in drivers:
                    continue
                key = (ram, port)
                if key not in worst or loads[bit] > worst[key][0]:
                    worst[key] = (loads[bit], drivers[bit][1], names.get(bit, "?"))
    if macros == 0:
        sys.exit(f"fanout: no macro instances in {args.top}")

    # Report every instance and the overall worst
    print(f"fanout: {macros} macros in {args.top}")
    print(f"{'instance':28s} {'pin':9s} {'loads':>5s}  driver (net)")
    for (ram, port), (count, driver, net) in sorted(worst.items()):
        print(f"{ram:28s} {port:9s} {count:5d}  {driver} ({net})")
    largest = max(worst.values())
    print(f"fanout: largest {largest[0]} loads on {largest[2]}")
    if args.limit and largest[0] > args.limit:
        print(f"fanout: FAIL, above the limit of {args.limit}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
