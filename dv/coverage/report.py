# Line and branch coverage of the RTL from the merged Verilator points

import collections
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "coverage"
INPUTS = [BUILD / "dat", ROOT / "build" / "tb" / "coverage_dat"]
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
TARGET = 90.0

# Every arm of an if, case or conditional operator counts as a branch
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def relative(name):
    path = pathlib.Path(name)
    if path.is_absolute():
        try:
            return str(path.resolve().relative_to(ROOT))
        except ValueError:
            return name
    return name


def read_exclusions():
    """(file, first, last) ranges of excluded lines, and whether each has a reason."""
    ranges = []
    reasoned = True
    for number, line in enumerate(EXCLUSIONS.read_text().split("\n"), 1):
        if not line.strip() or line.startswith("#"):
            continue
        place, _, reason = line.partition(" ")
        name, _, span = place.partition(":")
        first, _, last = span.partition("-")
        if not reason.strip():
            print(f"coverage: exclusion on line {number} of {EXCLUSIONS.name} has no reason")
            reasoned = False
        ranges.append((name, int(first or 1), int(last or first or 10**9)))
    return ranges, reasoned


def excluded(ranges, name, line):
    return any(name == file and first <= line <= last for file, first, last in ranges)


def read_lines(info):
    """Hit counts per source line, from the lcov file of verilator_coverage."""
    files = collections.defaultdict(dict)
    current = None
    for line in info.read_text().split("\n"):
        if line.startswith("SF:"):
            current = relative(line[3:])
        elif line.startswith("DA:"):
            number, count = line[3:].split(",")[:2]
            files[current][int(number)] = max(files[current].get(int(number), 0), int(count))
    return files


def read_branches(points):
    """Hit flags per branch arm, from the merged points, over every hierarchy."""
    files = collections.defaultdict(dict)
    for line in points.read_text(errors="replace").split("\n"):
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        if fields.get("o") not in BRANCH_KINDS:
            continue
        key = (int(fields["l"]), fields.get("n"), fields["o"])
        name = relative(fields["f"])
        files[name][key] = files[name].get(key, False) or int(match.group(2)) > 0
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    inputs = sorted(str(path) for folder in INPUTS for path in folder.glob("*.dat"))
    if not inputs:
        print("coverage: no coverage points found; run the unit and top-level runs first")
        return 1
    print(f"coverage: merging {len(inputs)} runs")
    merged = BUILD / "merged.dat"
    info = BUILD / "merged.info"
    subprocess.run(["verilator_coverage", "--write", str(merged), *inputs], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)
    subprocess.run(
        ["verilator_coverage", "--annotate", str(BUILD / "annotated"), "--annotate-min", "1", str(merged)],
        check=True,
        stdout=subprocess.DEVNULL,
    )
    ranges, reasoned = read_exclusions()

    # Drop the excluded lines and the branch arms that start on them
    lines = read_lines(info)
    branches = read_branches(merged)
    dropped = 0
    for table in (lines, branches):
        for name, points in table.items():
            for key in [key for key in points if excluded(ranges, name, key if isinstance(key, int) else key[0])]:
                del points[key]
                dropped += 1
    shipped = []
    for filelist in ("rtl/csl_lsu_a.f", "rtl/csl_lsu_b.f"):
        for entry in (ROOT / filelist).read_text().split("\n"):
            entry = entry.split("//")[0].strip()
            if entry.startswith("rtl/csl_") and entry not in shipped:
                shipped.append(entry)

    # Tabulate each shipped file and the total
    rows = []
    unmeasured = []
    totals = [0, 0, 0, 0]
    for name in shipped:
        line_hits = lines.get(name, {})
        arm_hits = branches.get(name, {})
        counts = [
            sum(1 for count in line_hits.values() if count),
            len(line_hits),
            sum(1 for hit in arm_hits.values() if hit),
            len(arm_hits),
        ]
        totals = [total + count for total, count in zip(totals, counts)]
        if not counts[1] and not counts[3]:
            if excluded(ranges, name, 1) and excluded(ranges, name, 10**8):
                rows.append(f"{name:32} excluded")
            else:
                rows.append(f"{name:32} not measured, no run holds its points")
                unmeasured.append(name)
            continue
        rows.append(
            f"{name:32} lines {counts[0]:5}/{counts[1]:<5} {percent(counts[0], counts[1]):5.1f}%"
            f"   branches {counts[2]:5}/{counts[3]:<5} {percent(counts[2], counts[3]):5.1f}%"
        )
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    rows.append(
        f"{'total':32} lines {totals[0]:5}/{totals[1]:<5} {line_total:5.1f}%"
        f"   branches {totals[2]:5}/{totals[3]:<5} {branch_total:5.1f}%"
    )
    rows.append(f"{len(ranges)} exclusions in dv/coverage/exclusions.txt remove {dropped} lines and arms")
    rows.append(f"target {TARGET:.0f}% of lines and of branches")
    report = "\n".join(rows) + "\n"
    (BUILD / "report.txt").write_text(report)
    print(report, end="")
    print(f"coverage: report in {(BUILD / 'report.txt').relative_to(ROOT)}, annotated sources in build/coverage/annotated")

    if not reasoned:
        return 1
    if unmeasured:
        print(f"coverage: {len(unmeasured)} files not measured")
        return 1
    if line_total < TARGET or branch_total < TARGET:
        print(f"coverage: below the {TARGET:.0f}% target")
        return 1
    print("coverage: target met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
