#!/usr/bin/env python3
# Mutation testing of the unit RTL

import argparse
import concurrent.futures
import csv
import fcntl
import os
import pathlib
import random
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).resolve().parent
TABLE = HERE / "table.csv"
CI_UNITS = HERE / "ci_units.txt"
BUILD = ROOT / "build" / "mutants"
RESULTS = BUILD / "results.csv"

TOTAL = 64
SEED = "cassiar-lsu mutants"
EXCLUDED = {"csl_pkg.sv", "csl_lsu.sv"}
COPIED = ("rtl", "dv", "include", "tools", "Makefile")
TOP_TIMEOUT = 3600
PROOF_TIMEOUT = 3600
# A mutant run may take this many times its baseline, and never less than
# MIN_TIMEOUT seconds, before it is stopped as a time-out
TIMEOUT_FACTOR = 10
MIN_TIMEOUT = 120

TOP_COMMAND = "python3 -m pytest -x -q -p no:cacheprovider "
TOP_TESTS = {
    "csl_ctl": "dv/tb/test_top.py::test_top[a-top_tests.register_bus]",
}
TOP_DEFAULT = "dv/tb/test_top.py::test_top[a-spike_tests.spike_memcpy]"
HEADER = (
    "# Deliberate test bugs for mutation testing, drawn by dv/mutants/mutants.py except rows 80 to 83 and 85 "
    "to 92, which carry the faults of rewritten lines again (Mutant table in the test plan). "
    "Each is applied only to a copy of the tree."
)
COLUMNS = ["id", "file", "line", "old", "new", "unit", "test", "class", "operator", "waiver"]

KILLED = "killed"
SURVIVED = "survived"
BUILD_ERROR = "build error"
LINE_GONE = "line gone"
TIMEOUT = "timeout"
BASELINE_FAILED = "baseline failed"
NOT_RUN = "not run"
PROVED = "proved equivalent"
NOT_PROVED = "not proved"

# Signal names that carry state, handshakes or selection
CONTROL_NAME = re.compile(
    r"state|valid|ready|sel|grant|busy|full|empty|pending|head|tail|ptr|pointer|count|stall|hold|ack|pop|push|"
    r"alloc|free|wait|done|enable|flush|replay|pick|winner|mode|fence|active|allow|take|win|issue|go\b|fire",
    re.IGNORECASE,
)
BOOLEAN_NAME = re.compile(
    r"valid|ready|busy|full|empty|pending|done|hold|stall|ack|fire|grant|enable|allow|hit|miss|wait|go\b|active|take",
    re.IGNORECASE,
)
ASSERTION = re.compile(
    r"\b(assert|assume|cover|property|endproperty|sequence|endsequence|disable\s+iff)\b|\$past|\$rose|\$fell|"
    r"\$stable|\|->|\|=>|##"
)
SKIPPED_DEFINE = re.compile(r"`if(n)?def\s+\w*(SYNTHESIS|ASSERT|FORMAL|SIM|VERILATOR)\w*", re.IGNORECASE)
ATOM = r"[!~]?\s*[A-Za-z_]\w*(?:\.[A-Za-z_]\w*)*(?:\[[^\[\]]*\])*"


# Source scanning

def split_comment(text):
    index = text.find("//")
    return (text, "") if index < 0 else (text[:index], text[index:])


