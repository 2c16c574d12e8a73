#!/bin/sh
# Check one Murphi model configuration with rumur
#
# usage: run.sh NAME MODEL DEADLOCK [CONSTANT=VALUE ...]

set -eu

name=$1
model=$2
deadlock=$3
shift 3

build=build
mkdir -p "$build"

# Apply the constant overrides of this configuration
cp "$model" "$build/$name.m"
for setting in "$@"; do
  constant=${setting%%=*}
  value=${setting#*=}
  if ! grep -Eq "^  $constant : [^;]*;" "$build/$name.m"; then
    echo "$name: no constant $constant in $model" >&2
    exit 1
  fi
  sed -i -E "s/^  $constant : [^;]*;/  $constant : $value;/" "$build/$name.m"
done

echo "$name: generating verifier from $model ${*:-(default sizes)}"
${RUMUR:-rumur} --quiet --deadlock-detection "$deadlock" \
  --output "$build/$name.c" "$build/$name.m"

echo "$name: compiling"
${CC:-gcc} -std=c11 -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread

echo "$name: checking"
start=$(date +%s)
status=0
"./$build/$name" > "$build/$name.log" 2>&1 || status=$?
seconds=$(( $(date +%s) - start ))

states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, \([0-9]*\) rules fired.*/\1 states, \2 rules/p' "$build/$name.log" | tail -n 1)
if [ "$status" -ne 0 ] || ! grep -q "No error found" "$build/$name.log"; then
  echo "$name: FAILED after ${seconds} s, ${states:-no state count}, see $build/$name.log"
  sed -n '/error trace for the error/,+2p' "$build/$name.log"
  exit 1
fi
echo "$name: passed, ${states} in ${seconds} s"
