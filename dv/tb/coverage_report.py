# Merge and print the cover points of the top-level tests

import pathlib
import sys

import yaml
from cocotb_coverage.coverage import merge_coverage

ROOT = pathlib.Path(__file__).resolve().parents[2]
FOLDERS = [ROOT / "build" / "tb" / "coverage_a", ROOT / "build" / "tb" / "coverage_b"]
REPORT = ROOT / "build" / "coverage" / "cover_points.txt"


def shown(path):
    path = path.resolve()
    return path.relative_to(ROOT) if path.is_relative_to(ROOT) else path


def main(*folders):
    folders = [pathlib.Path(folder) for folder in folders] or FOLDERS
    rows = []

    # Collect the databases of every folder, and fail on a folder with none
    files = []
    for folder in folders:
        found = sorted(path for path in folder.glob("*.yml") if path.name != "merged.yml")
        print(f"coverage: {len(found)} cover point files in {shown(folder)}")
        if not found:
            print(f"coverage: no cover point files in {shown(folder)}; run the top-level tests first")
            return 1
        files += found

    # Merge them into one database
    REPORT.parent.mkdir(parents=True, exist_ok=True)
    merged = REPORT.parent / "cover_points.yml"
    merge_coverage(lambda text: None, str(merged), *map(str, files))
    database = yaml.safe_load(merged.read_text())
    rows.append(f"{len(files)} test runs merged from {', '.join(folder.name for folder in folders)}")

    # Name every bin that no run hit
    missed = 0
    points = 0
    for name, item in sorted(database.items()):
        if "bins:_hits" not in item:
            continue
        points += 1
        hits = item["bins:_hits"]
        empty = [str(bin_name) for bin_name, count in hits.items() if not count]
        missed += len(empty)
        line = f"{name}: {item['coverage']}/{item['size']} bins"
        if empty:
            line += f", not hit: {', '.join(empty)}"
        rows.append(line)
    rows.append(f"{points} cover points, {missed} bins not hit")
    report = "\n".join(rows) + "\n"
    REPORT.write_text(report)
    print(report, end="")
    print(f"coverage: cover points in {shown(REPORT)}")
    # Report the unhit bins, which the README lists among the known issues
    if missed:
        print(f"coverage: {missed} bins of the test plan not hit, named above")
    return 0


if __name__ == "__main__":
    sys.exit(main(*sys.argv[1:]))
