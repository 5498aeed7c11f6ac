#!/usr/bin/env bash
# unit testbench of jv_lsu; run from the repository root
set -u
source dv/results.sh
out=build/lsu
list=${TB_LIST:-dv/unit/lsu/tests.txt}
known=dv/unit/lsu/known_failures.txt
jobs=${JOBS:-2}
tests=$(grep -v '^\s*#' "$list" | awk 'NF >= 2 { print $1, $2 }')
count=$(echo "$tests" | grep -c .)

if [ ! -f rtl/jv_lsu.v ]; then
  echo "FAIL build: jv_lsu not built (rtl/jv_lsu.v is missing)"
  echo "0 passed, $count failed"
  exit 1
fi

rtl=(rtl/jv_lsu*.v rtl/jv_ram_1r1w.v)
# jv_lsu.f leaves out the files that the vector unit's list has
[ -f rtl/jv_lsu.f ] && rtl=(-f rtl/jv_lsu.f rtl/jv_ram_1r1w.v)
model=()
for f in dv/model/jv_lsu_model.cpp dv/models/lsu_env.cpp; do model+=("$f"); done
mkdir -p "$out/logs"
rm -f "$out"/logs/*.log "$out"/logs/*.rc "$out"/logs/*.verdict

if ! verilator --cc --exe --build -j "$jobs" -O2 --assert --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style -Irtl --top-module jv_lsu --prefix Vjv_lsu -Mdir "$out/obj" -o tb_lsu \
    "${rtl[@]}" dv/models/fakeregfile_64x64.v dv/checkers/jv_lsu*.sv \
    dv/unit/lsu/lsu_bench.cpp dv/unit/lsu/lsu_dut.cpp dv/unit/lsu/lsu_tests.cpp "${model[@]}" \
    -CFLAGS "-std=c++17 -O1 -I$PWD/dv/model -I$PWD/dv/models -I$PWD/dv/unit/lsu -I$PWD/sw" > "$out/build.log" 2>&1; then
  grep -E '%Error|error:' "$out/build.log" | head -n 20
  echo "FAIL build: see $out/build.log"
  echo "0 passed, $count failed"
  exit 1
fi

run_one() {
  timeout 900 "$1/obj/tb_lsu" +test="$2" +seed="$3" +verilator+rand+reset+2 +verilator+seed+"$3" \
    > "$1/logs/$2.$3.log" 2>&1
  echo $? > "$1/logs/$2.$3.rc"
}
export -f run_one
echo "$tests" | xargs -P "$jobs" -n 2 bash -c 'run_one "$0" "$1" "$2"' "$out"

summarize "$out/logs" "$known" <<< "$tests"
