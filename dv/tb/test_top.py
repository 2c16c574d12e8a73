# Top-level cocotb tests of csl_lsu, one simulator run per test and variant

import fcntl
import os
import pathlib
import shutil
import subprocess
import time
import xml.etree.ElementTree as ElementTree

import pytest

from .suites import cases, seed_of

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
BUILD = ROOT / "build" / "tb"
VARIANTS = os.environ.get("CSL_VARIANTS", "a b").split()
RAND_RESET = os.environ.get("CSL_RAND_RESET", "2")

# The four-state simulator runs by default; CSL_SIM=verilator selects the
# two-state build from random initial state, which also counts coverage.
# CSL_SIM_A and CSL_SIM_B choose the simulator of one variant.
SIMULATOR = os.environ.get("CSL_SIM", "sim")


def simulator_of(variant):
    return os.environ.get(f"CSL_SIM_{variant.upper()}", SIMULATOR)

TIMEOUT = int(os.environ.get("CSL_TEST_TIMEOUT", "1800"))

# CSL_COVERAGE=1 builds the Verilator model with line and branch coverage in a
# folder of its own, and each test writes its points to build/tb/coverage_dat.
COVERAGE = os.environ.get("CSL_COVERAGE", "0") == "1"
COVERAGE_FLAGS = os.environ.get("CSL_COVERAGE_FLAGS", "--coverage-line").split()
# Build each model on half the cores by default, because the models of both
# variants can build at once and each compile job takes over half a gigabyte
BUILD_JOBS = os.environ.get("VERILATOR_JOBS", str(max(1, (os.cpu_count() or 2) // 2)))

# A few tests also run on the Verilator build of each variant, in one pytest
# case a variant so that no worker waits for another's build
VERILATOR_SMOKE = os.environ.get(
    "CSL_VERILATOR_SMOKE",
    "top_tests.single_loads_and_stores forward_tests.forward_latency litmus_tests.mp_tso spike_tests.spike_memcpy",
).split()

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
    inputs = sources + extra + [HERE / "csl_lsu_tb.sv", HERE / "ports.vlt"]
    if executable.exists() and executable.stat().st_mtime > max(path.stat().st_mtime for path in inputs):
        print(f"model {executable} is up to date", flush=True)
        return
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
    results = BUILD / "results" / f"{variant}_{module}.{name}.xml"
    results.parent.mkdir(parents=True, exist_ok=True)
    if results.exists():
        results.unlink()
    plusargs = [f"+verilator+rand+reset+{RAND_RESET}", f"+verilator+seed+{seed}"]
    if COVERAGE:
        points = BUILD / "coverage_dat" / f"top_{variant}_{module}.{name}.dat"
        points.parent.mkdir(parents=True, exist_ok=True)
        points.unlink(missing_ok=True)
        plusargs.append(f"+verilator+coverage+file+{points}")
    try:
        get_runner("verilator").test(
            test_module=f"dv.tb.{module}",
            hdl_toplevel="csl_lsu_tb",
            hdl_toplevel_lang="verilog",
            testcase=name,
            seed=seed,
            build_dir=build_dir(variant),
            test_dir=BUILD / "run" / f"{variant}_{module}.{name}",
            results_xml=str(results),
            plusargs=plusargs,
            extra_env={
                "PYTHONPATH": str(ROOT),
                "CSL_VARIANT": variant,
                "CSL_SEED": str(seed),
                "CSL_COVERAGE_DIR": str(BUILD / f"coverage_{variant}"),
            },
            log_file=BUILD / "run" / f"{variant}_{module}.{name}.log",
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
    return BUILD / f"sim_{variant}" / f"{module}.{name}.xml", run.returncode


# The Verilator runs come first among tests never timed, because each builds a model
def smoke_params():
    if not VERILATOR_SMOKE:
        return []
    return [
        pytest.param(variant, id=f"verilator-{variant}")
        for variant in VARIANTS
        if simulator_of(variant) != "verilator"
    ]


@pytest.mark.parametrize("variant", smoke_params())
def test_verilator_smoke(variant):
    known = {f"{module}.{name}": reason for module, name, reason in cases(variant)}
    for item, reason in VERILATOR_KNOWN_FAILURES.get(variant, {}).items():
        if item in known:
            known[item] = known[item] or reason
    started = time.monotonic()
    verilator_model(variant)
    print(f"verilator model of variant {variant} ready after {time.monotonic() - started:.0f} s", flush=True)
    failed = []
    for item in VERILATOR_SMOKE:
        assert item in known, f"{item} is not a top-level test of variant {variant}"
        module, name = item.split(".")
        seed = seed_of(module, name)
        results = run_verilator(variant, module, name, seed)
        tests, failures = results_of(results) if results.exists() else (0, [f"no results file from {item}"])
        if tests == 1 and not failures:
            print(f"{item}: variant {variant}, seed {seed}, Verilator: passed", flush=True)
        elif known[item]:
            print(f"{item}: variant {variant}, seed {seed}, Verilator: known failure ({known[item]})", flush=True)
        else:
            print(f"{item}: variant {variant}, seed {seed}, Verilator: FAILED", flush=True)
            failed.extend(failures or [f"{item}: {tests} cocotb tests ran"])
    assert not failed, "\n".join(failed)


def params():
    found = []
    for variant in VARIANTS:
        verilator_known = VERILATOR_KNOWN_FAILURES.get(variant, {}) if simulator_of(variant) == "verilator" else {}
        for module, name, reason in cases(variant):
            reason = reason or verilator_known.get(f"{module}.{name}")
            marks = [pytest.mark.xfail(reason=reason, strict=False)] if reason else []
            found.append(pytest.param(variant, module, name, id=f"{variant}-{module}.{name}", marks=marks))
    return found


@pytest.mark.parametrize("variant,module,name", params())
def test_top(variant, module, name):
    seed = seed_of(module, name)
    simulator = simulator_of(variant)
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

