#!/usr/bin/env bash
# Synthesize one build with the OpenROAD flow and time the netlist
set -euo pipefail
out=$(mkdir -p "$1" && cd "$1" && pwd)
build=$2
repo=$(pwd)
small=0
[ "$build" = small ] && small=1
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}"

echo "synth: $build build into $out"
export TMPDIR=/tmp
make -C "$FLOW_HOME" DESIGN_CONFIG="$repo/syn/config.mk" REPO="$repo" SMALL=$small BUILD="$build" \
  WORK_HOME="$out" NUM_CORES="${NUM_CORES:-$(nproc)}" synth 2>&1 | tee "$out/synth.log" | grep -E "^(Error|ERROR)|Chip area|Number of cells" || true

odb=$(ls "$out"/results/asap7/clm_lmac_$build/base/1_synth.odb 2>/dev/null || true)
if [ -z "$odb" ]; then
  echo "synth: FAIL, no netlist, see $out/synth.log"
  exit 1
fi

# Skip timing where only the netlist is wanted
if [ "${SYNTH_TIMING:-1}" = 0 ]; then
  echo "synth: netlist in $(dirname "$odb")/1_2_yosys.v, timing skipped"
  exit 0
fi

echo "synth: buffering and timing at the slow corner"
DESIGN_NAME=clm_lmac REPO="$repo" ODB="$odb" openroad -no_init -exit "$repo/syn/timing.tcl" 2>&1 | grep -v "1212" | tee "$out/timing.rpt"
grep -q "^wns" "$out/timing.rpt" || { echo "synth: FAIL, no timing summary"; exit 1; }

echo "synth: figures per unit"
python3 "$repo/syn/units.py" "$out"/reports/asap7/clm_lmac_$build/base/synth_stat.txt "$out/timing.rpt" | tee "$out/units.md"
