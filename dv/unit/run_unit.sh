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
# Build once for all seeds, one caller at a time. The large generated
# testbenches compile several times faster at low optimisation.
exec 9>"$build/build.lock"
flock 9
binary=$build/obj/V$top
if [ -x "$binary" ] && [ -z "$(find rtl dv/unit/"$unit" -newer "$binary" -type f -print -quit)" ]; then
  echo "unit $unit: $top is up to date"
else
  echo "unit $unit: building $top"
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique \
    -j "${VERILATOR_JOBS:-$(nproc)}" --Mdir "$build/obj" --top-module "$top" \
    -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1" \
    -Irtl -f "dv/unit/$unit/tb.f" >"$build/build.log" 2>&1 || {
    tail -40 "$build/build.log"
    echo "unit $unit: build failed"
    exit 1
  }
  touch "$binary"
fi
flock -u 9
echo "unit $unit: running seed $seed"
cd "$root"
"$binary" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" | tee "$build/run_$seed.log"
grep -q "^TEST PASSED" "$build/run_$seed.log" || {
  echo "unit $unit: no pass line"
  exit 1
}
