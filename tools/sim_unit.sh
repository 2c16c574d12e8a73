#!/usr/bin/env bash
# Unit testbenches on Poppy
# usage: tools/sim_unit.sh UNIT [SEED [+PLUSARG...]]   (SIM_BUILD_JOBS=N limits the build threads)
set -euo pipefail
unit=$1
seed=${2:-1}
shift $(($# < 2 ? $# : 2))
root=$(cd "$(dirname "$0")/.." && pwd)
dir=$root/dv/unit/$unit
build=$root/build/unit_sim/$unit
mkdir -p "$build"
top=$(cat "$dir/top")
cd "$root"

# Elaborate first, so that a source error is told apart from a failed run
echo "unit $unit: elaborating $top in four states"
if ! poppy sim --lint-only -Irtl -f "dv/unit/$unit/tb.f" --top "$top" >"$build/build.log" 2>&1; then
  tail -40 "$build/build.log"
  echo "unit $unit: build failed"
  exit 1
fi

# Run from unknown initial state. Poppy reports a failed assertion or $error
# on a line of its own and goes on, so such a line fails the run.
echo "unit $unit: running seed $seed${*:+ with $*}"
log=$build/run_$seed.log
status=0
poppy sim -Irtl -f "dv/unit/$unit/tb.f" --top "$top" --seed "$seed" +seed="$seed" "$@" \
  --build-threads "${SIM_BUILD_JOBS:-2}" 2>&1 | tee "$log" || status=$?
if grep -q -E "^(ERROR|FATAL): " "$log"; then
  echo "unit $unit: the simulator reported $(grep -c -E '^(ERROR|FATAL): ' "$log") assertion or error lines"
  exit 1
fi
if [ "$status" -ne 0 ] || ! grep -q "^TEST PASSED" "$log"; then
  echo "unit $unit: no pass line (exit $status)"
  exit 1
fi
echo "unit $unit: seed $seed passed"
