#!/usr/bin/env python3
"""Draw mutant lines from the unit RTL and append them to the mutant table."""

import argparse
import csv
import os
import random
import re
import subprocess
import sys

UNITS = [
    "kao_ingress", "kao_window", "kao_sched", "kao_post", "kao_cnu", "kao_msg",
    "kao_conv", "kao_relay", "kao_commit", "kao_csr", "kao_dma", "kao_secded", "kao_parity",
]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("le-lt", r"<=(?!\s*[^=;]*;\s*$)", "<"),
    ("ge-gt", r">=", ">"),
    ("lt-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-ge", r"(?<![>=-])>(?![>=])", ">="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("bitand-bitor", r"(?<![&])&(?![&])", "|"),
    ("bitor-bitand", r"(?<![|])\|(?![|])", "&"),
    ("xor-or", r"\^", "|"),
    ("plus-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-plus", r"(?<![-])-(?![-:>])", "+"),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("not-drop", r"!(?!=)", ""),
    ("inv-drop", r"~", ""),
]

CONTROL_WORDS = {
    "state", "valid", "ready", "busy", "count", "first", "last", "drop", "done", "req", "gnt",
    "full", "empty", "hit", "start", "stop", "run", "issue", "pending", "armed", "ptr", "phase",
    "open", "halted", "offer", "grant", "release", "running", "launch", "outstanding", "verdict",
}
DECLARATION = re.compile(r"^(\w+(::\w+)?\s*(\[[^]]*\]\s*)*\w+\s*(\[[^]]*\]\s*)*(=.*)?;|"
                         r"(function|task|for|genvar|typedef|if\s*\(\s*\w+\s*[<>]=?\s*\w+\s*\)\s*begin\s*:))")


def is_control(code):
    """A line is control logic when one of its identifiers names a control signal."""
    for name in re.findall(r"[A-Za-z_]\w*", code):
        if set(name.lower().split("_")) & CONTROL_WORDS:
            return True
        if any(word in name.lower() for word in ("valid", "ready", "last", "finish", "send")):
            return True
    return False


# Each unit's mutants run against its own unit test, split modules with their unit
TEST_OF_UNIT = {
    "kao_ingress": "ingress",
    "kao_window": "window",
    "kao_sched": "sched",
    "kao_post": "post",
    "kao_msg": "post",
    "kao_cnu": "cnu",
    "kao_conv": "conv",
    "kao_relay": "relay",
    "kao_commit": "commit",
    "kao_csr": "csr",
    "kao_dma": "dma",
    "kao_secded": "secded",
    "kao_parity": "secded",
}


def test_of(path):
    """Unit test of a file, by the longest unit name that begins its name."""
    name = os.path.basename(path)
    units = [unit for unit in TEST_OF_UNIT if name == unit + ".sv" or name.startswith(unit + "_")]
    if not units:
        sys.exit(f"draw: no unit test for {path}")
    return TEST_OF_UNIT[max(units, key=len)]


def candidate_lines(path):
    """Lines of logic that an operator can change, outside assertions and declarations."""
    lines = []
    skip_depth = 0
    assertion_open = 0
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            code = text.split("//")[0]
            stripped = code.strip()

            # Skip simulation-only blocks and multi-line assertions
            if re.match(r"`ifndef\s+SYNTHESIS", stripped):
                skip_depth += 1
                continue
            if skip_depth:
                if stripped.startswith("`ifdef") or stripped.startswith("`ifndef"):
                    skip_depth += 1
                elif stripped.startswith("`endif"):
                    skip_depth -= 1
                continue
            if "KAO_ASSERT" in code or "KAO_COVER" in code or assertion_open:
                assertion_open += code.count("(") - code.count(")")
                assertion_open = max(assertion_open, 0)
                continue

            if not stripped or stripped.startswith(("`", "import", "module", "localparam", "parameter",
                                                      "input", "output", ".", "end", "begin", "case",
                                                      "default", "always", "unique", "else begin")):
                continue
            if DECLARATION.match(stripped):
                continue
            if any(outside_brackets(code, pattern) for _, pattern, _ in OPERATORS):
                lines.append((number, text.rstrip("\n")))
    return lines


