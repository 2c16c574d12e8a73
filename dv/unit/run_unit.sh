#!/usr/bin/env bash
# Build and run one unit testbench under Verilator
# usage: dv/unit/run_unit.sh UNIT [SEED [PLUSARG ...]]   (VERILATOR_JOBS=N limits the build)
# Every build carries line and branch coverage, and each run writes its points
# to build/coverage/dat/unit_UNIT_SEED.dat for make coverage.
set -euo pipefail
unit=$1
seed=${2:-1}
shift $(($# < 2 ? $# : 2))
root=$(cd "$(dirname "$0")/../.." && pwd)
dir=$root/dv/unit/$unit
build=$root/build/unit/$unit
points=$root/build/coverage/dat
mkdir -p "$build" "$points"
top=$(cat "$dir/top")
cd "$root"

# Compile the evaluation code without optimization, because most testbenches
# run for seconds while an optimized build takes minutes. The units listed
# here run long enough that optimizing pays.
OPTIMIZED_UNITS=" lq "
fast=-O0
case "$OPTIMIZED_UNITS" in *" $unit "*) fast=-O1 ;; esac

build_command=(verilator --binary --timing --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style
  --x-assign unique --x-initial unique
  -j "${VERILATOR_JOBS:-$(nproc)}" --Mdir "$build/obj" --top-module "$top"
  -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=$fast OPT_GLOBAL=-O1"
  -Irtl -f "dv/unit/$unit/tb.f")

# Fingerprint the sources by content, so that a changed file always rebuilds
# even when a checkout leaves its time stamp older than the binary
fingerprint() {
  {
    verilator --version
    printf '%s\n' "${build_command[@]}" | grep -v '^-j\|^[0-9]*$'
    find rtl "dv/unit/$unit" -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name top \) | sort
    for file in $(sed -n 's/^\([^+/][^ ]*\)$/\1/p' "dv/unit/$unit/tb.f") $(find rtl "dv/unit/$unit" -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.f' \) | sort); do
      sha1sum "$file"
    done
  } | sha1sum | cut -d' ' -f1
}

# Build once for all seeds, one caller at a time
exec 9>"$build/build.lock"
flock 9
binary=$build/obj/V$top
stamp=$build/obj/inputs.sha1
wanted=$(fingerprint)
if [ -x "$binary" ] && [ -f "$stamp" ] && [ "$(cat "$stamp")" = "$wanted" ]; then
  echo "unit $unit: $top is up to date"
else
  echo "unit $unit: building $top"
  rm -f "$stamp"
  "${build_command[@]}" >"$build/build.log" 2>&1 || {
    tail -40 "$build/build.log"
    echo "unit $unit: build failed"
    exit 1
  }
  echo "$wanted" >"$stamp"
fi
flock -u 9

echo "unit $unit: running seed $seed $*"
file=$points/unit_${unit}_$seed.dat
rm -f "$file"
"$binary" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" "$@" \
  +verilator+coverage+file+"$file" | tee "$build/run_$seed.log"
grep -q "^TEST PASSED" "$build/run_$seed.log" || {
  echo "unit $unit: no pass line"
  exit 1
}
