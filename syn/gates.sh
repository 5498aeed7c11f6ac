#!/usr/bin/env bash
# the synthesized jv_top netlist in simulation: it leaves reset with known control
# outputs when started from x in icarus, and passes the top-level smoke test in
# verilator with the testbench's port-level checks
# usage: syn/gates.sh   environment: NETLIST (default build/synth/jv_top/jv_top.v), JOBS
set -uo pipefail
cd "$(dirname "$0")/.."

netlist=${NETLIST:-build/synth/jv_top/jv_top.v}
out=build/gates
jobs=${JOBS:-2}
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
cells_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
cells=("$cells_dir"/*RVT*.v "$cells_dir/empty.v")
[ -s "$netlist" ] || { echo "FAIL missing netlist $netlist (make synth writes it)"; exit 1; }
for tool in iverilog vvp verilator; do
  command -v "$tool" > /dev/null || { echo "FAIL missing $tool"; exit 1; }
done
mkdir -p "$out"
status=0

# reset from x in icarus
start=$SECONDS
if iverilog -g2005 -Irtl -o "$out/reset_sim" -s jv_top_reset_tb syn/jv_top_reset_tb.v "$netlist" \
    dv/models/fakeregfile_64x64.v "${cells[@]}" > "$out/reset_sim.log" 2>&1; then
  vvp -n "$out/reset_sim" >> "$out/reset_sim.log" 2>&1
fi
if grep -q '^PASS' "$out/reset_sim.log" && ! grep -q '^FAIL' "$out/reset_sim.log"; then
  echo "PASS reset from x ($((SECONDS - start)) s)"
else
  tail -n 20 "$out/reset_sim.log"
  echo "FAIL reset from x, see $out/reset_sim.log"
  status=1
fi

# smoke test in verilator; the bound checkers probe internal signals that the
# flattened netlist lacks, so the testbench runs on its port-level checks alone
start=$SECONDS
model=()
for f in dv/model/*.cpp; do
  case "$f" in *_test.cpp) ;; *) model+=("$f") ;; esac
done
if verilator --cc --exe --build -j "$jobs" --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style --top-module jv_top --prefix Vjv_top -Mdir "$out/obj" -o Vjv_tb \
    "$netlist" dv/models/fakeregfile_64x64.v "${cells[@]}" dv/tb/*.cpp "${model[@]}" \
    -CFLAGS "-std=c++17 -O1 -I$PWD/dv/model -I$PWD/dv/tb -I$PWD/sw" > "$out/build.log" 2>&1; then
  build_time=$((SECONDS - start))
  start=$SECONDS
  "$out/obj/Vjv_tb" +test=smoke +seed=1 +jv_ports_only +verilator+rand+reset+2 +verilator+seed+1 \
    > "$out/smoke.log" 2>&1
  if grep -q '^RESULT smoke 1 PASS' "$out/smoke.log"; then
    echo "PASS smoke on the netlist (build $build_time s, run $((SECONDS - start)) s)"
  else
    grep -m 5 -E '^ERROR|%Error|RESULT' "$out/smoke.log"
    echo "FAIL smoke on the netlist, see $out/smoke.log"
    status=1
  fi
else
  grep -m 10 -E '%Error|error:' "$out/build.log"
  echo "FAIL smoke build, see $out/build.log"
  status=1
fi
exit $status
