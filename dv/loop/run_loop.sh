#!/usr/bin/env bash
# Build the loopback testbench once and run one loopback test (loop_MODE).
# loop_build only builds it.
set -u
build=$1
name=$2
mode=${name#loop_}
out=$build/$name
dir=$build/loop_build
mkdir -p "$out" "$dir"

finish() {
  echo "$1 $name${2:+ ($2)}"
  [ "$1" = PASS ]
}

# Share compiled objects with the other builds when ccache is installed
if [ -z "${OBJCACHE+x}" ] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$(realpath "$build")/ccache}
fi

# Build under a lock so that loop tests started together share one build,
# and again whenever an HDL source or file list is newer than the binary.
# The build stays plain because coverage leaves out the loopback tests.
(
  flock 9
  if [ ! -x "$dir/obj/sim" ] || [ -n "$(find rtl dv/chk dv/coverage dv/loop dv/top/tb_air_pkg.sv dv/top/tb.f \
      \( -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.vlt' \) -newer "$dir/obj/sim" -print -quit)" ]; then
    echo "loop: building the two-block testbench" >"$dir/build.log"
    verilator --binary --timing --assert -j "${BUILD_JOBS:-2}" --output-groups 0 -Wno-fatal \
      --x-initial unique --x-assign unique \
      -F rtl/clm_lmac.f $(grep '^dv/chk/' dv/top/tb.f) -f dv/loop/tb_loop.f \
      --top-module tb_loop_top -Mdir "$dir/obj" -o sim \
      -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" >>"$dir/build.log" 2>&1
  fi
) 9>"$dir/lock" || {
  finish FAIL "build, see $dir/build.log"
  exit
}
if [ "$mode" = build ]; then
  finish PASS
  exit
fi

# Take the seed and the MSDUs each way from the list; LOOP_MSDUS overrides the count
seed=$(awk -v m="$mode" '!/^#/ && $1 == m {print $2}' dv/loop/tests.list)
msdus=$(awk -v m="$mode" '!/^#/ && $1 == m {print $3}' dv/loop/tests.list)
msdus=${LOOP_MSDUS:-$msdus}
start=$(date +%s)
stdbuf -oL "$dir/obj/sim" +verilator+rand+reset+2 +verilator+seed+"${seed:-1}" +mode="$mode" +out="$out" \
  ${msdus:++msdus=$msdus} >"$out/run.log" 2>&1
rc=$?
if [ $rc -eq 0 ]; then
  python3 dv/loop/check_loop_soak.py "$out" >>"$out/run.log" 2>&1 || rc=1
fi
echo "loop: $name ran $(($(date +%s) - start)) s" >>"$out/run.log"
if [ $rc -eq 0 ] && grep -qx "PASS $name" "$out/run.log"; then finish PASS; else finish FAIL "see $out/run.log"; fi
