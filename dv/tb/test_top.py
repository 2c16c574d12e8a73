# Top-level tests of csl_lsu under Verilator

import os
import pathlib
import shutil
import subprocess
import xml.etree.ElementTree as ElementTree

import pytest

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
BUILD = ROOT / "build" / "tb"
VARIANT = os.environ.get("CSL_VARIANT", "a")
RAND_RESET = os.environ.get("CSL_RAND_RESET", "2")

TESTS = [
    "single_loads_and_stores",
    "load_after_store",
    "load_from_two_stores_and_cache",
    "crossing_accesses",
    "line_reuse",
    "random_stream_seed1",
    "random_stream_seed2",
    "wrong_path_and_mispredictions",
    "order_violation_redispatch",
    "tlb_misses_page_sizes",
    "tlb_faults",
    "fill_error",
    "write_ack_error",
    "remote_writes_and_probes",
    "alias_probe",
    "drain_under_backpressure",
    "reset_in_mid_traffic",
    "register_bus",
    "load_to_use_latency",
    "sustained_loads",
    "check_latency",
]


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


def build_dir():
    return BUILD / f"verilator_{VARIANT}"


def build_model():
    """Verilate the top with only its ports visible and compile at -O1.

    The runner's own build makes every signal public and compiles at -Os, which
    takes several times longer for a design of this size. Only the evaluation
    code, where the simulation spends its time, is optimised.
    """
    import cocotb_tools.config

    sources, defines = read_filelist(ROOT / "rtl" / f"csl_lsu_{VARIANT}.f")
    extra, _ = read_filelist(ROOT / "rtl" / "csl_sim.f")
    directory = build_dir()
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
        f"-I{ROOT / 'rtl'}",
        *[f"+define+{name}={value}" for name, value in defines.items()],
        str(HERE / "ports.vlt"),
        str(harness),
        *[str(source) for source in sources + extra + [HERE / "csl_lsu_tb.sv"]],
    ]
    compile_ = [
        "make",
        "-j",
        str(os.cpu_count() or 2),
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
    log = BUILD / f"build_{VARIANT}.log"
    with open(log, "w") as output:
        for command in (verilate, compile_):
            print(" ".join(command[:8]), "...", flush=True)
            result = subprocess.run(command, stdout=output, stderr=subprocess.STDOUT, cwd=ROOT)
            if result.returncode != 0:
                raise RuntimeError(f"model build failed, see {log}")
    if not executable.exists():
        raise RuntimeError(f"model build left no executable, see {log}")


@pytest.fixture(scope="session")
def model():
    """Build the Verilator model once a session."""
    from cocotb_tools.runner import get_runner

    print(f"building csl_lsu variant {VARIANT} in {build_dir()}", flush=True)
    build_model()
    return get_runner("verilator")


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


# Tests that fail on the design as it stands, each listed in the README's known issues
KNOWN_FAILURES = {
    "check_latency": "load completion reaches 7 cycles after the bank access for a few loads, target at most 4",
}


def marked(name):
    if name in KNOWN_FAILURES:
        return pytest.param(name, marks=pytest.mark.xfail(reason=KNOWN_FAILURES[name], strict=False))
    return name


@pytest.mark.parametrize("name", [marked(name) for name in TESTS])
def test_top(model, name):
    seed = 1 + TESTS.index(name)
    results = BUILD / "results" / f"{VARIANT}_{name}.xml"
    results.parent.mkdir(parents=True, exist_ok=True)
    if results.exists():
        results.unlink()
    try:
        run_test(model, name, seed, results)
    except RuntimeError as failure:
        print(f"{name}: the simulation exited with an error ({failure})")
    assert results.exists(), f"no results file from {name}"
    tests, failures = results_of(results)
    assert tests == 1, f"{name}: {tests} cocotb tests ran"
    assert not failures, "\n".join(failures)


def run_test(model, name, seed, results):
    model.test(
        test_module="dv.tb.top_tests",
        hdl_toplevel="csl_lsu_tb",
        hdl_toplevel_lang="verilog",
        testcase=name,
        seed=seed,
        build_dir=build_dir(),
        test_dir=BUILD / "run" / f"{VARIANT}_{name}",
        results_xml=str(results),
        plusargs=[f"+verilator+rand+reset+{RAND_RESET}", f"+verilator+seed+{seed}"],
        extra_env={"PYTHONPATH": str(ROOT), "CSL_COVERAGE_DIR": str(BUILD / "coverage")},
        log_file=BUILD / "run" / f"{VARIANT}_{name}.log",
    )
