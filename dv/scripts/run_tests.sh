#!/usr/bin/env bash
# Run every test in parallel and print one summary line.
# Tests named in dv/known_failures.txt are reported but do not fail the run.
set -u
build=$1
jobs=$2
mkdir -p "$build/jobs"

# Expected CPU seconds of a job, longest first. A previous run's times.txt in
# the build folder overrides the weights of the lists.
declare -A weight
declare -A needs
declare -A cores
order=()

add_job() {
  if [ "$suite" = ci ] && grep -qx "$1" <<<"$full_only"; then
    echo "test: $1 is left to make test-full (dv/full_only.list)"
    return
  fi
  weight[$1]=$2
  needs[$1]=${3:-}
  cores[$1]=${4:-1}
  order+=("$1")
}

# Pick the top-level runs of the suite. The full suite runs every test in each
# build it names. The CI suite runs a test named for both builds in the small
# build, and in the large build only when dv/top/ci_large.list names it.
suite=${SUITE:-ci}
ci_large=$(awk '!/^#/ && NF {print $1}' dv/top/ci_large.list 2>/dev/null)
full_only=$(awk '!/^#/ && NF {print $1}' dv/full_only.list 2>/dev/null)
left=0

# Give each top build half the cores, so both finish before their tests start
build_cores=$((jobs > 1 ? jobs / 2 : 1))
if [ -f dv/top/tests.list ]; then
  add_job top_build_large 100000 "" "$build_cores"
  add_job top_build_small 99000 "" "$build_cores"
  while read -r w name cfg both; do
    if [ "$suite" = ci ] && [ "$cfg" = large ] && [ "$both" = 1 ] && ! grep -qx "$name" <<<"$ci_large"; then
      left=$((left + 1))
      continue
    fi
    add_job "top_${cfg}_$name" "$w" "top_build_$cfg"
  done < <(awk '!/^#/ && NF {
      for (i = 0; i < 2; i++) {
        c = i ? "small" : "large"
        if ($3 == "" || $3 == c || $3 == "both") print ($4 == "" ? 10 : $4), $1, c, ($3 == "" || $3 == "both")
      }
    }' dv/top/tests.list)
fi

# Loopback tests share one build
if [ -f dv/loop/tests.list ]; then
  add_job loop_build 98000 "" "$build_cores"
  while read -r w name; do
    add_job "loop_$name" "$w" loop_build
  done < <(awk '!/^#/ && NF {print ($4 == "" ? 60 : $4), $1}' dv/loop/tests.list)
fi

for f in dv/unit/*/tb.f; do
  [ -f "$f" ] || continue
  name=$(basename "$(dirname "$f")")
  add_job "$name" "$(awk -v n="$name" '$1 == n {print $2}' dv/unit/cpu.list 2>/dev/null | grep . || echo 30)"
done
for f in dv/model/test_*.py; do
  [ -f "$f" ] || continue
  name=${f#dv/model/test_}
  add_job "py_${name%.py}" 5
done

if [ -f "$build/times.txt" ]; then
  while read -r name seconds _; do
    [ -n "${weight[$name]+x}" ] && [ "${cores[$name]}" = 1 ] && weight[$name]=$seconds
  done <"$build/times.txt"
fi

# Longest first; a job waits for its build, and a waiting job never holds a core
mapfile -t queue < <(for n in "${order[@]}"; do echo "${weight[$n]} $n"; done | sort -k1,1nr -s |
  awk '{print $2}')

results=$build/results.txt
times=$build/times.txt.new
: >"$results"
: >"$times"
declare -A done_job
declare -A pid_job
declare -A start_of
used=0

start_job() {
  local name=$1
  start_of[$name]=$(date +%s)
  # Time the job's CPU, user and system, so the weights do not depend on load
  (
    TIMEFORMAT='%U %S'
    time BUILD_JOBS=${cores[$name]} dv/scripts/run_one.sh "$build" "$name" >"$build/jobs/$name.out" 2>&1
  ) 2>"$build/jobs/$name.cpu" &
  pid_job[$!]=$name
  used=$((used + cores[$name]))
}

finish_job() {
  local name=$1
  used=$((used - cores[$name]))
  done_job[$name]=1
  cat "$build/jobs/$name.out" | tee -a "$results"
  local cpu
  cpu=$(awk 'NF == 2 {printf "%d", $1 + $2 + 0.5}' "$build/jobs/$name.cpu")
  echo "$name ${cpu:-0} $(($(date +%s) - start_of[$name]))" >>"$times"
}

suite_start=$(date +%s)
echo "test: ${#queue[@]} jobs on $jobs cores, $suite suite"
[ "$left" -gt 0 ] && echo "test: $left large-build runs of tests that also run in the small build are left to make test-full"
while :; do
  waiting=()
  for name in "${queue[@]}"; do
    dep=${needs[$name]}
    if [ -n "$dep" ] && [ -n "${weight[$dep]+x}" ] && [ -z "${done_job[$dep]+x}" ]; then
      waiting+=("$name")
    elif [ $((used + cores[$name])) -le "$jobs" ] || [ "$used" -eq 0 ]; then
      start_job "$name"
    else
      waiting+=("$name")
    fi
  done
  queue=("${waiting[@]}")
  [ "${#pid_job[@]}" -eq 0 ] && break
  wait -n -p finished
  if [ -n "${finished:-}" ] && [ -n "${pid_job[$finished]+x}" ]; then
    finish_job "${pid_job[$finished]}"
    unset "pid_job[$finished]"
  fi
done
mv "$times" "$build/times.txt"
echo "test: $(awk '{cpu += $2} END {print cpu + 0}' "$build/times.txt") CPU-seconds in all jobs, $(($(date +%s) - suite_start)) s of wall time"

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
