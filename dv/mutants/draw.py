#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutation table.

Lines are drawn with shuf from a fixed random source, half from control logic
and half from datapath logic, across the units' RTL files. A line with an
arithmetic operator counts as datapath and gets the first operator of the data
list that applies; any other line counts as control and gets the first operator
of the control list that applies. Rows are appended to
the table; rows already in it are never redrawn.
"""
import argparse
import csv
import glob
import os
import re
import subprocess
import sys

# Fixed operator lists, in order of preference: (name, pattern, replacement)
DATA_OPERATORS = [
    ("plus-to-minus", r"(?<=\w|\))\s\+\s(?=[\w(])", " - "),
    ("minus-to-plus", r"(?<=\w|\))\s-\s(?=[\w(])", " + "),
    ("xor-to-or", r"(?<=\w|\))\s\^\s(?=[\w(])", " | "),
    ("shift-left-to-right", r"\s<<\s", " >> "),
    ("shift-right-to-left", r"\s>>\s", " << "),
]
CONTROL_OPERATORS = [
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("lt-to-le", r"(?<![<\s])\s<\s(?![=<])", " <= "),
    ("gt-to-ge", r"(?<![>\s-])\s>\s(?![=>])", " >= "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[\w(])", ""),
]

# Reset branches and declarations are left out: a fault there is caught by any test
SKIP = re.compile(r"^\s*(//|input|output|inout|module|endmodule|import|parameter|localparam|typedef|logic|`|assert|cover|assume|property|endproperty|\)|\(|$)|rst_n")


RESET_IF = re.compile(r"\bif\s*\(\s*!\s*rst_n\s*\)")


def candidates(files):
    rows = []
    for path in files:
        with open(path) as handle:
            depth = 0
            for number, text in enumerate(handle, 1):
                code = text.split("//", 1)[0].rstrip()
                # Lines inside a reset branch, up to its matching end
                if depth:
                    depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
                    continue
                if RESET_IF.search(code):
                    depth = 1 if re.search(r"\bbegin\b", code) else 0
                    continue
                if SKIP.search(code) or not code.strip():
                    continue
                found = None
                for name, pattern, replacement in DATA_OPERATORS:
                    if re.search(pattern, code):
                        found = ("data", name, pattern, replacement)
                        break
                if found is None:
                    for name, pattern, replacement in CONTROL_OPERATORS:
                        if re.search(pattern, code):
                            found = ("control", name, pattern, replacement)
                            break
                if found:
                    kind, name, pattern, replacement = found
                    new = re.sub(pattern, replacement, code, count=1)
                    rows.append((path, number, kind, name, code.strip(), new.strip()))
    return rows


def changed_lines(files, rev):
    """Line numbers of the working tree that a diff against rev adds or changes."""
    lines = set()
    for path in files:
        diff = subprocess.run(["git", "diff", "-U0", rev, "--", path], text=True,
                              stdout=subprocess.PIPE, check=True).stdout
        for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
            start, count = int(match.group(1)), int(match.group(2) or "1")
            lines.update((path, number) for number in range(start, start + count))
    return lines


def shuffle(items, seed):
    source = f"/tmp/gg_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    text = "\n".join(items) + "\n"
    out = subprocess.run(["shuf", f"--random-source={source}"], input=text, text=True,
                         stdout=subprocess.PIPE, check=True).stdout
    return [line for line in out.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--files", nargs="*", help="draw only from these RTL files")
    parser.add_argument("--changed-since", metavar="REV",
                        help="draw only from lines added or changed since this revision")
    parser.add_argument("--control-only", action="store_true",
                        help="draw every row from control logic, for changes with no datapath line")
    args = parser.parse_args()

    files = sorted(f for f in glob.glob("rtl/*/gg_*.sv")
                   if "/common/" not in f and "/models/" not in f and not f.endswith("_chk.sv"))
    if args.files:
        files = [f for f in files if f in args.files]
        if len(files) != len(set(args.files)):
            sys.exit("a named file is not a unit RTL file")
    pool = candidates(files)
    if args.changed_since:
        changed = changed_lines(files, args.changed_since)
        pool = [row for row in pool if (row[0], row[1]) in changed]
    existing = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            existing = list(csv.DictReader(handle))
    taken = {(row["file"], row["line"]) for row in existing}
    pool = [row for row in pool if (row[0], str(row[1])) not in taken]

    keys = [f"{path}:{number}" for path, number, *_ in pool]
    order = {key: index for index, key in enumerate(shuffle(keys, args.seed))}
    pool.sort(key=lambda row: order[f"{row[0]}:{row[1]}"])
    half = args.count if args.control_only else args.count // 2
    control = [row for row in pool if row[2] == "control"][:half]
    data = [row for row in pool if row[2] == "data"][:args.count - half]
    if len(control) < half or len(data) < args.count - half:
        sys.exit("not enough candidate lines")

    fields = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "waiver"]
    start = max((int(row["id"][1:]) for row in existing), default=0)
    with open(args.table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields)
        writer.writeheader()
        for row in existing:
            writer.writerow(row)
        for index, (path, number, kind, name, old, new) in enumerate(control + data):
            unit = path.split("/")[1]
            writer.writerow({"id": f"M{start + index + 1:02d}", "unit": unit, "file": path,
                             "line": number, "kind": kind, "operator": name, "old": old,
                             "new": new, "test": "", "waiver": ""})
    print(f"{len(control) + len(data)} rows added to {args.table}")


if __name__ == "__main__":
    main()
