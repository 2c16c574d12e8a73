#!/usr/bin/env bash
# Unit testbenches with line and branch coverage
# usage: dv/coverage/run_units.sh [UNIT ...]   (VERILATOR_JOBS=N limits each build)
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
units=("$@")
if [ ${#units[@]} -eq 0 ]; then
  mapfile -t units < <(for top in dv/unit/*/top; do basename "$(dirname "$top")"; done)
fi
points=build/coverage/dat
mkdir -p "$points"
failed=()

for unit in "${units[@]}"; do
  top=$(cat "dv/unit/$unit/top")
  build=build/coverage/unit/$unit
  mkdir -p "$build"

  # Build with coverage in a folder of its own
  echo "coverage: building $unit"
  if ! verilator --binary --timing --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique \
    -j "${VERILATOR_JOBS:-$(nproc)}" --Mdir "$build/obj" --top-module "$top" \
    -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1" \
    -Irtl -f "dv/unit/$unit/tb.f" >"$build/build.log" 2>&1; then
    tail -20 "$build/build.log"
    echo "coverage: $unit build failed"
    failed+=("$unit")
    continue
  fi

  # Run the seeds of make test, each writing its own points
  for seed in 1 2; do
    file=$points/unit_${unit}_$seed.dat
    rm -f "$file"
    echo "coverage: running $unit seed $seed"
    "$build/obj/V$top" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
      +verilator+coverage+file+"$file" >"$build/run_$seed.log" 2>&1
    if ! grep -q "^TEST PASSED" "$build/run_$seed.log" || [ ! -s "$file" ]; then
      echo "coverage: $unit seed $seed failed or wrote no points (log in $build/run_$seed.log)"
      failed+=("$unit:$seed")
    fi
  done
done

if [ ${#failed[@]} -ne 0 ]; then
  echo "coverage: unit runs failed: ${failed[*]}"
  exit 1
fi
echo "coverage: ${#units[@]} units run"
