#!/usr/bin/env python3
"""Layout summary of each unit, read from the flow's reports."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FIGURES = ["cells", "macros", "area", "unrouted"] + [
    f"{kind} {corner}" for corner in CORNERS for kind in ("setup", "hold")
]
DIRECTIONS = ("input", "output")
TIMER_CHECKS = ("input_delays", "output_delays", "endpoints")
PORT_COUNTS = ["port delays read"] + [f"data {direction}s" for direction in DIRECTIONS]
MISSING_DELAYS = [f"{direction}s without {kind} delay"
                  for direction in DIRECTIONS for kind in ("min", "max")]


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
            continue
        match = re.match(r"signoff: (port delays read|data \w+s|\w+s without \w+ delay) (\d+)$",
                         line)
        if match:
            figures[match[1]] = int(match[2])
            continue
        match = re.match(r"signoff: timer check of (\w+) (clean|failed)$", line)
        if match:
            figures[f"timer {match[1]}"] = match[2]
    return figures


def read_record(path):
    record = {}
    for line in path.read_text().splitlines():
        match = re.match(r"pnr: (commit|seconds|drc) (\S+)$", line)
        if match:
            record[match[1]] = match[2]
        elif line == "pnr: equivalence proved":
            record["equivalence"] = "proved"
        elif line.startswith("pnr: equivalence failed"):
            record["equivalence"] = "failed"
        elif line == "pnr: reference x values taken as don't-care":
            record["x"] = "don't-care"
    return record


def check_ports(figures, problems):
    for count in PORT_COUNTS:
        if figures.get(count, 0) == 0:
            problems.append(f"no {count}")
    for count in MISSING_DELAYS:
        if count not in figures:
            problems.append(f"missing count of {count}")
        elif figures[count] > 0:
            problems.append(f"{figures[count]} {count}")
    for check in TIMER_CHECKS:
        result = figures.get(f"timer {check}")
        if result is None:
            problems.append(f"no timer check of {check}")
        elif result != "clean":
            problems.append(f"timer check of {check} failed")


def unit_figures(folder):
    name = folder.name
    reports = folder / "reports" / "asap7" / name / "base"
    problems = []
    signoff = reports / "6_signoff.rpt"
    figures = {}
    if signoff.is_file():
        figures = read_signoff(signoff)
        check_ports(figures, problems)
    else:
        problems.append(f"no {signoff.name}")
    record_file = folder / "run.txt"
    record = read_record(record_file) if record_file.is_file() else {}
    if "drc" in record:
        figures["drc"] = int(record["drc"])
    if record.get("equivalence") != "proved":
        problems.append("equivalence " + record.get("equivalence", "not run"))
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
    return name, figures, record, problems


def cell(figures, key, form):
    return form.format(figures[key]) if key in figures else "missing"


def wall_time(record):
    if "seconds" not in record:
        return "missing"
    minutes, seconds = divmod(int(record["seconds"]), 60)
    return f"{minutes}:{seconds:02d}"


def equivalence(record):
    result = record.get("equivalence", "not run")
    return f"{result}, x don't-care" if "x" in record else result


def main(folders):
    header = ["Unit", "Commit", "Wall (min:s)", "Cells", "Macros", "Area (um2)"]
    header += [f"{kind} {corner} (ps)" for corner in CORNERS for kind in ("Setup", "Hold")]
    header += ["DRC", "Unrouted", "Equivalence", "Result"]
    print("| " + " | ".join(header) + " |")
    print("|" + "---|" * len(header))
    failed = []
    for folder in folders:
        name, figures, record, problems = unit_figures(Path(folder))
        row = [name, record.get("commit", "missing"), wall_time(record),
               cell(figures, "cells", "{:,.0f}"), cell(figures, "macros", "{:.0f}"),
               cell(figures, "area", "{:,.1f}")]
        row += [cell(figures, f"{kind} {corner}", "{:.1f}")
                for corner in CORNERS for kind in ("setup", "hold")]
        row += [cell(figures, "drc", "{:.0f}"), cell(figures, "unrouted", "{:.0f}"),
                equivalence(record)]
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
