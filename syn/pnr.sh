#!/usr/bin/env bash
# Place and route one unit with the OpenROAD flow and check the result
set -euo pipefail
out=$(mkdir -p "$1" && cd "$1" && pwd)
unit=$2
build=$3
repo=$(pwd)
small=0
[ "$build" = small ] && small=1
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}"

# Run the stock flow to the final report
echo "pnr: $unit, $build build, into $out"
export TMPDIR=/tmp
rc=0
make -C "$FLOW_HOME" DESIGN_CONFIG="$repo/syn/config.mk" REPO="$repo" SMALL=$small BUILD="$build" \
  UNIT="$unit" WORK_HOME="$out" NUM_CORES="${NUM_CORES:-$(nproc)}" >"$out/pnr.log" 2>&1 || rc=$?
if [ "$rc" -ne 0 ]; then
  tail -20 "$out/pnr.log"
  echo "pnr: FAIL, flow stopped, see $out/pnr.log"
  exit 1
fi

# Check routing, DRC and slack at both corners from the flow's metrics
python3 - "$out/logs/asap7/${unit}_$build/base" <<'PY'
import glob, json, sys
metrics = {}
for path in sorted(glob.glob(sys.argv[1] + "/*.json")):
    try:
        metrics.update(json.load(open(path)))
    except ValueError:
        print(f"pnr: FAIL, cannot parse {path}")
        sys.exit(1)
need = {"detailedroute__route__drc_errors": "router DRC violations",
        "detailedroute__route__net": "nets routed"}
failed = False
for key, label in need.items():
    if key not in metrics:
        print(f"pnr: FAIL, no {label} in the flow's metrics")
        failed = True
    else:
        print(f"pnr: {label}: {metrics[key]}")
if metrics.get("detailedroute__route__drc_errors", 1) != 0:
    failed = True
slacks = {k: v for k, v in metrics.items() if k.startswith("finish__timing__") and
          ("setup__ws" in k or "hold__ws" in k)}
if not slacks:
    print("pnr: FAIL, no final setup or hold slack in the flow's metrics")
    failed = True
for key, value in sorted(slacks.items()):
    print(f"pnr: {key}: {value}")
    if float(value) < 0:
        failed = True
for key in ("finish__design__instance__count", "finish__design__instance__area"):
    if key in metrics:
        print(f"pnr: {key}: {metrics[key]}")
print("pnr: PASS" if not failed else "pnr: FAIL")
sys.exit(1 if failed else 0)
PY
