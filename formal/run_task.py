#!/usr/bin/env python3
"""Run one task of a proof and pass only on PASS."""

import argparse
import re
import resource
import subprocess
import sys
import time
from pathlib import Path

FORMAL = Path(__file__).resolve().parent
ROOT = FORMAL.parent
BUILD = ROOT / "build" / "formal"

# Time for reading and preparing the design, on top of the task's own timeout
PREPARE_SECONDS = 300

# Tasks that do not pass yet, with the reason. make formal leaves them out and the pytest
# case expects them to fail.
KNOWN_FAILURES = {}


def tasks(sby):
    """Return the task names listed in a .sby file."""
    names = []
    inside = False
    for line in sby.read_text().splitlines():
        line = line.strip()
        if line.startswith("["):
            inside = line == "[tasks]"
            continue
        if inside and line and not line.startswith("#"):
            names.append(line.split()[0])
    return names


def all_tasks():
    """Return every (proof, task) pair under formal/."""
    return [(sby.stem, task) for sby in sorted(FORMAL.glob("*.sby")) for task in tasks(sby)]


def task_timeout(sby, task):
    """Return the timeout option that applies to a task, in seconds."""
    timeout = None
    inside = False
    for line in sby.read_text().splitlines():
        line = line.strip()
        if line.startswith("["):
            inside = line == "[options]"
            continue
        if not inside:
            continue
        match = re.match(r"(?:(\S+):\s*)?timeout\s+(\d+)$", line)
        if match and match.group(1) in (None, task):
            timeout = int(match.group(2))
    if timeout is None:
        raise ValueError(f"{sby.name} gives task {task} no timeout")
    return timeout


def child_cpu():
    """Return the CPU seconds of all finished child processes."""
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def run(proof, task):
    """Run one task and return its status word, log path, wall and CPU seconds."""
    sby = FORMAL / f"{proof}.sby"
    workdir = BUILD / f"{proof}-{task}"
    log = BUILD / f"{proof}-{task}.log"
    BUILD.mkdir(parents=True, exist_ok=True)
    limit = task_timeout(sby, task) + PREPARE_SECONDS
    start = time.time()
    cpu = child_cpu()
    with log.open("w") as out:
        try:
            subprocess.run(["sby", "-f", sby.name, "-d", str(workdir), task],
                           cwd=FORMAL, stdout=out, stderr=subprocess.STDOUT,
                           timeout=limit, check=False)
        except subprocess.TimeoutExpired:
            return "TIMEOUT", log, time.time() - start, child_cpu() - cpu
    seconds = time.time() - start
    cpu = child_cpu() - cpu
    status = workdir / "status"
    if not log.exists() or not status.exists():
        return "MISSING", log, seconds, cpu
    words = status.read_text().split()
    return (words[0] if words else "MISSING"), log, seconds, cpu


def summary(log):
    """Return the summary lines of an sby log."""
    if not log.exists():
        return []
    return [line for line in log.read_text().splitlines()
            if "summary" in line or "DONE" in line][-6:]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("proof", nargs="?")
    parser.add_argument("task", nargs="?")
    parser.add_argument("--list", action="store_true", help="print every proof-task pair")
    parser.add_argument("--passing", action="store_true",
                        help="with --list, leave out the known failures")
    args = parser.parse_args()
    if args.list:
        for proof, task in all_tasks():
            name = f"{proof}-{task}"
            if not (args.passing and name in KNOWN_FAILURES):
                print(name)
        return 0
    if not args.proof or not args.task:
        parser.error("give a proof and a task, or --list")
    print(f"formal: {args.proof} {args.task} started", flush=True)
    status, log, seconds, cpu = run(args.proof, args.task)
    for line in summary(log):
        print(f"  {line}")
    if status != "PASS":
        print(f"formal: {args.proof} {args.task} {status} after {seconds:.0f} s "
              f"({cpu:.0f} CPU s), see {log}")
        return 1
    print(f"formal: {args.proof} {args.task} passed in {seconds:.0f} s ({cpu:.0f} CPU s)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
