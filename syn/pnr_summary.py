#!/usr/bin/env python3
"""Results of make pnr: the reduced top, its gate-level runs and every unit."""
import json
import os
import re
import sys

FIELDS = ("unit", "cells", "macros", "area_um2", "die_um2", "wc_setup", "wc_hold", "bc_setup",
          "bc_hold", "drc", "layout_s", "equivalence", "result")


def read(path):
    if not os.path.isfile(path):
        return None
    with open(path) as handle:
        return handle.read()


def part_status(stem):
    """Exit status of one part of make pnr, or None if it never ended."""
    text = read(stem + ".status")
    if text is None or not text.strip().isdigit():
        return None
    return int(text.strip())


def failed_step(stem):
    """Innermost make target named in an error line of the part's log."""
    steps = re.findall(r"\[\S+: (pnr-[\w-]+)\] Error", read(stem + ".log") or "")
    return steps[0] if steps else "unknown step"


def top_report(folder):
    """Lines on the reduced top and a list of what failed there."""
    lines = []
    failures = []
    synth = os.path.join(folder, "synth")

    status = part_status(os.path.join(folder, "pnr-synth"))
    results = read(os.path.join(synth, "results.rpt"))
    cells_text = read(os.path.join(synth, "cells.txt"))
    estimate = read(os.path.join(synth, "timing_by_unit.txt"))
    if status != 0 or results is None or cells_text is None or estimate is None:
        failures.append("pnr-synth")
        lines.append(f"synthesis: failed (exit {status}), see {folder}/pnr-synth.log")
    else:
        figures = dict(line.split(None, 1) for line in results.splitlines()
                       if line and not line.startswith("#") and len(line.split()) > 1)
        macros = [f"{count} {name}" for count, name in
                  re.findall(r"^\s*(\d+)\s+[\d.]+\s+(fake\S+)", cells_text, re.MULTILINE)]
        lines.append(f"synthesis: {int(figures['cells']):,} cells, "
                     f"{int(figures['registers']):,} registers, "
                     f"area {float(figures['area']):,.0f} um2, "
                     f"macros {', '.join(macros) or 'none'}")
        lines.extend(line for line in estimate.splitlines()[:2]
                     if line.startswith(("layout estimate", "FLOW-042")))

    for name, pattern in (("pnr-gate-test", r"^frames in .*$"),
                          ("pnr-gate-reset", r"^\d+ cycles checked.*$")):
        stem = os.path.join(folder, name)
        status = part_status(stem)
        log_name = "top_smoke.log" if name == "pnr-gate-test" else "reset.log"
        log = read(os.path.join(folder, "gate", log_name)) or ""
        found = re.search(pattern, log, re.MULTILINE)
        detail = found.group(0) if found else "no result line"
        passed = status == 0 and re.search(r"^TEST PASSED", log, re.MULTILINE) is not None
        if status is None:
            lines.append(f"{name}: not run")
            failures.append(name)
        elif passed and found:
            lines.append(f"{name}: passed, {detail}")
        else:
            lines.append(f"{name}: failed (exit {status}), {detail}, see {stem}.log")
            failures.append(name)
    return lines, failures


def unit_row(folder, unit):
    base = os.path.join(folder, "orfs")
    row = dict.fromkeys(FIELDS, "-")
    row["unit"] = unit

    report = read(os.path.join(base, "logs", "asap7", unit, "base", "6_report.json"))
    if report is not None:
        metrics = json.loads(report)
        if "finish__design__instance__count__stdcell" in metrics:
            row["cells"] = str(metrics["finish__design__instance__count__stdcell"])
            row["macros"] = str(metrics["finish__design__instance__count__macros"])
            row["area_um2"] = f"{metrics['finish__design__instance__area']:.0f}"
            row["die_um2"] = f"{metrics['finish__design__die__area']:.0f}"

    signoff = read(os.path.join(base, "reports", "asap7", unit, "base", "signoff.rpt"))
    for line in (signoff or "").splitlines():
        words = line.split()
        if words[:1] == ["corner"]:
            corner = words[1].lower()
            row[f"{corner}_setup"] = words[3]
            row[f"{corner}_hold"] = words[5]
        elif words[:1] == ["drc_violations"]:
            row["drc"] = words[1]

    totals = re.findall(r"^Total\s+(\d+)\s+\d+\s*$", read(os.path.join(folder, "layout.log")) or "",
                        re.MULTILINE)
    if totals:
        row["layout_s"] = totals[-1]

    verdicts = re.findall(r"Verdict: (\S+)", read(os.path.join(folder, "equivalence.log")) or "")
    if verdicts:
        row["equivalence"] = verdicts[-1]

    # A unit passes only on a clean exit with every figure of its checks present
    stem = os.path.join(folder, "pnr-unit")
    status = part_status(stem)
    if status is None:
        row["result"] = "not run"
    elif status != 0:
        row["result"] = f"failed in {failed_step(stem)}"
    elif "-" in (row["wc_setup"], row["bc_hold"], row["drc"], row["equivalence"]):
        row["result"] = "failed, figures missing"
    else:
        row["result"] = "passed"
    return row


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_summary.py PNR_DIR UNIT...")
    folder = sys.argv[1]
    units = sys.argv[2:]

    print("Reduced top")
    lines, failures = top_report(folder)
    for line in lines:
        print("  " + line)

    print("Units")
    rows = [unit_row(os.path.join(folder, "units", unit), unit) for unit in units]
    widths = {field: max(len(field), *(len(row[field]) for row in rows)) for field in FIELDS}
    print("  " + "  ".join(field.ljust(widths[field]) for field in FIELDS).rstrip())
    for row in rows:
        print("  " + "  ".join(row[field].ljust(widths[field]) for field in FIELDS).rstrip())
        if row["result"] != "passed":
            failures.append(row["unit"])

    if failures:
        print("pnr: failed: " + " ".join(failures))
        sys.exit(1)
    print("pnr: passed")


if __name__ == "__main__":
    main()