def outside_brackets(code, pattern):
    """Matches of an operator that lie outside bit-select brackets."""
    found = []
    for match in re.finditer(pattern, code):
        before = code[:match.start()]
        if before.count("[") == before.count("]"):
            found.append(match)
    return found


def mutate(text, rng):
    """Apply the first operator of a shuffled copy of the fixed list that matches the code part."""
    code, sep, comment = text.partition("//")
    order = list(OPERATORS)
    rng.shuffle(order)
    for name, pattern, replacement in order:
        matches = outside_brackets(code, pattern)
        if matches:
            match = matches[rng.randrange(len(matches))]
            new_code = code[:match.start()] + replacement + code[match.end():]
            return name, new_code + sep + comment
    return None, None


def added_lines(path, revision):
    """Line numbers of a file that were added or changed since a revision."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", path], capture_output=True,
                          text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        first, size = int(match.group(1)), int(match.group(2) or "1")
        numbers.update(range(first, first + size))
    return numbers


def shuf(items, count, seed):
    """Draw lines with shuf from a fixed random source."""
    source = f"/tmp/kao_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write(random.Random(seed).randbytes(1 << 20))
    text = "\n".join(items) + "\n"
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                         input=text, capture_output=True, text=True, check=True).stdout
    return [line for line in out.splitlines() if line]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--since", metavar="REVISION",
                        help="draw only from lines added or changed since REVISION")
    parser.add_argument("--line", metavar="FILE:LINE", action="append", default=[],
                        help="add a row for this line as well, its operator drawn as for the others")
    args = parser.parse_args()

    control, datapath = [], []
    for unit in UNITS:
        for name in sorted(os.listdir(args.rtl)):
            if not (name == unit + ".sv" or name.startswith(unit + "_")) or not name.endswith(".sv"):
                continue
            path = os.path.join(args.rtl, name)
            fresh = added_lines(path, args.since) if args.since else None
            for number, text in candidate_lines(path):
                if fresh is not None and number not in fresh:
                    continue
                key = f"{path}:{number}"
                (control if is_control(text.split("//")[0]) else datapath).append(key)
    print(f"draw: {len(control)} control lines, {len(datapath)} datapath lines")

    existing = set()
    last_id = 0
    if os.path.exists(args.table):
        with open(args.table, encoding="utf-8") as handle:
            text = [line for line in handle if not line.startswith("#")]
        for row in csv.DictReader(text, delimiter="\t"):
            existing.add(f"{row['file']}:{row['line']}")
            last_id = max(last_id, int(row["id"]))

    half = args.count // 2
    drawn = [(key, "control") for key in shuf([k for k in control if k not in existing], half, args.seed)]
    drawn += [(key, "datapath") for key in shuf([k for k in datapath if k not in existing],
                                                 args.count - half, args.seed + 1)]

    # Add the named lines after the drawn ones
    for key in args.line:
        if key in existing or key in [drawn_key for drawn_key, _ in drawn]:
            sys.exit(f"draw: {key} already has a row")
        path, number = key.rsplit(":", 1)
        with open(path, encoding="utf-8") as source:
            text = source.read().splitlines()[int(number) - 1]
        drawn.append((key, "control" if is_control(text.split("//")[0]) else "datapath"))

    rng = random.Random(args.seed)
    new_file = not os.path.exists(args.table)
    with open(args.table, "a", encoding="utf-8", newline="") as handle:
        writer = csv.writer(handle, delimiter="\t", lineterminator="\n")
        if new_file:
            writer.writerow(["id", "file", "line", "kind", "operator", "old", "new", "test", "waiver"])
        next_id = last_id + 1
        for key, kind in drawn:
            path, number = key.rsplit(":", 1)
            with open(path, encoding="utf-8") as source:
                text = source.read().splitlines()[int(number) - 1]
            operator, new_text = mutate(text, rng)
            if operator is None:
                print(f"draw: no operator applies to {key}, skipped")
                continue
            writer.writerow([next_id, path, number, kind, operator, text.strip(), new_text.strip(),
                             test_of(path), ""])
            print(f"draw: {next_id} {key} {kind} {operator}")
            next_id += 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
