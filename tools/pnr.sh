#!/usr/bin/env bash
# Layout of one unit
# usage: tools/pnr.sh NAME TOP VARIANT DEFINES SOURCES   (DEFINES and SOURCES comma-separated or -)
# PNR_LIBS holds the slow-corner libraries, macro libraries last.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
name=$1
top=$2
variant=$3
defines=${4:--}
sources=${5:--}
threads=${PNR_THREADS:-4}
work=$root/build/pnr/$name
: "${FLOW_HOME:?pnr: FLOW_HOME is not set}"
: "${PNR_LIBS:?pnr: PNR_LIBS is not set}"
cd "$root"

# Start from an empty folder, so that no figure of an earlier run is read
rm -rf "$work"
mkdir -p "$work/netlist"

# Keep a record of the run for syn/pnr/summary.py: the commit, with a mark
# when the sources differ from it, the router's DRC count, the equivalence
# result and the wall time, which is written however the run ends
record=$work/run.txt
started=$(date +%s)
commit=$(git rev-parse --short=12 HEAD)
if [ -n "$(git status --porcelain -- rtl syn tools)" ]; then
  commit="$commit+changes"
fi
echo "pnr: commit $commit" >"$record"
trap 'echo "pnr: seconds $(( $(date +%s) - started ))" >>"$record"' EXIT

# Synthesize the unit, and write its reference and stages for the check
echo "pnr: $name: gatesyn ($top, variant $variant)"
if ! gatesyn tools/pnr_synth.tcl "$top" "rtl/csl_lsu_$variant.f" "$work/synth" "$threads" \
    "$defines" "$sources" $PNR_LIBS >"$work/synth.log" 2>&1; then
  tail -20 "$work/synth.log"
  echo "pnr: $name: synthesis failed (log in $work/synth.log)"
  exit 1
fi
grep "FLOW-040" "$work/synth.log" | sed "s/^/pnr: $name: /" || true
cp "$work/synth/$top.v" "$work/netlist/$top.v"

# Place and route with the stock flow on laypnr
echo "pnr: $name: laypnr under the stock flow"
start=$(date +%s)
if ! (cd "$work" && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk" \
    WORK_HOME="$work" OPENROAD_EXE="$(command -v laypnr)" PNR_TOP="$top" PNR_NAME="$name" \
    NUM_CORES="$threads" finish) >"$work/flow.log" 2>&1; then
  grep -E "ERROR|Error" "$work/flow.log" | tail -5 || true
  echo "pnr: $name: the flow stopped after $(( $(date +%s) - start )) s (log in $work/flow.log)"
  exit 1
fi
echo "pnr: $name: the flow finished in $(( $(date +%s) - start )) s"
results=$work/results/asap7/$name/base
test -s "$results/6_final.v" || { echo "pnr: $name: no routed netlist"; exit 1; }

# Count the router's DRC violations, one "violation type" entry each
drc_report=$work/reports/asap7/$name/base/5_route_drc.rpt
if [ -f "$drc_report" ]; then
  echo "pnr: drc $(grep -c -i "violation type" "$drc_report" || true)" >>"$record"
fi

# Drop the databases, layouts and parasitics, which take several gigabytes
# for the larger units, unless PNR_KEEP is set. The reports, the routed
# netlist and its constraints stay.
if [ -z "${PNR_KEEP:-}" ]; then
  rm -f "$results"/*.odb "$results"/*.def "$results"/*.gds "$results"/*.spef "$results/route.guide"
fi

# Prove the routed netlist equal to the reference. eqcheck refuses inputs in
# its working folder, so they lie one folder below it.
echo "pnr: $name: eqcheck of the routed netlist"
check=$work/eq
mkdir -p "$check/in"
cp "$work/synth/ref.v" "$work/synth/ref.v.boxes" "$check/in/"
cp "$results/6_final.v" "$check/in/routed.v"
cp -r "$work/synth/stages" "$check/in/stages"
golden_x=free
if grep -q -E "^(x|undriven|full_case|parallel_case) " "$work/synth/ref.findings"; then
  golden_x=dont_care
  echo "pnr: $name: the reference holds x or undriven values, checked with golden_x: dont_care"
  echo "pnr: reference x values taken as don't-care" >>"$record"
  grep -E "^(x|undriven|full_case|parallel_case) " "$work/synth/ref.findings" | sed "s/^/pnr: $name:   /"
fi
# The macro libraries are listed too, because the reference takes the macros
# as library cells, which are compared at their pins
lib_list=""
for lib in $PNR_LIBS; do
  lib_list="$lib_list${lib_list:+, }'$lib'"
done
cat >"$check/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
threads: $threads
budget_wall_s: ${PNR_EQ_WALL:-3600}
report_json: 'report.json'
JOB
set +e
(cd "$check" && eqcheck --config job.yaml) >"$check/eqcheck.log" 2>&1
status=$?
set -e
rm -rf "$check/in/stages" "$work/synth/stages"
if [ "$status" -ne 0 ]; then
  echo "pnr: equivalence failed (exit $status)" >>"$record"
  tail -10 "$check/eqcheck.log"
  echo "pnr: $name: eqcheck exit $status, the routed netlist is not proved equal (log in $check/eqcheck.log)"
  exit 1
fi
echo "pnr: equivalence proved" >>"$record"
echo "pnr: $name: routed netlist proved equal to the RTL ($(grep -m1 -i "equivalent" "$check/eqcheck.log" || true))"
