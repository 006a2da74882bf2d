#!/usr/bin/env python3
"""Summarize the setup violators of a synthesis run by unit and RTL line."""
import glob
import os
import re
import sys

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$")
WORST = re.compile(r"^worst slack (-?[0-9.]+)$")


def register_name(pin):
    """Instance path and variable of a register pin such as a.b.x_q[3]$_DFF_P_/D."""
    cell = pin.rsplit("/", 1)[0]
    cell = cell.split("$", 1)[0]
    path, _, leaf = cell.rpartition(".")
    return path, re.sub(r"\[.*$", "", leaf)


def unit_of(path):
    for part in path.split("."):
        name = re.sub(r"\[.*$", "", part)
        if name.startswith("u_"):
            return name[2:]
    return "top"


def build_line_index():
    """Map each variable name to the RTL lines that assign it in a clocked block."""
    index = {}
    for path in sorted(glob.glob("rtl/**/*.sv", recursive=True)):
        if "/models/" in path or path.endswith("_chk.sv"):
            continue
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                match = re.match(r"\s*([A-Za-z_][A-Za-z0-9_]*)\s*(\[[^=]*\])?(\.[A-Za-z0-9_.]+)?\s*<=", text)
                if match:
                    # Reset branches assign constants and say little about the path
                    constant = re.search(r"<=\s*('[01]|\d*'[bdh][0-9a-fA-F_]+|'\{)", text)
                    index.setdefault(match.group(1), []).append(
                        (f"{path}:{number}", 1 if constant else 0))
    return index


def where(pin, index):
    path, variable = register_name(pin)
    if "/" not in pin or variable == "":
        return pin
    lines = index.get(variable, [])
    if not lines:
        return f"{variable} (no assignment found)"

    # Prefer the unit's folder, then a file named after the innermost instance
    unit = unit_of(path)
    instances = [re.sub(r"\[.*$", "", part)[2:] for part in path.split(".")
                 if part.startswith("u_")]

    def rank(entry):
        line, score = entry
        if f"/{unit}/" in line:
            score -= 2
        if instances and f"_{instances[-1]}.sv" in line:
            score -= 3
        return score

    lines = sorted(lines, key=rank)
    suffix = f" (+{len(lines) - 1})" if len(lines) > 1 else ""
    return f"{variable} {lines[0][0]}{suffix}"


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: timing_summary.py SYNTH_DIR")
    folder = sys.argv[1]
    for name in ("wns.rpt", "violators.rpt", "synth.log", "results.rpt"):
        if not os.path.isfile(os.path.join(folder, name)):
            sys.exit(f"timing_summary: {folder}/{name} is missing")

    with open(os.path.join(folder, "wns.rpt")) as handle:
        worst = [WORST.match(line.strip()) for line in handle]
    worst = [match for match in worst if match]
    if len(worst) != 1:
        sys.exit(f"timing_summary: no worst slack in {folder}/wns.rpt")
    worst_slack = float(worst[0].group(1))

    violators = []
    with open(os.path.join(folder, "violators.rpt")) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#") or line == "no path is found":
                continue
            match = ENDPOINT.match(line)
            if not match:
                sys.exit(f"timing_summary: unparsed line in violators.rpt: {line}")
            violators.append((match.group(1), float(match.group(2)), match.group(3)))

    with open(os.path.join(folder, "synth.log")) as handle:
        log = handle.read().splitlines()
    relaxed = any("FLOW-042" in line for line in log)
    estimate = [line.split("] ", 1)[1] for line in log if "[FLOW-040]" in line]
    if len(estimate) != 1:
        sys.exit(f"timing_summary: no layout estimate (FLOW-040) in {folder}/synth.log")

    index = build_line_index()
    units = {}
    for endpoint, slack, start in violators:
        if slack >= 0:
            continue
        unit = unit_of(register_name(endpoint)[0]) if "/" in endpoint else "port"
        entry = units.setdefault(unit, {"count": 0, "worst": 0.0, "path": None})
        entry["count"] += 1
        if entry["path"] is None or slack < entry["worst"]:
            entry["worst"] = slack
            entry["path"] = (start, endpoint)

    lines = [f"layout estimate: {estimate[0]}",
             f"worst setup slack before buffering {worst_slack:.1f} ps"]
    if relaxed:
        lines.append("FLOW-042: the clock was out of reach, so the build aimed at a longer period")
    lines.append(f"{'unit':8} {'ends':>6} {'worst ps':>9}  start -> end")
    for unit, entry in sorted(units.items(), key=lambda item: item[1]["worst"]):
        start, endpoint = entry["path"]
        lines.append(f"{unit:8} {entry['count']:6d} {entry['worst']:9.1f}  "
                     f"{where(start, index)} -> {where(endpoint, index)}")
    if not units:
        lines.append("no setup violation")
    text = "\n".join(lines) + "\n"
    with open(os.path.join(folder, "timing_by_unit.txt"), "w") as handle:
        handle.write(text)
    sys.stdout.write(text)


if __name__ == "__main__":
    main()
