#!/usr/bin/env bash
# cluster testbench of jv_cluster; run from the repository root
# CLUSTER_FILES names a file list to build in place of the RTL, for compile checks of the testbench
set -u
source dv/results.sh
out=build/cluster
list=${TB_LIST:-dv/cluster/tests.txt}
known=dv/cluster/known_failures.txt
jobs=${JOBS:-2}
tests=$(grep -v '^\s*#' "$list" | awk 'NF >= 2 { print $1, $2 }')
count=$(echo "$tests" | grep -c .)

if [ -n "${CLUSTER_FILES:-}" ]; then
  rtl=(-f "$CLUSTER_FILES")
else
  for file in rtl/jv_cluster.v rtl/jv_lsu.v; do
    if [ ! -f "$file" ]; then
      echo "FAIL build: jv_cluster not built ($file is missing)"
      echo "0 passed, $count failed"
      exit 1
    fi
  done
  rtl=(-f rtl/jv_cluster.f)
  grep -q 'jv_lsu.v' rtl/jv_cluster.f rtl/jv_lsu.f 2> /dev/null || rtl+=(rtl/jv_lsu.v)
fi

# the vector unit's checkers that report to its own testbench are left out
checkers=()
for file in dv/checkers/*.sv; do
  grep -q 'import "DPI-C"' "$file" || checkers+=("$file")
done
model=(dv/model/jv_model.cpp dv/model/jv_fp.cpp dv/model/jv_lsu_model.cpp dv/models/lsu_env.cpp dv/tb/tb_core.cpp)
mkdir -p "$out/logs"
rm -f "$out"/logs/*.log "$out"/logs/*.rc "$out"/logs/*.verdict

if ! verilator --cc --exe --build -j "$jobs" -O2 --assert --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style -Irtl --top-module jv_cluster --prefix Vjv_cluster -Mdir "$out/obj" -o tb_cluster \
    "${rtl[@]}" dv/models/fakeregfile_64x64.v "${checkers[@]}" dv/cluster/jv_cluster_mon.sv \
    dv/cluster/cluster_bench.cpp dv/cluster/cluster_dut.cpp dv/cluster/cluster_tests.cpp "${model[@]}" \
    -CFLAGS "-std=c++17 -O1 -I$PWD/dv/model -I$PWD/dv/models -I$PWD/dv/tb -I$PWD/dv/cluster -I$PWD/sw" \
    > "$out/build.log" 2>&1; then
  grep -E '%Error|error:' "$out/build.log" | head -n 20
  echo "FAIL build: see $out/build.log"
  echo "0 passed, $count failed"
  exit 1
fi

run_one() {
  timeout 1800 "$1/obj/tb_cluster" +test="$2" +seed="$3" +verilator+rand+reset+2 +verilator+seed+"$3" \
    > "$1/logs/$2.$3.log" 2>&1
  echo $? > "$1/logs/$2.$3.rc"
}
export -f run_one
echo "$tests" | xargs -P "$jobs" -n 2 bash -c 'run_one "$0" "$1" "$2"' "$out"

summarize "$out/logs" "$known" <<< "$tests"
