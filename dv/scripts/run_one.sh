#!/usr/bin/env bash
# Build and run one test: a unit bench (dv/unit/NAME), a model test (py_NAME)
# or a top-level test (top_BUILD_NAME). Prints one PASS or FAIL line.
set -u
build=$1
name=$2
out=$build/$name
mkdir -p "$out"

finish() {
  echo "$1 $name${2:+ ($2)}"
  [ "$1" = PASS ]
}

# Compile jobs of one build, set by the scheduler. Every generated file is its own
# translation unit, so a top build spreads over as many jobs as it is given.
build_jobs=${BUILD_JOBS:-2}
vflags=(--binary --timing --assert -j "$build_jobs" --output-groups 0 -Wno-fatal
  --x-initial unique --x-assign unique)

# Compile unit benches at -O0. A unit bench runs for seconds, so gcc time
# outweighs simulation speed, and the mutant builds hit the same cache entries.
# The slow half also gets -g0, which is gcc's default, so that its precompiled
# header has a cache key of its own. With equal options the two headers share one
# key, a cached build restores the slow header for both, and every fast file misses.
# A bench that simulates for minutes names its own level in a one-line opt file,
# and UNIT_OPT set in the environment overrides both.
unit_opt=-O0
if [ -f "dv/unit/$name/opt" ]; then
  unit_opt=$(head -n 1 "dv/unit/$name/opt")
fi
unit_opt=${UNIT_OPT:-$unit_opt}
unit_make="OPT_FAST=$unit_opt OPT_SLOW='-O0 -g0' OPT_GLOBAL=$unit_opt"

# Build unit benches without the DFG pass. It numbers its temporaries across the
# whole model, so a one-line mutant renames members of the root class and every
# file misses the cache. Without it a mutant recompiles only the files it changes.
unit_vflags=(-fno-dfg)

# Share compiled objects between builds when ccache is installed. The Verilator
# runtime is the same in every build, and a mutant changes one unit's files only.
if [ -z "${OBJCACHE+x}" ] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$(realpath "$build")/ccache}
  # Hash paths relative to the tree, so a copy of it hits the same entries
  export CCACHE_BASEDIR=$PWD
  export CCACHE_NOHASHDIR=1
fi

# Instrument for line, branch and cover-point data when COVERAGE=1
coverage=()
if [ "${COVERAGE:-0}" = 1 ]; then
  coverage=(--coverage-line --coverage-user dv/coverage/coverage.vlt)
fi
rm -f "$out/coverage.dat"

# Run a Python model test
if [[ $name == py_* ]]; then
  if python3 "dv/model/test_${name#py_}.py" >"$out/run.log" 2>&1 && grep -q '^PASS' "$out/run.log"; then
    finish PASS
  else
    finish FAIL "see $out/run.log"
  fi
  exit
fi

# Two-block loopback tests build and run from their own script
if [[ $name == loop_* ]]; then
  dv/loop/run_loop.sh "$build" "$name"
  exit
fi

# Build the top level of one configuration
if [[ $name == top_build_* ]]; then
  cfg=${name#top_build_}
  small=0
  [ "$cfg" = small ] && small=1
  if verilator "${vflags[@]}" "${coverage[@]}" \
      -f dv/top/tb.f --top-module tb_top -GSMALL_BUILD=$small -Mdir "$out/obj" -o sim \
      -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
      >"$out/build.log" 2>&1; then
    finish PASS
  else
    finish FAIL "see $out/build.log"
  fi
  exit
fi

# Run a top-level test on a shared build of its configuration
if [[ $name == top_* ]]; then
  rest=${name#top_}
  cfg=${rest%%_*}
  test=${rest#*_}
  seed=$(awk -v t="$test" '$1 == t {print $2}' dv/top/tests.list)
  bin=$build/top_build_$cfg/obj/sim
  if [ ! -x "$bin" ]; then
    finish FAIL "no top build for $cfg"
    exit
  fi

  # Start from an empty folder, because tests append to their output files
  rm -rf "$out"
  mkdir -p "$out"
  start=$(date +%s.%N)
  "$bin" +verilator+rand+reset+2 +verilator+seed+"${seed:-1}" +test="$test" +out="$out" \
    +verilator+coverage+file+"$out/coverage.dat" \
    >"$out/run.log" 2>&1
  rc=$?
  # Report simulation speed from the last cycle stamp and the CPU time of the log
  speed=$(awk -v start="$start" -v stop="$(date +%s.%N)" '
    match($0, /^\[[0-9]+\] [^%]/) { last = substr($0, 2, RLENGTH - 4) }
    /^- Verilator: cpu / { cpu = $4 }
    END { t = stop - start; if (cpu == "") cpu = t; rate = (cpu > 0) ? last / cpu : 0
          printf "%d cycles in %.1f s, %.1f s CPU, %d cycles/s", last, t, cpu, rate }
  ' "$out/run.log")
  echo "run: $speed" >>"$out/run.log"
  # The checker runs after a failed simulation too, for its figures
  if [ -f "dv/top/check_$test.py" ]; then
    python3 "dv/top/check_$test.py" "$out" >>"$out/run.log" 2>&1 || rc=1
  fi
  if [ $rc -eq 0 ] && grep -q '^PASS' "$out/run.log"; then
    finish PASS "$speed"
  else
    finish FAIL "see $out/run.log, $speed"
  fi
  exit
fi

# Build and run a unit bench
dir=dv/unit/$name
if [ ! -f "$dir/tb.f" ]; then
  finish FAIL "no $dir/tb.f"
  exit
fi
if [ -f "$dir/gen.py" ] && ! python3 "$dir/gen.py" "$out" >"$out/gen.log" 2>&1; then
  finish FAIL "vector generator, see $out/gen.log"
  exit
fi
if ! verilator "${vflags[@]}" "${unit_vflags[@]}" "${coverage[@]}" \
    -f "$dir/tb.f" --top-module "tb_$name" -Mdir "$out/obj" -o sim -MAKEFLAGS "$unit_make" >"$out/build.log" 2>&1; then
  finish FAIL "build, see $out/build.log"
  exit
fi
# Stop a bench at its first error when STOP_ON_ERROR=1, as the mutant runs ask
stop=()
[ "${STOP_ON_ERROR:-0}" = 1 ] && stop=(+stop_on_error)
"$out/obj/sim" +verilator+rand+reset+2 +verilator+seed+1 +out="$out" "${stop[@]}" \
  +verilator+coverage+file+"$out/coverage.dat" >"$out/run.log" 2>&1
rc=$?
if [ -f "$dir/check.py" ] && [ $rc -eq 0 ]; then
  python3 "$dir/check.py" "$out" >>"$out/run.log" 2>&1 || rc=1
fi
if [ $rc -eq 0 ] && grep -q '^PASS' "$out/run.log"; then finish PASS; else finish FAIL "see $out/run.log"; fi
