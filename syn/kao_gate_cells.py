#!/usr/bin/env python3
"""Sequential cell library for the Verilator gate-level build"""

import argparse
import os
import re
import sys

MODULE = re.compile(r"^module\s+(\w+)", re.MULTILINE)
BLOCK = re.compile(r"^module\s+(\w+)\b.*?^endmodule\b[^\n]*\n", re.MULTILINE | re.DOTALL)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--library", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("models", nargs="+")
    args = parser.parse_args()

    with open(args.library, encoding="utf-8") as handle:
        library = handle.read()
    cells = set(MODULE.findall(library))
    print(f"cells: {len(cells)} sequential cells in {os.path.basename(args.library)}")

    # Match each model to one library cell
    replaced = set()
    for path in args.models:
        with open(path, encoding="utf-8") as handle:
            names = MODULE.findall(handle.read())
        if len(names) != 1 or names[0] not in cells:
            sys.exit(f"cells: FAIL {path} does not hold exactly one cell of the library")
        replaced.add(names[0])

    # Drop the replaced cells from a copy of the library
    kept = BLOCK.sub(lambda match: "" if match.group(1) in replaced else match.group(0), library)
    left = set(MODULE.findall(kept))
    if left != cells - replaced:
        sys.exit("cells: FAIL the replaced cells were not all removed from the library copy")
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write(kept)

    # Refuse a netlist that still needs a table-based sequential cell
    with open(args.netlist, encoding="utf-8") as handle:
        netlist = handle.read()
    used = set(re.findall(r"^\s*(\w+)\s+\S+\s*\(", netlist, re.MULTILINE))
    missing = sorted(used & left)
    if missing:
        sys.exit("cells: FAIL no Verilator model for " + " ".join(missing))
    print(f"cells: Verilator models for {' '.join(sorted(used & replaced))}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
