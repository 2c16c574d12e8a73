#!/usr/bin/env bash
# Gate-level tests of the synthesized block on Poppy
# usage: tools/sim_gate.sh NETLIST CONFIG [TEST ...]   (CONFIG full or layout)
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
netlist=$(realpath "$1")
config=$2
shift 2
tests=("$@")
if [ ${#tests[@]} -eq 0 ]; then
  tests=(reset_from_x single_loads_and_stores)
fi
: "${FLOW_HOME:?sim_gate: FLOW_HOME is not set}"
test -s "$netlist" || { echo "sim_gate: no netlist at $netlist"; exit 1; }
build=$root/build/gate/$config
mkdir -p "$build"
cd "$root"

# The netlist runs from X on the kit's cell models, without their timing
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
sources=(rtl/csl_pkg.sv "$netlist" "$cells"/asap7sc7p5t_*_RVT_TT_*.v "$cells/empty.v"
  rtl/sim/fakeram7_64x256.sv dv/tb/csl_lsu_tb.sv --top csl_lsu_tb --timescale 1ns/1ps -nospecify)

vpi=$(cocotb-config --lib-name-path vpi icarus)
export TOPLEVEL_LANG=verilog
export PYGPI_PYTHON_BIN=$(command -v python3)
export GPI_USERS=$(python3 -c 'import find_libpython, cocotb_tools.config as c; print(find_libpython.find_libpython() + ";" + c.pygpi_entry_point())')
export COCOTB_TOPLEVEL=csl_lsu_tb
export PYTHONPATH=$root
export CSL_COVERAGE_DIR=$build/coverage
export CSL_GATE_CONFIG=$config

echo "sim_gate: compiling $netlist ($config configuration)"
cache=$build/poppy_cache
mkdir -p "$cache"
if ! poppy sim --cache "$cache" "${sources[@]}" --lint-only >"$build/compile.log" 2>&1; then
  tail -20 "$build/compile.log"
  echo "sim_gate: the netlist does not compile (log in $build/compile.log)"
  exit 1
fi

# Run each test and read its results, because a failed test still exits 0
failed=0
for test in "${tests[@]}"; do
  results=$build/$test.xml
  log=$build/$test.log
  rm -f "$results"
  echo "sim_gate: $test"
  start=$(date +%s)
  COCOTB_TEST_MODULES=dv.gate.gate_level COCOTB_TEST_FILTER="[.]${test}\$" COCOTB_RESULTS_FILE=$results \
    COCOTB_RANDOM_SEED=1 poppy sim --cache "$cache" "${sources[@]}" --seed 1 -vpi "$vpi" >"$log" 2>&1 || true
  if ! grep -q -E "^(ERROR|FATAL): " "$log" && python3 - "$results" <<'PY'
import sys
import xml.etree.ElementTree as et
try:
    root = et.parse(sys.argv[1]).getroot()
except (OSError, et.ParseError):
    sys.exit(1)
cases = list(root.iter("testcase"))
bad = [c for c in cases if c.find("failure") is not None or c.find("error") is not None]
sys.exit(0 if len(cases) == 1 and not bad else 1)
PY
  then
    echo "sim_gate: $test passed in $(( $(date +%s) - start )) s"
  else
    failed=$((failed + 1))
    grep -E "^(ERROR|FATAL): |AssertionError|Error" "$log" | head -5 || true
    echo "sim_gate: $test FAILED in $(( $(date +%s) - start )) s (log in $log)"
  fi
done
if [ "$failed" -ne 0 ]; then
  echo "sim_gate: $failed of ${#tests[@]} tests failed"
  exit 1
fi
echo "sim_gate: all ${#tests[@]} tests passed"
