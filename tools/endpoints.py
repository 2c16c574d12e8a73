#!/usr/bin/env python3
"""Group the failing endpoints of a synthesis log by unit.

usage: tools/endpoints.py LOG [LOG ...]

Reads the section between "synth: every failing endpoint" and "synth: end of
failing endpoints" that tools/synth.tcl writes, and prints, for each pair of
ending and starting unit, the number of endpoints below zero, the worst slack
and the worst endpoint. A log without that section fails.
"""

import re
import sys

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$")


def unit_of(pin):
    """The top-level instance of a pin, or 'port' for a port of the block."""
    name = pin.split("/")[0]
    if "." not in name:
        return "port"
    first = name.split(".")[0]
    if first.startswith("g_bank["):
        parts = name.split(".")
        return f"{first}.{parts[1]}" if len(parts) > 2 else first
    return first


def read(path):
    rows = []
    inside = False
    closed = False
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line == "synth: every failing endpoint":
                inside = True
                continue
            if line == "synth: end of failing endpoints":
                closed = True
                break
            if not inside or not line.startswith("Endpoint "):
                continue
            match = ENDPOINT.match(line)
            if not match:
                sys.exit(f"endpoints: {path}: unparsed line: {line}")
            end, slack, start = match.groups()
            rows.append((unit_of(end), unit_of(start), float(slack), end, start))
    if not inside or not closed:
        sys.exit(f"endpoints: {path}: no complete failing-endpoint section")
    return rows


def main():
    if len(sys.argv) < 2:
        sys.exit(__doc__)
    for path in sys.argv[1:]:
        rows = read(path)
        print(f"{path}: {len(rows)} endpoints below zero")
        groups = {}
        for end_unit, start_unit, slack, end, start in rows:
            key = (end_unit, start_unit)
            count, worst, example = groups.get(key, (0, 0.0, None))
            if example is None or slack < worst:
                worst, example = slack, (end, start)
            groups[key] = (count + 1, worst, example)
        print(f"  {'to':<22} {'from':<22} {'count':>6} {'worst ps':>9}  worst endpoint")
        for (end_unit, start_unit), (count, worst, (end, start)) in sorted(
            groups.items(), key=lambda item: item[1][1]
        ):
            print(f"  {end_unit:<22} {start_unit:<22} {count:>6} {worst:>9.1f}  {end} from {start}")


if __name__ == "__main__":
    main()
