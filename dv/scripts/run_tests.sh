#!/usr/bin/env bash
# Run every test in parallel and print one summary line.
# Tests named in dv/known_failures.txt are reported but do not fail the run.
set -u
build=$1
jobs=$2
mkdir -p "$build"

# Collect test names
units=$(ls dv/unit/*/tb.f 2>/dev/null | xargs -r -n1 dirname | xargs -r -n1 basename)
pys=$(ls dv/model/test_*.py 2>/dev/null | sed 's|dv/model/test_\(.*\)\.py|py_\1|')
tops=""
if [ -f dv/top/tests.list ]; then
  for cfg in large small; do
    tops="$tops $(awk -v c="$cfg" '!/^#/ && NF && ($3 == "" || $3 == c || $3 == "both") {print "top_" c "_" $1}' dv/top/tests.list)"
  done
fi

# Build the top level once per configuration, then run everything
results=$build/results.txt
: >"$results"
if [ -n "${tops// /}" ]; then
  printf '%s\n' top_build_large top_build_small |
    xargs -P 2 -I{} dv/scripts/run_one.sh "$build" {} | tee -a "$results"
fi
printf '%s\n' $units $pys $tops | grep -v '^$' |
  xargs -P "$jobs" -I{} dv/scripts/run_one.sh "$build" {} | tee -a "$results"

# Summarize against the known-failure list
known=$(grep -v '^#' dv/known_failures.txt 2>/dev/null | awk 'NF {print $1}')
pass=0
fail=0
kfail=0
while read -r verdict name _; do
  if [ "$verdict" = PASS ]; then
    pass=$((pass + 1))
  elif grep -qx "$name" <<<"$known"; then
    kfail=$((kfail + 1))
  else
    fail=$((fail + 1))
  fi
done <"$results"
echo "$pass passed, $fail failed, $kfail known failures"
[ "$fail" -eq 0 ]
