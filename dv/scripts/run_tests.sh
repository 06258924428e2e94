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
  # Longest first: the optional fourth column is a run-time weight
  tops=$(awk '!/^#/ && NF {
      for (i = 0; i < 2; i++) {
        c = i ? "small" : "large"
        if ($3 == "" || $3 == c || $3 == "both") print ($4 == "" ? 0 : $4), "top_" c "_" $1
      }
    }' dv/top/tests.list | sort -k1,1nr -s | awk '{print $2}')
fi

loops=$(awk '!/^#/ && NF {print "loop_" $1}' dv/loop/tests.list 2>/dev/null)

run_list() {
  grep -v '^$' | xargs -r -P "$1" -I{} dv/scripts/run_one.sh "$build" {} | tee -a "$results"
}

# The two top builds take two cores each, then their tests take every core.
# Unit benches, model tests and loopback tests share the other cores meanwhile.
results=$build/results.txt
: >"$results"
if [ -n "${tops// /}" ]; then
  (
    printf '%s\n' top_build_large top_build_small | run_list 2
    printf '%s\n' $tops | run_list "$jobs"
  ) &
  side=$((jobs > 5 ? jobs - 4 : 1))
else
  side=$jobs
fi
printf '%s\n' $loops $units $pys | run_list "$side"
wait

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