def scan(path):
    """Classify every line of a unit file: (number, text, context, lhs)."""
    lines = path.read_text().splitlines()
    rows = []
    skip_depth = 0
    define_depth = 0
    in_block_comment = False
    always_depth = None
    function_depth = 0
    statement_lhs = None
    in_assign = False
    for number, text in enumerate(lines, 1):
        code, _ = split_comment(text)

        # Block comments and assertion-only regions
        if in_block_comment:
            if "*/" in code:
                in_block_comment = False
            rows.append((number, text, None, None))
            continue
        if "/*" in code and "*/" not in code:
            in_block_comment = True
        stripped = code.strip()
        if stripped.startswith("`if"):
            define_depth += 1
            if skip_depth == 0 and SKIPPED_DEFINE.search(stripped):
                skip_depth = define_depth
        if stripped.startswith("`endif"):
            if skip_depth == define_depth:
                skip_depth = 0
            define_depth -= 1
        if skip_depth or stripped.startswith("`") or ASSERTION.search(code):
            rows.append((number, text, None, None))
            continue

        # Procedural blocks, functions and continuous assignments
        context = None
        opened = len(re.findall(r"\bbegin\b", code))
        closed = len(re.findall(r"\bend\b", code))
        if re.search(r"\bfunction\b", code) and not re.search(r"\bendfunction\b", code):
            function_depth = 1
        elif re.search(r"\bendfunction\b", code):
            function_depth = 0
            rows.append((number, text, None, None))
            continue
        if re.search(r"\balways(_ff|_comb|_latch)?\b", code):
            always_depth = opened - closed
            rows.append((number, text, None, None))
            if always_depth <= 0 and ";" not in code:
                always_depth = 0
            continue
        if always_depth is not None:
            context = "always"
            always_depth += opened - closed
            if always_depth <= 0 and (closed or ";" in code):
                always_depth = None
        elif re.match(r"\s*assign\b", code):
            context = "assign"
            in_assign = ";" not in code
            statement_lhs = None
        elif in_assign:
            context = "assign"
            in_assign = ";" not in code
        elif function_depth:
            context = "function"

        # Left-hand side of the statement on this line, or of the one it continues
        lhs = None
        match = re.match(r"\s*(?:assign\s+)?([A-Za-z_][\w.]*)(?:\[[^=]*\])?\s*(<=|=)(?!=)", code)
        if match and context:
            lhs = match.group(1)
            statement_lhs = lhs if ";" not in code else None
        elif context and statement_lhs:
            lhs = statement_lhs
            if ";" in code:
                statement_lhs = None
        rows.append((number, text, context, lhs))
    return rows


# Fault operators, each returning every possible rewrite of the code part

