# Merge and print the cover points of the top-level tests

import pathlib
import sys

import yaml
from cocotb_coverage.coverage import merge_coverage


def main(directory="build/tb/coverage"):
    folder = pathlib.Path(directory)
    files = sorted(str(path) for path in folder.glob("*.yml") if path.name != "merged.yml")
    if not files:
        print(f"coverage: no coverage files in {folder}")
        return 1
    merged = folder / "merged.yml"
    merge_coverage(lambda text: None, str(merged), *files)
    database = yaml.safe_load(merged.read_text())
    print(f"coverage: {len(files)} tests merged")
    missed = 0
    for name, item in sorted(database.items()):
        if "bins:_hits" not in item:
            continue
        hits = item["bins:_hits"]
        empty = [str(bin_name) for bin_name, count in hits.items() if not count]
        missed += len(empty)
        line = f"{name}: {item['coverage']}/{item['size']} bins"
        if empty:
            line += f", not hit: {', '.join(empty)}"
        print(line)
    print(f"coverage: {missed} bins not hit")
    return 0


if __name__ == "__main__":
    sys.exit(main(*sys.argv[1:]))
