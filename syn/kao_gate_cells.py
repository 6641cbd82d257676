#!/usr/bin/env python3
"""Sequential cell library for the Verilator gate-level build"""

import argparse
import os
import re
import sys

MODULE = re.compile(r"^module\s+(\w+)", re.MULTILINE)
BLOCK = re.compile(r"^module\s+(\w+)\b.*?^endmodule\b[^\n]*\n", re.MULTILINE | re.DOTALL)
INSTANCE = re.compile(r"^\s*(\w+)\s+\S+\s*\(", re.MULTILINE)


def read(path):
    with open(path, encoding="utf-8") as handle:
        return handle.read()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--library", required=True)
    parser.add_argument("--netlist")
    parser.add_argument("--out")
    parser.add_argument("--testbench")
    parser.add_argument("--support", action="append", default=[])
    parser.add_argument("models", nargs="+")
    args = parser.parse_args()
    if bool(args.netlist) != bool(args.out) or bool(args.netlist) == bool(args.testbench):
        sys.exit("cells: FAIL give either --netlist and --out or --testbench")

    library = read(args.library)
    cells = set(MODULE.findall(library))
    print(f"cells: {len(cells)} sequential cells in {os.path.basename(args.library)}")

    # Keep the shared cores of the models apart from the library cells
    for path in args.support:
        if not os.path.isfile(path):
            sys.exit(f"cells: FAIL support file {path} not found")
        names = MODULE.findall(read(path))
        if not names:
            sys.exit(f"cells: FAIL support file {path} holds no module")
        clashes = sorted(set(names) & cells)
        if clashes:
            sys.exit(f"cells: FAIL support file {path} defines library cells: " + " ".join(clashes))
        print(f"cells: {len(names)} shared cores in {os.path.basename(path)}")

    # Match each model to one library cell
    replaced = set()
    for path in args.models:
        names = MODULE.findall(read(path))
        if len(names) != 1 or names[0] not in cells:
            sys.exit(f"cells: FAIL {path} does not hold exactly one cell of the library")
        replaced.add(names[0])

    # Require a model for every library cell, each driven by the check
    if args.testbench:
        unmodelled = sorted(cells - replaced)
        if unmodelled:
            sys.exit("cells: FAIL no Verilator model for " + " ".join(unmodelled))
        unchecked = sorted(replaced - set(INSTANCE.findall(read(args.testbench))))
        if unchecked:
            sys.exit(f"cells: FAIL not instantiated in {args.testbench}: " + " ".join(unchecked))
        print(f"cells: {len(replaced)} models, each instantiated in {os.path.basename(args.testbench)}")
        return 0

    # Drop the replaced cells from a copy of the library
    kept = BLOCK.sub(lambda match: "" if match.group(1) in replaced else match.group(0), library)
    left = set(MODULE.findall(kept))
    if left != cells - replaced:
        sys.exit("cells: FAIL the replaced cells were not all removed from the library copy")
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write(kept)

    # Refuse a netlist that still needs a table-based sequential cell
    used = set(INSTANCE.findall(read(args.netlist)))
    missing = sorted(used & left)
    if missing:
        sys.exit("cells: FAIL no Verilator model for " + " ".join(missing))
    print(f"cells: Verilator models for {' '.join(sorted(used & replaced))}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
