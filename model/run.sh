#!/usr/bin/env bash
# Check the Murphi models with rumur
set -euo pipefail

out=${1:?usage: model/run.sh OUTDIR}
here=$(cd "$(dirname "$0")" && pwd)
models="ba_exchange ror_pipeline"
limit_seconds=300

# Check the tools
for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "model: FAIL, $tool not found"
    exit 1
  fi
done
mkdir -p "$out"

for name in $models; do
  # Generate and build the verifier
  echo "model: $name: generating verifier"
  rumur --deadlock-detection stuck --threads 2 --pack-state off \
    --output "$out/$name.c" "$here/$name.m"
  echo "model: $name: compiling"
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread

  # Run it, keeping the log
  echo "model: $name: checking (limit $limit_seconds s, log in $out/$name.log)"
  start=$(date +%s)
  rc=0
  timeout "$limit_seconds" "$out/$name" >"$out/$name.log" 2>&1 || rc=$?
  elapsed=$(( $(date +%s) - start ))
  if [ "$rc" -eq 124 ]; then
    echo "model: $name: FAIL, no result within $limit_seconds s"
    exit 1
  fi
  if [ "$rc" -ne 0 ] || ! grep -q "No error found" "$out/$name.log"; then
    grep -A2 "error trace for the error" "$out/$name.log" || tail -5 "$out/$name.log"
    echo "model: $name: FAIL, see $out/$name.log"
    exit 1
  fi
  states=$(grep -E "[0-9]+ states, [0-9]+ rules fired" "$out/$name.log" | tail -1 |
    sed -e 's/^[[:space:]]*//' -e 's/ in [0-9]*s\.$//')
  echo "model: $name: no error, $states (${elapsed} s)"
done
echo "model: PASS"