def find_paren_end(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def op_invert(code, lhs):
    results = []
    for match in re.finditer(r"\b(if|while)\s*\(", code):
        start = match.end() - 1
        end = find_paren_end(code, start)
        if end is not None:
            results.append(code[: start + 1] + "!(" + code[start + 1 : end] + ")" + code[end:])
    if lhs and BOOLEAN_NAME.search(lhs) and not results:
        match = re.match(r"(\s*(?:assign\s+)?[A-Za-z_][\w.]*(?:\[[^=]*\])?\s*(?:<=|=)(?!=)\s*)(.+?)(;\s*)$", code)
        if match and not re.fullmatch(r"[0-9'bhdx_]+", match.group(2).strip()):
            results.append(match.group(1) + "!(" + match.group(2) + ")" + match.group(3))
    return results


def rhs_start(code):
    """Index after a leading nonblocking assignment, so that it is never taken for a comparison."""
    match = re.match(r"\s*[A-Za-z_]\w*(?:\[(?:[^\[\]]|\[[^\[\]]*\])*\]|\.\w+)*\s*<=", code)
    return match.end() if match else 0


def op_equality(code, lhs):
    results = []
    for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", code):
        swap = "!=" if match.group(1) == "==" else "=="
        results.append(code[: match.start()] + swap + code[match.end() :])
    return results


def op_relational(code, lhs):
    results = []
    start = rhs_start(code)
    for match in re.finditer(r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", code[start:]):
        begin = start + match.start()
        token = match.group(1)
        if token in ("<", ">") and code[begin - 1 : begin] in ("<", ">"):
            continue
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[token]
        results.append(code[:begin] + swap + code[begin + len(token) :])
    return results


def op_and_or(code, lhs):
    results = []
    for match in re.finditer(r"&&|\|\||(?<![&|])[&|](?![&|=>-])", code):
        swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[match.group(0)]
        results.append(code[: match.start()] + swap + code[match.end() :])
    return results


def op_drop_term(code, lhs):
    results = []
    for match in re.finditer(r"\s*(&&|\|\||(?<![&|])&(?!&)|(?<![&|])\|(?!\|))\s*" + ATOM + r"(?=\s*[);?:,&|])", code):
        before = code[: match.start()].rstrip()
        if before and (before[-1].isalnum() or before[-1] in "_)]"):
            results.append(code[: match.start()] + code[match.end() :])
    return results


def op_constant(code, lhs):
    results = []
    for match in re.finditer(r"1'b[01]|(?<![\w'])'[01](?![\w])", code):
        token = match.group(0)
        swap = token[:-1] + ("1" if token[-1] == "0" else "0")
        results.append(code[: match.start()] + swap + code[match.end() :])
    return results


def op_off_by_one(code, lhs):
    results = []
    for match in re.finditer(r"(?<![\w'.])(\d+)(?![\w'.])|(?<=')d(\d+)\b|(?<=\')\((\d+)\)", code):
        text = match.group(0)
        digits = re.search(r"\d+", text)
        value = int(digits.group(0))
        before = code[: match.start()].rstrip()
        if match.group(1) is not None and not before.endswith(("+", "-", "[", "<", ">", "=", ":", "*", "(", ",")):
            continue
        replaced = text[: digits.start()] + str(value + 1) + text[digits.end() :]
        results.append(code[: match.start()] + replaced + code[match.end() :])
    return results


OPERATORS = {
    "invert condition": op_invert,
    "== to !=": op_equality,
    "< to <=": op_relational,
    "& to |": op_and_or,
    "drop a term": op_drop_term,
    "swap 0/1 constant": op_constant,
    "off by one": op_off_by_one,
}


def rewrites(text, lhs):
    """Every (operator, new line) that applies to a source line."""
    code, comment = split_comment(text)
    found = []
    for name, function in OPERATORS.items():
        for new_code in function(code, lhs):
            if new_code != code:
                found.append((name, new_code + comment))
    return found


# Units and their tests

def unit_files():
    files = sorted(p for p in (ROOT / "rtl").glob("csl_*.sv") if p.name not in EXCLUDED)
    if not files:
        raise SystemExit("mutants: no unit files in rtl/")
    return files


def unit_of(path):
    """The unit testbench that compiles this file, or the top level."""
    relative = f"rtl/{path.name}"
    owners = []
    for listing in sorted((ROOT / "dv" / "unit").glob("*/tb.f")):
        if relative in listing.read_text().split():
            owners.append(listing.parent.name)
    stem = path.stem.removeprefix("csl_")
    for unit in owners:
        if stem == unit or stem.startswith(unit + "_"):
            return unit
    if owners:
        return owners[0]
    return "top"


def test_of(unit, path):
    # Every unit testbench runs its mutants in the four-state simulator,
    # which builds it in seconds where Verilator takes minutes
    if unit == "top":
        return TOP_COMMAND + TOP_TESTS.get(path.stem, TOP_DEFAULT)
    return f"tools/sim_unit.sh {unit} 1"


def is_top(test):
    return test.startswith(TOP_COMMAND)


PROVERS = ("eqy ", "sby ")


def is_proof(test):
    """An equivalence proof: the original tree as gold, the mutated copy under gate/ as gate.

    eqy runs a partitioned proof, and sby a miter of the two copies.
    """
    return test.startswith(PROVERS)


def proof_passed(test, returncode, text):
    """Whether a proof log ends in a full pass of its own kind."""
    if returncode != 0:
        return False
    if test.startswith("eqy "):
        return bool(re.search(r"\] Successfully proved designs equivalent$", text, re.MULTILINE)
                    and re.search(r"\] DONE \(PASS, rc=0\)$", text, re.MULTILINE))
    if test.startswith("sby "):
        outcomes = re.findall(r"\] DONE \((\w+), rc=\d+\)$", text, re.MULTILINE)
        proved = re.search(r"\] summary: (successful proof by k-induction\.|engine_\d+ \(abc pdr\) returned PASS)$",
                           text, re.MULTILINE)
        return outcomes == ["PASS"] and bool(proved)
    return False


def is_waived(row):
    """A survivor let stand by a written reason rather than a proof."""
    return bool(row["waiver"].strip()) and not is_proof(row["test"])


# Table

def read_table(path=TABLE):
    if not path.exists():
        return []
    with open(path, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines))


def write_table(rows, path=TABLE):
    with open(path, "w", newline="") as handle:
        handle.write(HEADER + "\n")
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow({column: row.get(column, "") for column in COLUMNS})


def candidates():
    """Mutable lines by class, as 'file:line' keys, with their rewrites."""
    pools = {"control": [], "other": []}
    details = {}
    for path in unit_files():
        for number, text, context, lhs in scan(path):
            if context is None or not text.strip():
                continue
            found = rewrites(text, lhs)
            if not found:
                continue
            kind = "control" if context in ("always", "assign") and lhs and CONTROL_NAME.search(lhs) else "other"
            key = f"rtl/{path.name}:{number}"
            pools[kind].append(key)
            details[key] = (path, number, text, lhs, found)
    return pools, details


def shuffled(keys, count):
    """Draw count keys with shuf and a fixed random source."""
    if shutil.which("shuf") is None:
        raise SystemExit("mutants: shuf is not on PATH")
    with tempfile.TemporaryDirectory() as folder:
        source = pathlib.Path(folder) / "random"
        source.write_bytes((SEED.encode() * 40000)[: 1 << 20])
        listing = pathlib.Path(folder) / "keys"
        listing.write_text("\n".join(keys) + "\n")
        run = subprocess.run(
            ["shuf", f"--random-source={source}", "-n", str(count), str(listing)],
            capture_output=True,
            text=True,
            check=True,
        )
    return run.stdout.split()


def make_row(identifier, key, details, kind):
    path, number, text, lhs, found = details[key]
    rng = random.Random(f"{SEED}:{identifier}")
    operator = rng.choice(sorted({name for name, _ in found}))
    new = rng.choice([line for name, line in found if name == operator])
    unit = unit_of(path)
    return {
        "id": str(identifier),
        "file": f"rtl/{path.name}",
        "line": str(number),
        "old": text.strip(),
        "new": new.strip(),
        "unit": unit,
        "test": test_of(unit, path),
        "class": kind,
        "operator": operator,
        "waiver": "",
    }


def draw(rows, wanted):
    """Add rows until the table holds wanted rows, half of them in control logic."""
    pools, details = candidates()
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for kind in ("control", "other"):
        have = sum(1 for row in rows if row["class"] == kind)
        need = wanted // 2 - have
        if need <= 0:
            continue
        free = [key for key in pools[kind] if key not in taken]
        print(f"mutants: drawing {need} {kind} lines from {len(free)} candidates")
        if len(free) < need:
            raise SystemExit(f"mutants: only {len(free)} {kind} lines left to draw")
        for key in shuffled(free, need):
            rows.append(make_row(next_id, key, details, kind))
            taken.add(key)
            next_id += 1
    return rows


def draw_new_files(rows):
    """Add rows for the unit files that have none, half of the new rows in control logic.

    Each such file gets one control and one other line. The files with no
    control line leave the classes uneven, and the shortfall is drawn from
    the remaining control lines of the same files.
    """
    pools, details = candidates()
    drawn = {row["file"] for row in rows}
    by_file = {}
    for kind, keys in pools.items():
        for key in keys:
            name = key.rsplit(":", 1)[0]
            if name not in drawn:
                by_file.setdefault(name, {"control": [], "other": []})[kind].append(key)
    if not by_file:
        raise SystemExit("mutants: every unit file has rows")
    print(f"mutants: drawing lines in {len(by_file)} files without rows: {', '.join(sorted(by_file))}")

    # One line of each class a file
    picked = []
    for name in sorted(by_file):
        for kind in ("control", "other"):
            if by_file[name][kind]:
                picked += [(key, kind) for key in shuffled(by_file[name][kind], 1)]

    # Even out the classes
    for kind, opposite in (("control", "other"), ("other", "control")):
        short = sum(1 for _, k in picked if k == opposite) - sum(1 for _, k in picked if k == kind)
        if short > 0:
            taken = {key for key, _ in picked}
            free = [key for entry in by_file.values() for key in entry[kind] if key not in taken]
            if len(free) < short:
                raise SystemExit(f"mutants: only {len(free)} {kind} lines left to draw")
            picked += [(key, kind) for key in shuffled(free, short)]

    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for key, kind in picked:
        rows.append(make_row(next_id, key, details, kind))
        next_id += 1
    return rows


# Applying and running

class LineNotFound(Exception):
    """The old text of a row cannot be placed in the tree."""


def normalized(text):
    return " ".join(text.split())


def unit_sources(row, root):
    """The row's file, then the other RTL files of its unit, where a split may have moved the line."""
    recorded = root / row["file"]
    names = []
    listing = root / "dv" / "unit" / row["unit"] / "tb.f"
    if listing.exists():
        names += [name for name in listing.read_text().split() if name.startswith("rtl/") and name.endswith(".sv")]
    stem = pathlib.Path(row["file"]).stem
    names += [f"rtl/{path.name}" for path in sorted((root / "rtl").glob(f"{stem}_*.sv"))]
    others = []
    for name in names:
        path = root / name
        if path != recorded and path.exists() and path.name not in EXCLUDED and path not in others:
            others.append(path)
    return recorded, others


def locate(row, root):
    """File and line index of the row's old text.

    The recorded file is searched first, taking the match nearest the drawn
    line. Failing that, the text must occur exactly once in the other files of
    the unit. LineNotFound tells why the row cannot be applied.
    """
    old = normalized(row["old"])
    number = int(row["line"])
    recorded, others = unit_sources(row, root)
    if recorded.exists():
        lines = recorded.read_text().splitlines()
        matches = [index for index, text in enumerate(lines) if normalized(text) == old]
        if matches:
            return recorded, min(matches, key=lambda index: abs(index + 1 - number))
    found = []
    for path in others:
        lines = path.read_text().splitlines()
        found += [(path, index) for index, text in enumerate(lines) if normalized(text) == old]
    searched = ", ".join([row["file"]] + [f"rtl/{path.name}" for path in others])
    if not found:
        raise LineNotFound(
            f"mutant {row['id']}: its line is gone: the old text of {row['file']}:{row['line']} "
            f"({row['old']!r}) is in none of {searched}. By the table's rule the row leaves the table."
        )
    if len(found) > 1:
        places = ", ".join(f"rtl/{path.name}:{index + 1}" for path, index in found)
        raise LineNotFound(
            f"mutant {row['id']}: the old text of {row['file']}:{row['line']} has left its file and occurs "
            f"{len(found)} times elsewhere in its unit ({places}), so the line cannot be told."
        )
    return found[0]


def make_copy(target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc")
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, target / name, ignore=ignore)
        elif source.exists():
            shutil.copy2(source, target / name)


def apply(row, copy_root):
    """Write the mutant into the copy; return the place written, as file:line."""
    path, index = locate(row, copy_root)
    lines = path.read_text().splitlines(keepends=True)
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return f"{path.relative_to(copy_root)}:{index + 1}"


def run_test(test, copy_root, log_path, timeout):
    """Run a test command in a copy; return (outcome, wall seconds, CPU seconds)."""
    start = time.time()
    with open(log_path, "w") as log:
        process = subprocess.Popen(
            test.split(), cwd=copy_root, stdout=log, stderr=subprocess.STDOUT, start_new_session=True
        )

        # Reap the test with its rusage, which counts every process it waited for
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if time.time() - start > timeout:
                os.killpg(process.pid, signal.SIGKILL)
                _, status, usage = os.wait4(process.pid, 0)
                return TIMEOUT, time.time() - start, usage.ru_utime + usage.ru_stime
            time.sleep(0.2)
    seconds = time.time() - start
    cpu = usage.ru_utime + usage.ru_stime
    returncode = os.waitstatus_to_exitcode(status)
    text = log_path.read_text(errors="replace")
    if is_proof(test):
        return (PROVED if proof_passed(test, returncode, text) else NOT_PROVED), seconds, cpu
    if re.search(r"^unit \w+: build failed|model build failed|left no executable", text, re.MULTILINE):
        return BUILD_ERROR, seconds, cpu
    if returncode == 0:
        return SURVIVED, seconds, cpu

    # Count a failure as a kill only when the simulation ran
    if is_top(test):
        ran = "AssertionError: no results file" not in text and re.search(r"\b\d+ failed\b", text) is not None
    else:
        ran = re.search(r"^unit \w+: running seed", text, re.MULTILINE) is not None
    return (KILLED if ran else NOT_RUN), seconds, cpu


def evidence(log_path):
    """The first failing line of a log, for the results file, a simulator report first."""
    lines = log_path.read_text(errors="replace").splitlines()
    for pattern in (r"^(FATAL|ERROR)\b|MISMATCH|watchdog|no progress", r"error|fail|fatal|timeout"):
        for line in lines:
            if re.search(pattern, line, re.IGNORECASE if pattern[0] != "^" else 0):
                return line.strip()[:200]
    return ""


def baseline(test):
    """Run a test on an unmutated copy once a run; return (passes, wall seconds, CPU seconds).

    Parallel workers ask for the same baselines, so one runs each while the
    others wait and then read its verdict.
    """
    name = re.sub(r"\W+", "_", test).strip("_")[-60:]
    folder = BUILD / "baseline"
    folder.mkdir(parents=True, exist_ok=True)
    run_id = os.environ.get("PYTEST_XDIST_TESTRUNUID", str(os.getpid()))
    with open(folder / f"{name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        verdict = folder / f"{name}.verdict"
        if verdict.exists():
            recorded_id, recorded_seconds, recorded = verdict.read_text().strip().split(" ", 2)
            if recorded_id == run_id:
                return recorded == SURVIVED, float(recorded_seconds), 0.0
        copy_root = folder / name
        make_copy(copy_root)
        timeout = TOP_TIMEOUT if is_top(test) else TOP_TIMEOUT // 4
        outcome, seconds, cpu = run_test(test, copy_root, folder / f"{name}.log", timeout)
        shutil.rmtree(copy_root, ignore_errors=True)
        print(f"mutants: baseline {test}: {'passes' if outcome == SURVIVED else outcome} "
              f"({seconds:.0f} s, {cpu:.0f} CPU s)", flush=True)
        verdict.write_text(f"{run_id} {seconds:.1f} {outcome}\n")
    return outcome == SURVIVED, seconds, cpu


def run_proof(row):
    """Prove a mutant equivalent: the copy's rtl/ is gold, gate/rtl/ holds the mutant."""
    copy_root = BUILD / "work" / f"m{row['id']}"
    log_path = BUILD / f"m{row['id']}.log"
    make_copy(copy_root)
    shutil.copytree(copy_root / "rtl", copy_root / "gate" / "rtl")
    try:
        place = "gate/" + apply(dict(row, unit="none"), copy_root / "gate")
    except LineNotFound as gone:
        shutil.rmtree(copy_root, ignore_errors=True)
        return LINE_GONE, 0.0, 0.0, str(gone)
    command = row["test"] + " -d work"
    outcome, seconds, cpu = run_test(command, copy_root, log_path, PROOF_TIMEOUT)
    shutil.rmtree(copy_root, ignore_errors=True)
    note = f"at {place}"
    if outcome != PROVED:
        lines = [line for line in log_path.read_text(errors="replace").splitlines()
                 if re.search(r"Could not prove|DONE \(|ERROR|unproven \$equiv", line)]
        note += ": " + (lines[0].strip()[:200] if lines else "no proof")
    return outcome, seconds, cpu, note


def run_mutant(row, baselines):
    """Apply one mutant to its own copy and run its test; return (outcome, seconds, CPU seconds, note)."""
    if is_proof(row["test"]):
        return run_proof(row)
    copy_root = BUILD / "work" / f"m{row['id']}"
    log_path = BUILD / f"m{row['id']}.log"
    make_copy(copy_root)
    try:
        place = apply(row, copy_root)
    except LineNotFound as gone:
        shutil.rmtree(copy_root, ignore_errors=True)
        return LINE_GONE, 0.0, 0.0, str(gone)
    passes, base_seconds = baselines.get(row["test"])
    if not passes:
        shutil.rmtree(copy_root, ignore_errors=True)
        return BASELINE_FAILED, 0.0, 0.0, f"{row['test']} fails on the unmutated tree"
    timeout = TOP_TIMEOUT if is_top(row["test"]) else max(MIN_TIMEOUT, TIMEOUT_FACTOR * base_seconds)
    outcome, seconds, cpu = run_test(row["test"], copy_root, log_path, timeout)
    shutil.rmtree(copy_root, ignore_errors=True)
    note = f"at {place}"
    if place != f"{row['file']}:{row['line']}":
        note += f" (drawn at {row['file']}:{row['line']})"
    if outcome == KILLED:
        note += f": {evidence(log_path)}"
    elif outcome == TIMEOUT:
        note += f": stopped after {timeout:.0f} s"
    return outcome, seconds, cpu, note


def run_rows(rows, jobs):
    BUILD.mkdir(parents=True, exist_ok=True)
    tests = sorted({row["test"] for row in rows if not is_proof(row["test"])})
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        measured = dict(zip(tests, pool.map(baseline, tests)))
        baselines = {test: (passes, seconds) for test, (passes, seconds, _) in measured.items()}
        baseline_cpu = sum(cpu for _, _, cpu in measured.values())
        futures = {pool.submit(run_mutant, row, baselines): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome, seconds, cpu, note = future.result()
            results[row["id"]] = (outcome, seconds, cpu, note)
            print(f"mutants: {row['id']:>3} {row['file']}:{row['line']} {row['operator']}: {outcome} "
                  f"({seconds:.0f} s, {cpu:.0f} CPU s) {note}", flush=True)
    mutant_cpu = sum(result[2] for result in results.values())
    print(f"mutants: {len(tests)} baselines took {baseline_cpu:.0f} CPU s, {len(results)} mutants {mutant_cpu:.0f} CPU s")
    return results


RESULT_COLUMNS = ["id", "file", "line", "unit", "class", "operator", "test", "outcome", "seconds", "cpu", "waiver", "note"]


def write_results(rows, results, path=RESULTS):
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(path, "w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(RESULT_COLUMNS)
        for row in rows:
            if row["id"] not in results:
                continue
            outcome, seconds, cpu, note = results[row["id"]]
            writer.writerow(
                [row["id"], row["file"], row["line"], row["unit"], row["class"], row["operator"], row["test"], outcome,
                 f"{seconds:.0f}", f"{cpu:.0f}", row["waiver"], note]
            )


def read_results(path=RESULTS):
    with open(path, newline="") as handle:
        return {row["id"]: row for row in csv.DictReader(handle)}


# Command line

def main(argv=None):
    parser = argparse.ArgumentParser(description="Draw, apply and run the RTL mutants")
    commands = parser.add_subparsers(dest="command", required=True)
    commands.add_parser("draw", help="draw the table once")
    commands.add_parser("top-up", help="add rows until the table holds the full count again")
    commands.add_parser("draw-files", help="add rows for the unit files that have none")
    commands.add_parser("follow", help="record where each row's old text is now, so that later edits are followed from there")
    commands.add_parser("prune", help="drop rows that did not build or whose line is gone, from the last results")
    run_parser = commands.add_parser("run", help="run mutants against their tests")
    run_parser.add_argument("ids", nargs="*", help="mutant ids (default: all)")
    run_parser.add_argument("--units", help="comma-separated units to run")
    run_parser.add_argument("--jobs", type=int, default=3)
    run_parser.add_argument("--results", type=pathlib.Path, default=RESULTS, help="results file to merge into")
    args = parser.parse_args(argv)

    rows = read_table()
    if args.command == "draw":
        if rows:
            raise SystemExit("mutants: the table is already drawn; use top-up to add rows")
        rows = draw([], TOTAL)
        write_table(rows)
        print(f"mutants: wrote {len(rows)} rows to {TABLE.relative_to(ROOT)}")
    elif args.command == "draw-files":
        before = len(rows)
        rows = draw_new_files(rows)
        write_table(rows)
        print(f"mutants: added {len(rows) - before} rows, the table holds {len(rows)}")
    elif args.command == "top-up":
        rows = draw(rows, TOTAL)
        write_table(rows)
        print(f"mutants: table holds {len(rows)} rows")
    elif args.command == "follow":
        for row in rows:
            try:
                path, index = locate(row, ROOT)
            except LineNotFound as gone:
                print(gone)
                continue
            place = (f"rtl/{path.name}", str(index + 1))
            if place != (row["file"], row["line"]):
                print(f"mutants: {row['id']} moved from {row['file']}:{row['line']} to {place[0]}:{place[1]}")
                row["file"], row["line"] = place
        write_table(rows)
    elif args.command == "prune":
        results = read_results() if RESULTS.exists() else {}
        kept = []
        for row in rows:
            outcome = results.get(row["id"], {}).get("outcome")
            try:
                locate(row, ROOT)
            except LineNotFound as gone:
                print(gone)
                outcome = LINE_GONE
            if outcome in (BUILD_ERROR, LINE_GONE):
                print(f"mutants: dropping {row['id']} {row['file']}:{row['line']} ({outcome})")
            else:
                kept.append(row)
        write_table(kept)
    elif args.command == "run":
        if not rows:
            raise SystemExit("mutants: no table; draw it first")
        selected = [row for row in rows if not args.ids or row["id"] in args.ids]
        if args.units:
            units = set(args.units.split(","))
            selected = [row for row in selected if row["unit"] in units]
        results = run_rows(selected, args.jobs)

        # Keep earlier results of mutants not run this time
        merged = {}
        if args.results.exists():
            for identifier, old in read_results(args.results).items():
                merged[identifier] = (old["outcome"], float(old["seconds"]), float(old.get("cpu") or 0), old["note"])
        merged.update(results)
        write_results(rows, merged, args.results)
        by_id = rows_by_id(rows)
        print(tally([verdict(by_id[i], r[0]) for i, r in results.items()], len(rows)))
        print(f"mutants: results in {args.results}")
        return 0 if all(accepted(rows_by_id(rows)[i], r[0]) for i, r in results.items()) else 1
    return 0


def accepted(row, outcome):
    """Whether a row's outcome meets the table: killed, proved, or a waived survivor."""
    if is_proof(row["test"]):
        return outcome == PROVED
    return outcome == KILLED or (outcome == SURVIVED and is_waived(row))


def verdict(row, outcome):
    """The count a row's outcome goes to: killed, proved, waived, survived, or the outcome itself."""
    if outcome == KILLED:
        return "killed"
    if outcome == PROVED:
        return "proved"
    if outcome == SURVIVED:
        return "waived" if is_waived(row) else "survived"
    return outcome


def tally(verdicts, table_rows):
    """One line with the count of each verdict, the four of the table's rule always named."""
    counts = {name: 0 for name in ("killed", "proved", "waived", "survived")}
    for name in verdicts:
        counts[name] = counts.get(name, 0) + 1
    listed = ", ".join(f"{count} {name}" for name, count in counts.items())
    return f"mutants: {len(verdicts)} of {table_rows} rows run: {listed}"


def rows_by_id(rows):
    return {row["id"]: row for row in rows}


if __name__ == "__main__":
    sys.exit(main())
