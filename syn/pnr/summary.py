#!/usr/bin/env python3
"""Layout summary of each unit, read from the flow's reports."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FIGURES = ["cells", "macros", "area", "unrouted"] + [
    f"{kind} {corner}" for corner in CORNERS for kind in ("setup", "hold")
]


def read_signoff(path):
    figures = {}
    for line in path.read_text().splitlines():
        match = re.match(r"signoff: (setup|hold) (\w+) (-?[\d.]+)$", line)
        if match:
            figures[f"{match[1]} {match[2]}"] = float(match[3])
            continue
        match = re.match(r"signoff: (cells|macros|area|unrouted) ([\d.]+)$", line)
        if match:
            figures[match[1]] = float(match[2])
    return figures


def count_drc(path):
    # The router writes one "violation type" entry for each violation
    return sum(1 for line in path.read_text().splitlines() if "violation type" in line.lower())


def unit_figures(folder):
    name = folder.name
    reports = folder / "reports" / "asap7" / name / "base"
    problems = []
    signoff = reports / "6_signoff.rpt"
    drc = reports / "5_route_drc.rpt"
    figures = {}
    if signoff.is_file():
        figures = read_signoff(signoff)
        text = signoff.read_text()
        if re.search(r"no (input|output) delay|unconstrained", text, re.IGNORECASE):
            problems.append("ports or endpoints without delays")
    else:
        problems.append(f"no {signoff.name}")
    if drc.is_file():
        figures["drc"] = count_drc(drc)
    else:
        problems.append(f"no {drc.name}")
    for figure in FIGURES + ["drc"]:
        if figure not in figures:
            problems.append(f"missing {figure}")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            slack = figures.get(f"{kind} {corner}")
            if slack is not None and slack < 0:
                problems.append(f"negative {kind} slack at {corner}")
    if figures.get("drc", 0) > 0:
        problems.append("router DRC violations")
    if figures.get("unrouted", 0) > 0:
        problems.append("unrouted nets")
    return name, figures, problems


def cell(figures, key, form):
    return form.format(figures[key]) if key in figures else "missing"


def main(folders):
    header = ["Unit", "Cells", "Macros", "Area (um2)"]
    header += [f"{kind} {corner} (ps)" for corner in CORNERS for kind in ("Setup", "Hold")]
    header += ["DRC", "Unrouted", "Result"]
    print("| " + " | ".join(header) + " |")
    print("|" + "---|" * len(header))
    failed = []
    for folder in folders:
        name, figures, problems = unit_figures(Path(folder))
        row = [name, cell(figures, "cells", "{:,.0f}"), cell(figures, "macros", "{:.0f}"),
               cell(figures, "area", "{:,.1f}")]
        row += [cell(figures, f"{kind} {corner}", "{:.1f}")
                for corner in CORNERS for kind in ("setup", "hold")]
        row += [cell(figures, "drc", "{:.0f}"), cell(figures, "unrouted", "{:.0f}")]
        row.append("pass" if not problems else "FAIL: " + ", ".join(problems))
        print("| " + " | ".join(row) + " |")
        if problems:
            failed.append(name)
    if failed:
        print(f"summary: {len(failed)} of {len(folders)} units failed: {' '.join(failed)}")
        return 1
    print(f"summary: all {len(folders)} units passed")
    return 0


if __name__ == "__main__":
    if len(sys.argv) < 2:
        sys.exit("usage: summary.py UNIT_FOLDER...")
    sys.exit(main(sys.argv[1:]))
