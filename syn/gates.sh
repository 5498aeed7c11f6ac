#!/usr/bin/env bash
# the synthesized jv_top netlist in simulation: started from x in icarus it leaves
# reset with every output known and STATUS and ERROR at their reset values, and it
# passes the top-level smoke and trap_rollback tests in verilator with the
# testbench's port-level checks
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

# the reset testbench must drive every input of jv_top, because icarus leaves an
# unconnected port floating and says nothing
rtl=($(grep -v '^+' rtl/jv.f))
if verilator --lint-only -Wno-lint -Wno-style -Wwarn-PINMISSING -Irtl syn/jv_top_reset_tb.v \
    "${rtl[@]}" dv/models/fakeregfile_64x64.v --top-module jv_top_reset_tb > "$out/reset_ports.log" 2>&1; then
  echo "PASS reset testbench connects every port"
else
  grep -m 5 PINMISSING "$out/reset_ports.log"
  echo "FAIL reset testbench ports, see $out/reset_ports.log"
  status=1
fi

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

# top-level tests in verilator, smoke and an overflow trap with its rollback; the
# bound checkers probe internal signals that the flattened netlist lacks, so the
# testbench runs on its port-level checks alone.
# the cells are replaced by their liberty functions first, because verilator
# runs out of memory on 300,000 instances of the udp-based cell models
tests=(smoke trap_rollback)
start=$SECONDS
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=""
for lib in "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_*.lib.gz "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_*.lib; do
  libs+="read_liberty -ignore_miss_func $lib; "
done
TMPDIR=/tmp yosys -q -l "$out/flatten.log" -p "$libs read_liberty -lib $lib_dir/fakeregfile_64x64.lib; \
  read_verilog $netlist; hierarchy -check -top jv_top; flatten; opt_clean; \
  write_verilog -noattr $out/jv_top_gates.v" > /dev/null 2>&1 ||
  { tail -n 5 "$out/flatten.log"; echo "FAIL flattening $netlist"; exit 1; }
model=()
for f in dv/model/*.cpp; do
  case "$f" in *_test.cpp) ;; *) model+=("$f") ;; esac
done
# verilator holds several GB, so it exits before the c++ compile starts
rm -rf "$out/obj"
if verilator --cc --exe --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style --top-module jv_top --prefix Vjv_top -Mdir "$out/obj" -o Vjv_tb \
    "$out/jv_top_gates.v" dv/models/fakeregfile_64x64.v dv/tb/*.cpp "${model[@]}" \
    -CFLAGS "-std=c++17 -O1 -I$PWD/dv/model -I$PWD/dv/tb -I$PWD/sw" > "$out/build.log" 2>&1 &&
    make -C "$out/obj" -f Vjv_top.mk -j "$jobs" >> "$out/build.log" 2>&1; then
  echo "netlist testbench built in $((SECONDS - start)) s"
  for test in "${tests[@]}"; do
    start=$SECONDS
    "$out/obj/Vjv_tb" +test="$test" +seed=1 +jv_ports_only +verilator+rand+reset+2 +verilator+seed+1 \
      > "$out/$test.log" 2>&1
    if grep -q "^RESULT $test 1 PASS" "$out/$test.log"; then
      echo "PASS $test on the netlist ($((SECONDS - start)) s)"
    else
      grep -m 5 -E '^ERROR|%Error|RESULT' "$out/$test.log"
      echo "FAIL $test on the netlist, see $out/$test.log"
      status=1
    fi
  done
else
  grep -m 10 -E '%Error|error:' "$out/build.log"
  echo "FAIL netlist testbench build, see $out/build.log"
  status=1
fi
exit $status
