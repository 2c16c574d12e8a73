#!/usr/bin/env bash
# Build and run one unit testbench under Verilator
# usage: dv/unit/run_unit.sh UNIT [SEED]   (VERILATOR_JOBS=N limits the build)
set -euo pipefail
unit=$1
seed=${2:-1}
root=$(cd "$(dirname "$0")/../.." && pwd)
dir=$root/dv/unit/$unit
build=$root/build/unit/$unit
mkdir -p "$build"
top=$(cat "$dir/top")
cd "$root"
echo "unit $unit: building $top"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique \
  -j "${VERILATOR_JOBS:-$(nproc)}" --Mdir "$build/obj" --top-module "$top" \
  -Irtl -f "dv/unit/$unit/tb.f" > "$build/build.log" 2>&1 || {
  tail -40 "$build/build.log"
  echo "unit $unit: build failed"
  exit 1
}
echo "unit $unit: running seed $seed"
cd "$root"
"$build/obj/V$top" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" | tee "$build/run.log"
grep -q "^TEST PASSED" "$build/run.log" || {
  echo "unit $unit: no pass line"
  exit 1
}
