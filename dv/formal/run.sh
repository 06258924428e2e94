#!/usr/bin/env bash
# SymbiYosys proofs
set -u
build=$1
jobs=${2:-2}
mkdir -p "$build"

# Limits of one proof. The CPU limit applies to each solver process, so a proof
# fails on its own work and not on the load of the machine. The wall-clock limit
# only catches a process that hangs without using CPU.
cpu_limit=${FORMAL_CPU_LIMIT:-1800}
wall_limit=${FORMAL_WALL_LIMIT:-3600}

# Proofs, longest first: name, sby file, task
proofs="
reorder_step rx_reorder_step step
reorder_release rx_reorder release
response_bound resp bound
reorder_store rx_reorder store
medium_chan_access chan_access medium
deagg_delimiter rx_deagg delimiter
deagg_units rx_deagg units
medium_cts resp cts
"

# Check the tools first
for tool in sby yosys yosys-abc yices-smt2 bitwuzla; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "formal: FAIL missing tool $tool"
    exit 1
  fi
done

# Run one proof and print its line
run_proof() {
  local name=$1 file=$2 task=$3
  local dir=$build/$name
  local cfg=dv/formal/$file.sby
  local engine depth status mode method
  rm -rf "$dir"
  if [ ! -f "$cfg" ]; then
    echo "formal: $name - - MISSING $cfg"
    return
  fi
  (ulimit -t "$cpu_limit" && timeout "$wall_limit" sby -f -d "$dir" "$cfg" "$task") >"$dir.log" 2>&1
  engine=$(awk -v t="$task" '
    /^\[/ { section = $0; next }
    section == "[engines]" && NF { sub("^" t ": *", ""); if ($0 !~ /^[a-z]+:/) { print; exit } }
  ' "$cfg")
  depth=$(awk -v t="$task" '
    /^\[/ { section = $0; next }
    section == "[options]" && ($1 == "depth" || $1 == t ":" && $2 == "depth") { print $NF }
  ' "$cfg" | tail -1)
  mode=$(awk '$1 == "mode" { print $2; exit }' "$cfg")
  case "$engine" in
    abc\ pdr*) method="pdr, unbounded" ;;
    *) [ "$mode" = bmc ] && method="bounded, depth ${depth:-20}" ||
      method="k-induction, depth ${depth:-20}" ;;
  esac
  status=$(sed -n 's/.*DONE (\([A-Z]*\),.*/\1/p' "$dir.log" | tail -1)
  echo "formal: $name (${engine}; ${method}) ${status:-ERROR}"
}

export -f run_proof
export build cpu_limit wall_limit

results=$build/results.txt
echo "$proofs" | grep -v '^$' | xargs -P "$jobs" -L 1 bash -c 'run_proof "$0" "$1" "$2"' |
  tee "$results"

# Count the outcome. A proof listed as formal_<name> in dv/known_failures.txt
# is reported but does not fail the run.
known=$(grep -v '^#' dv/known_failures.txt 2>/dev/null | grep '^formal_' | sed 's/^formal_//')
passed=0
failed=0
expected=0
while read -r name status; do
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
  elif printf '%s\n' $known | grep -qx "$name"; then
    expected=$((expected + 1))
  else
    failed=$((failed + 1))
  fi
done < <(awk '{ print $2, $NF }' "$results")
total=$(echo "$proofs" | grep -c .)
if [ $((passed + failed + expected)) -ne "$total" ]; then
  failed=$((failed + total - passed - failed - expected))
fi
echo "formal: $passed passed, $failed failed, $expected known failures"
[ "$failed" -eq 0 ]
