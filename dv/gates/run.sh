#!/usr/bin/env bash
# Gate-level test of the small build
set -euo pipefail
out=$(mkdir -p "$1" && cd "$1" && pwd)
repo=$(pwd)
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
netlist=$out/synth/results/asap7/clm_lmac_small/base/1_2_yosys.v

# Check the macro models behind the RAM wrappers
echo "gates: macro models against the RAM wrappers"
verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -DSYNTHESIS \
  "$repo/rtl/lib/clm_ram_sp.sv" "$repo/rtl/lib/clm_ram_1r1w.sv" \
  "$repo/dv/gates/clm_gates_macros.sv" "$repo/dv/gates/clm_gates_macros_tb.sv" \
  --top-module clm_gates_macros_tb -Mdir "$out/macros" -j 1 >"$out/macros.log" 2>&1 || {
  tail -20 "$out/macros.log"
  echo "gates: FAIL, macro check did not build, see $out/macros.log"
  exit 1
}
"$out/macros/Vclm_gates_macros_tb" | tee "$out/macros_sim.log"
grep -qx "macros: PASS" "$out/macros_sim.log" || { echo "gates: FAIL, macro models"; exit 1; }

# Synthesize the small build, netlist only
SYNTH_TIMING=0 "$repo/syn/synth.sh" "$out/synth" small
[ -s "$netlist" ] || { echo "gates: FAIL, no netlist at $netlist"; exit 1; }

# Compile the netlist with the cell and macro models, unless done since they changed
vvp_file=$out/clm_gates.vvp
fresh=1
for source in "$netlist" "$repo"/dv/gates/clm_gates_macros.sv "$repo"/dv/gates/clm_gates_tb.sv; do
  [ "$vvp_file" -nt "$source" ] || fresh=0
done
if [ "$fresh" = 1 ]; then
  echo "gates: $vvp_file is up to date"
else
  echo "gates: compiling $netlist"
  iverilog -g2012 -o "$vvp_file" -s clm_gates_tb \
    "$cells"/*RVT*.v "$cells/empty.v" "$repo/dv/gates/clm_gates_macros.sv" \
    "$netlist" "$repo/dv/gates/clm_gates_tb.sv" >"$out/compile.log" 2>&1 || {
    tail -20 "$out/compile.log"
    echo "gates: FAIL, netlist did not compile, see $out/compile.log"
    exit 1
  }
fi

# Run, with a time limit, and keep the verdicts. GATES_PLUSARGS reaches the testbench,
# for example +dump=FILE +dump_from=CYCLE +dump_cycles=COUNT for a waveform window.
echo "gates: simulating"
rc=0
timeout "${GATES_TIMEOUT:-3600}" stdbuf -oL vvp -n "$vvp_file" ${GATES_PLUSARGS:-} 2>&1 | tee "$out/sim.log" || rc=$?
if [ "$rc" -ne 0 ]; then
  echo "gates: FAIL, simulation stopped with status $rc"
  exit 1
fi
grep -qx "gates: 2 passed, 0 failed" "$out/sim.log" || { echo "gates: FAIL"; exit 1; }
echo "gates: PASS"
