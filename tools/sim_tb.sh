#!/usr/bin/env bash
# Top-level cocotb tests on Poppy
# usage: tools/sim_tb.sh [[MODULE:]TEST ...]   (CSL_VARIANT=a|b, CSL_SEED=N)
# MODULE is a cocotb test module in dv/tb, top_tests by default
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
variant=${CSL_VARIANT:-a}
build=$root/build/tb/sim_$variant
mkdir -p "$build"
cd "$root"

# Select the tests
tests=("$@")
if [ ${#tests[@]} -eq 0 ]; then
  mapfile -t tests < <(python3 -c 'from dv.tb.suites import cases; print("\n".join(f"{m}:{t}" for m, t, _ in cases()))')
fi

# Point the simulator's VPI at cocotb
vpi=$(cocotb-config --lib-name-path vpi icarus)
export TOPLEVEL_LANG=verilog
export PYGPI_PYTHON_BIN=$(command -v python3)
export GPI_USERS=$(python3 -c 'import find_libpython, cocotb_tools.config as c; print(find_libpython.find_libpython() + ";" + c.pygpi_entry_point())')
export COCOTB_TOPLEVEL=csl_lsu_tb
export PYTHONPATH=$root
export CSL_COVERAGE_DIR=$root/build/tb/coverage_$variant

# Compile the design into Poppy's cache once, under a lock, because every
# test run of the variant then loads the same image
cache=$root/build/tb/poppy_cache
mkdir -p "$cache"
sources=(-Irtl -f "rtl/csl_lsu_$variant.f" -f rtl/csl_sim.f dv/tb/csl_lsu_tb.sv --top csl_lsu_tb --timescale 1ns/1ps)
if ! flock "$cache/$variant.lock" poppy sim --cache "$cache" "${sources[@]}" >"$build/compile.log" 2>&1; then
  tail -20 "$build/compile.log"
  echo "sim_tb: the design of variant $variant does not compile (log in $build/compile.log)"
  exit 1
fi

# Run each test and read its results, because a failed test still exits 0
passed=0
failed=0
for item in "${tests[@]}"; do
  module=top_tests
  test=$item
  if [[ $item == *:* ]]; then
    module=${item%%:*}
    test=${item#*:}
  fi
  seed=${CSL_SEED:-$(python3 -c "from dv.tb.suites import seed_of; print(seed_of('$module', '$test'))")}
  results=$build/$module.$test.s$seed.xml
  log=$build/$module.$test.s$seed.log
  rm -f "$results"
  echo "sim_tb: $module:$test (variant $variant, seed $seed)"
  COCOTB_TEST_MODULES=dv.tb.$module COCOTB_TEST_FILTER="[.]${test}\$" COCOTB_RESULTS_FILE=$results \
    COCOTB_RANDOM_SEED=$seed \
    poppy sim --cache "$cache" "${sources[@]}" --seed "$seed" -vpi "$vpi" >"$log" 2>&1 || true
  # Poppy reports a failed assertion or $error on a line of its own and goes on,
  # so such a line fails the test as a cocotb failure does
  if grep -q -E "^(ERROR|FATAL): " "$log"; then
    echo "sim_tb: $module:$test: the simulator reported $(grep -c -E '^(ERROR|FATAL): ' "$log") assertion or error lines"
    grep -E "^(ERROR|FATAL): " "$log" | sort | uniq -c | sort -rn | head -5
    simulator_errors=1
  else
    simulator_errors=0
  fi
  if [ "$simulator_errors" -eq 0 ] && python3 - "$results" <<'PY'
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
    passed=$((passed + 1))
    echo "sim_tb: $module:$test passed"
  else
    failed=$((failed + 1))
    echo "sim_tb: $module:$test failed (log in $log)"
    grep -E "FAIL|Error|error|assert" "$log" | head -20 || true
  fi
done
echo "sim_tb: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
