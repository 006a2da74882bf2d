#!/usr/bin/env python3
"""One line of layout results for each unit that has been laid out."""
import json
import os
import re
import sys

FIELDS = ("unit", "cells", "macros", "area_um2", "die_um2", "wc_setup", "wc_hold", "bc_setup",
          "bc_hold", "drc", "layout_s", "equivalence")


def unit_line(folder, unit):
    base = os.path.join(folder, "orfs")
    report = os.path.join(base, "logs", "asap7", unit, "base", "6_report.json")
    signoff = os.path.join(base, "reports", "asap7", unit, "base", "signoff.rpt")
    layout_log = os.path.join(folder, "layout.log")
    equivalence = os.path.join(folder, "equivalence.log")
    row = dict.fromkeys(FIELDS, "-")
    row["unit"] = unit
    if os.path.isfile(report):
        with open(report) as handle:
            metrics = json.load(handle)
        if "finish__design__instance__count__stdcell" in metrics:
            row["cells"] = str(metrics["finish__design__instance__count__stdcell"])
            row["macros"] = str(metrics["finish__design__instance__count__macros"])
            row["area_um2"] = f"{metrics['finish__design__instance__area']:.0f}"
            row["die_um2"] = f"{metrics['finish__design__die__area']:.0f}"
    if os.path.isfile(signoff):
        with open(signoff) as handle:
            for line in handle:
                words = line.split()
                if words[:1] == ["corner"]:
                    corner = words[1].lower()
                    row[f"{corner}_setup"] = words[3]
                    row[f"{corner}_hold"] = words[5]
                elif words[:1] == ["drc_violations"]:
                    row["drc"] = words[1]
    if os.path.isfile(layout_log):
        with open(layout_log) as handle:
            totals = re.findall(r"^Total\s+(\d+)\s+\d+\s*$", handle.read(), re.MULTILINE)
        if totals:
            row["layout_s"] = totals[-1]
    if os.path.isfile(equivalence):
        with open(equivalence) as handle:
            verdicts = re.findall(r"Verdict: (\S+)", handle.read())
        if verdicts:
            row["equivalence"] = verdicts[-1]
    return row


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_summary.py UNITS_DIR UNIT...")
    rows = [unit_line(os.path.join(sys.argv[1], unit), unit) for unit in sys.argv[2:]]
    widths = {field: max(len(field), *(len(row[field]) for row in rows)) for field in FIELDS}
    print("  ".join(field.ljust(widths[field]) for field in FIELDS))
    for row in rows:
        print("  ".join(row[field].ljust(widths[field]) for field in FIELDS))


if __name__ == "__main__":
    main()
