# Line and branch coverage of the RTL from the merged Verilator points

import collections
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "coverage"
UNIT_POINTS = BUILD / "dat"
TOP_POINTS = ROOT / "build" / "tb" / "coverage_dat"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
VARIANTS = ("a", "b")
TARGET = 90.0

# Unit testbenches listed as known failures in dv/test_units.py
sys.path.insert(0, str(ROOT))
from dv.test_units import FOUR_STATE_UNITS  # noqa: E402
from dv.test_units import KNOWN_FAILURES as KNOWN_UNIT_FAILURES  # noqa: E402

# Unit testbench runs are unit_<unit>_<seed>.dat, top-level runs top_<variant>_<module>.<test>.s<seed>.dat
UNIT_FILE = re.compile(r"unit_(\w+)_(\d+)\.dat$")
TOP_FILE = re.compile(r"top_([a-z])_(\w+)\.(\w+)\.s(\d+)\.dat$")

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


def unit_of(name):
    """The unit of an RTL file: csl_dbank_wb.sv belongs to dbank, csl_l2_port.sv to l2_port."""
    stem = pathlib.Path(name).stem.removeprefix("csl_")
    return "l2_port" if stem.startswith("l2_port") else stem.split("_")[0]


def find_inputs():
    """Every points file, and the sets that are missing: a unit testbench or a variant with no run."""
    units = sorted(top.parent.name for top in (ROOT / "dv" / "unit").glob("*/top"))
    unit_runs = {unit: [] for unit in units}
    top_runs = {variant: [] for variant in VARIANTS}
    unknown = []
    for path in sorted(UNIT_POINTS.glob("*.dat")):
        match = UNIT_FILE.match(path.name)
        if match and match.group(1) in unit_runs:
            unit_runs[match.group(1)].append(path)
        else:
            unknown.append(path)
    for path in sorted(TOP_POINTS.glob("*.dat")):
        match = TOP_FILE.match(path.name)
        if match and match.group(1) in top_runs:
            top_runs[match.group(1)].append(path)
        else:
            unknown.append(path)
    # A unit testbench listed as a known failure stops before it writes its points
    excused = set(KNOWN_UNIT_FAILURES)
    for unit in sorted(excused & {unit for unit, runs in unit_runs.items() if not runs}):
        print(f"coverage: unit {unit} is a known failure and left no points")
    # CI runs some testbenches in the four-state simulator, which writes no
    # points. Excuse one only when its run log shows that it ran there.
    for unit in sorted(set(FOUR_STATE_UNITS) & {unit for unit, runs in unit_runs.items() if not runs}):
        if any((ROOT / "build" / "unit_sim" / unit).glob("run_*.log")):
            print(f"coverage: unit {unit} ran in the four-state simulator and left no points")
            excused.add(unit)
    missing = [f"unit testbench {unit}" for unit, runs in unit_runs.items() if not runs and unit not in excused]
    missing += [f"top level of variant {variant}" for variant, runs in top_runs.items() if not runs]
    missing += [f"{path.relative_to(ROOT)} (name not understood)" for path in unknown]
    for path in [path for runs in (*unit_runs.values(), *top_runs.values()) for path in runs]:
        if not path.stat().st_size:
            missing.append(f"{path.relative_to(ROOT)} (empty)")
    inputs = [path for runs in (*unit_runs.values(), *top_runs.values()) for path in runs]
    for unit, runs in unit_runs.items():
        print(f"coverage: unit {unit}: {len(runs)} runs")
    for variant, runs in top_runs.items():
        print(f"coverage: top level, variant {variant}: {len(runs)} tests")
    return inputs, missing


def row(title, counts):
    return (
        f"{title:32} lines {counts[0]:5}/{counts[1]:<5} {percent(counts[0], counts[1]):5.1f}%"
        f"   branches {counts[2]:5}/{counts[3]:<5} {percent(counts[2], counts[3]):5.1f}%"
    )


def main():
    inputs, missing = find_inputs()
    if missing:
        for item in missing:
            print(f"coverage: missing points: {item}")
        print("coverage: run make test with the coverage builds first")
        return 1
    print(f"coverage: merging {len(inputs)} runs")
    BUILD.mkdir(parents=True, exist_ok=True)
    merged = BUILD / "merged.dat"
    info = BUILD / "merged.info"
    commands = [
        ["verilator_coverage", "--write", str(merged), *map(str, inputs)],
        ["verilator_coverage", "--write-info", str(info), str(merged)],
        ["verilator_coverage", "--annotate", str(BUILD / "annotated"), "--annotate-min", "1", str(merged)],
    ]
    for command in commands:
        try:
            result = subprocess.run(command, stdout=subprocess.DEVNULL)
        except OSError as error:
            print(f"coverage: cannot run {command[0]}: {error}")
            return 1
        if result.returncode:
            print(f"coverage: {' '.join(command[:2])} failed with status {result.returncode}")
            return 1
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

    # Tabulate each shipped file, each unit and the total
    file_rows = []
    unmeasured = []
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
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
        units[unit_of(name)] = [total + count for total, count in zip(units[unit_of(name)], counts)]
        if not counts[1] and not counts[3]:
            if excluded(ranges, name, 1) and excluded(ranges, name, 10**8):
                file_rows.append(f"{name:32} excluded")
            else:
                file_rows.append(f"{name:32} not measured, no run holds its points")
                unmeasured.append(name)
            continue
        file_rows.append(row(name, counts))
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    rows = ["By unit, both variants, unit and top-level runs merged"]
    rows += [row(f"csl_{unit}", counts) for unit, counts in sorted(units.items()) if counts[1] or counts[3]]
    rows.append(row("total", totals))
    rows += ["", "By file"] + file_rows + [""]
    rows.append(f"{len(inputs)} runs merged")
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
