# Top-level cocotb tests of csl_lsu, one simulator run per test and variant

import fcntl
import hashlib
import os
import pathlib
import re
import shutil
import subprocess
import xml.etree.ElementTree as ElementTree

import pytest

from .suites import runs, seed_of, simulator_of

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
BUILD = ROOT / "build" / "tb"
VARIANTS = os.environ.get("CSL_VARIANTS", "a b").split()
RAND_RESET = os.environ.get("CSL_RAND_RESET", "2")

TIMEOUT = int(os.environ.get("CSL_TEST_TIMEOUT", "1800"))

# Every Verilator build carries line and branch coverage, and each run writes
# its points to build/tb/coverage_dat; CSL_COVERAGE=0 builds without it.
COVERAGE = os.environ.get("CSL_COVERAGE", "1") == "1"
COVERAGE_FLAGS = os.environ.get("CSL_COVERAGE_FLAGS", "--coverage-line").split()
# Build each model on half the cores by default, because the models of both
# variants can build at once and each compile job takes over half a gigabyte
BUILD_JOBS = os.environ.get("VERILATOR_JOBS", str(max(1, (os.cpu_count() or 2) // 2)))

# Tests that fail on the Verilator build only, by variant
VERILATOR_KNOWN_FAILURES = {}


def read_filelist(path):
    """Sources and defines of a .f file, paths relative to the repository."""
    sources = []
    defines = {}
    for line in path.read_text().split("\n"):
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("+define+"):
            for item in line[len("+define+") :].split("+"):
                name, _, value = item.partition("=")
                defines[name] = value or 1
        else:
            sources.append(ROOT / line)
    return sources, defines


def build_dir(variant):
    return BUILD / (f"verilator_cov_{variant}" if COVERAGE else f"verilator_{variant}")


def build_model(variant):
    """Verilate the top with only its ports visible and compile at -O1.

    The runner's own build makes every signal public and compiles at -Os, which
    takes several times longer for a design of this size. Only the evaluation
    code, where the simulation spends its time, is optimised.
    """
    import cocotb_tools.config

    sources, defines = read_filelist(ROOT / "rtl" / f"csl_lsu_{variant}.f")
    extra, _ = read_filelist(ROOT / "rtl" / "csl_sim.f")
    directory = build_dir(variant)
    directory.mkdir(parents=True, exist_ok=True)
    executable = directory / "csl_lsu_tb"
    stamp = directory / "inputs.sha1"
    inputs = sources + extra + [HERE / "csl_lsu_tb.sv", HERE / "ports.vlt"] + sorted((ROOT / "rtl").glob("*.sv*"))
    # Fingerprint the sources by content, so that a changed file always rebuilds
    digest = hashlib.sha1(" ".join(COVERAGE_FLAGS if COVERAGE else []).encode())
    for path in inputs:
        digest.update(str(path.relative_to(ROOT)).encode())
        digest.update(path.read_bytes())
    wanted = digest.hexdigest()
    if executable.exists() and stamp.exists() and stamp.read_text() == wanted:
        print(f"model {executable} is up to date", flush=True)
        return
    stamp.unlink(missing_ok=True)
    libs = cocotb_tools.config.libs_dir
    harness = cocotb_tools.config.share_dir / "lib" / "verilator" / "verilator.cpp"
    verilate = [
        "verilator",
        "-cc",
        "--exe",
        "-Mdir",
        str(directory),
        "--top-module",
        "csl_lsu_tb",
        "--vpi",
        "--prefix",
        "Vtop",
        "-o",
        "csl_lsu_tb",
        "-LDFLAGS",
        f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator",
        "--assert",
        "--x-assign",
        "unique",
        "--x-initial",
        "unique",
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        *(COVERAGE_FLAGS if COVERAGE else []),
        f"-I{ROOT / 'rtl'}",
        *[f"+define+{name}={value}" for name, value in defines.items()],
        str(HERE / "ports.vlt"),
        str(harness),
        *[str(source) for source in sources + extra + [HERE / "csl_lsu_tb.sv"]],
    ]
    compile_ = [
        "make",
        "-j",
        BUILD_JOBS,
        "-C",
        str(directory),
        "-f",
        "Vtop.mk",
        "VM_TRACE=0",
        *(["OBJCACHE=ccache"] if shutil.which("ccache") else []),
        "OPT_FAST=-O1",
        "OPT_SLOW=-O0",
        "OPT_GLOBAL=-O1",
    ]
    log = BUILD / f"build_{directory.name}.log"
    with open(log, "w") as output:
        for command in (verilate, compile_):
            print(" ".join(command[:8]), "...", flush=True)
            result = subprocess.run(command, stdout=output, stderr=subprocess.STDOUT, cwd=ROOT)
            if result.returncode != 0:
                raise RuntimeError(f"model build failed, see {log}")
    if not executable.exists():
        raise RuntimeError(f"model build left no executable, see {log}")
    stamp.write_text(wanted)


def verilator_model(variant):
    """Build the Verilator model of a variant once, whichever worker asks first."""
    BUILD.mkdir(parents=True, exist_ok=True)
    with open(BUILD / f"build_{build_dir(variant).name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        build_model(variant)


def results_of(path):
    """Return (tests, failures) of a cocotb results file, and the failure texts."""
    root = ElementTree.parse(path).getroot()
    tests = 0
    failures = []
    for case in root.iter("testcase"):
        tests += 1
        for tag in ("failure", "error"):
            for item in case.iter(tag):
                failures.append(f"{case.get('name')}: {item.get('message') or item.text or tag}")
    return tests, failures


def run_verilator(variant, module, name, seed):
    from cocotb_tools.runner import get_runner

    verilator_model(variant)
    results = BUILD / "results" / f"{variant}_{module}.{name}.s{seed}.xml"
    results.parent.mkdir(parents=True, exist_ok=True)
    if results.exists():
        results.unlink()
    plusargs = [f"+verilator+rand+reset+{RAND_RESET}", f"+verilator+seed+{seed}"]
    if COVERAGE:
        points = BUILD / "coverage_dat" / f"top_{variant}_{module}.{name}.s{seed}.dat"
        points.parent.mkdir(parents=True, exist_ok=True)
        points.unlink(missing_ok=True)
        plusargs.append(f"+verilator+coverage+file+{points}")
    try:
        get_runner("verilator").test(
            test_module=f"dv.tb.{module}",
            hdl_toplevel="csl_lsu_tb",
            hdl_toplevel_lang="verilog",
            # Match the whole name, as the runner's own testcase filter takes
            # every test whose name ends with it
            test_filter=rf"\.{re.escape(name)}$",
            seed=seed,
            build_dir=build_dir(variant),
            test_dir=BUILD / "run" / f"{variant}_{module}.{name}.s{seed}",
            results_xml=str(results),
            plusargs=plusargs,
            extra_env={
                # Let the model queue port writes itself and drive the clock
                # from C++, which saves two Python wake-ups a cycle
                "COCOTB_TRUST_INERTIAL_WRITES": "1",
                "PYTHONPATH": str(ROOT),
                "CSL_VARIANT": variant,
                "CSL_SEED": str(seed),
                "CSL_COVERAGE_DIR": str(BUILD / f"coverage_{variant}"),
            },
            log_file=BUILD / "run" / f"{variant}_{module}.{name}.s{seed}.log",
        )
    except (RuntimeError, SystemExit) as failure:
        print(f"{name}: the simulation exited with an error ({failure})")
    return results


def run_simulator(variant, module, name, seed):
    env = dict(os.environ, CSL_VARIANT=variant, CSL_SEED=str(seed))
    run = subprocess.run(
        ["bash", str(ROOT / "tools" / "sim_tb.sh"), f"{module}:{name}"],
        cwd=ROOT,
        env=env,
        capture_output=True,
        text=True,
        timeout=TIMEOUT,
    )
    print(run.stdout[-3000:], run.stderr[-2000:], flush=True)
    # The script also fails a test whose log holds an assertion or error line
    return BUILD / f"sim_{variant}" / f"{module}.{name}.s{seed}.xml", run.returncode


# make regress runs each test with three simulator seeds, the first that of CI
ROUNDS = 3 if os.environ.get("CSL_LENGTH", "ci") == "regress" else 1


def params():
    found = []
    for variant in VARIANTS:
        for module, name, reason in runs(variant):
            if simulator_of(variant, module, name) == "verilator":
                reason = reason or VERILATOR_KNOWN_FAILURES.get(variant, {}).get(f"{module}.{name}")
            marks = [pytest.mark.xfail(reason=reason, strict=False)] if reason else []
            for round_index in range(ROUNDS):
                suffix = f"-r{round_index}" if round_index else ""
                found.append(
                    pytest.param(variant, module, name, round_index, id=f"{variant}-{module}.{name}{suffix}", marks=marks)
                )
    return found


@pytest.mark.parametrize("variant,module,name,round_index", params())
def test_top(variant, module, name, round_index):
    seed = seed_of(module, name) + 1000 * round_index
    simulator = simulator_of(variant, module, name)
    print(f"{module}.{name}: variant {variant}, seed {seed}, simulator {simulator}", flush=True)
    returncode = 0
    if simulator == "verilator":
        results = run_verilator(variant, module, name, seed)
    else:
        results, returncode = run_simulator(variant, module, name, seed)
    assert results.exists(), f"no results file from {module}.{name}"
    tests, failures = results_of(results)
    assert tests == 1, f"{module}.{name}: {tests} cocotb tests ran"
    assert not failures, "\n".join(failures)
    assert returncode == 0, f"{module}.{name}: the simulator reported assertion or error lines"

