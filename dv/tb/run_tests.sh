#!/usr/bin/env bash
# builds the top-level testbench once and runs every test of tests.txt in parallel
set -u
cd "$(dirname "$0")/../.."
source dv/results.sh

build=${TB_BUILD:-build/tb}
list=${TB_LIST:-dv/tb/tests.txt}
known=dv/tb/known_failures.txt
jobs=${JOBS:-$(nproc)}

# TB_DEFINES holds NAME=VALUE overrides of the primary counts, given to the RTL and the testbench alike
rtl_defines=()
c_defines=""
for define in ${TB_DEFINES:-}; do
  rtl_defines+=("+define+$define")
  c_defines+=" -D$define"
done
mkdir -p "$build/logs"
rm -f "$build"/logs/*.log "$build"/logs/*.rc "$build"/logs/*.verdict "$build"/logs/stop

rtl=(rtl/jv_*.v)
[ -f rtl/jv.f ] && rtl=(-f rtl/jv.f)
sim=(-Irtl dv/models/fakeregfile_64x64.v)
[ -f dv/sim.f ] && sim=(-f dv/sim.f)
model=()
for f in dv/model/*.cpp; do
  case "$f" in *_test.cpp) ;; *) model+=("$f") ;; esac
done

tests=$(grep -v '^\s*#' "$list" | awk 'NF >= 2 { print $1, $2 }')
count=$(echo "$tests" | grep -c .)

if [ -z "${TB_PREBUILT:-}" ] && ! verilator --cc --exe --build -j "$jobs" --assert --x-assign unique --x-initial unique --coverage-user \
    -Wno-fatal -Wno-lint -Wno-style --top-module jv_top --prefix Vjv_top -Mdir "$build/obj" -o Vjv_tb \
    "${rtl_defines[@]}" "${sim[@]}" "${rtl[@]}" dv/checkers/*.sv dv/tb/*.cpp "${model[@]}" \
    -CFLAGS "-std=c++17 -O1 -I$PWD/dv/model -I$PWD/dv/tb -I$PWD/sw$c_defines" > "$build/logs/build.log" 2>&1; then
  grep -E '%Error|error:' "$build/logs/build.log" | head -n 20
  echo "FAIL build: see $build/logs/build.log"
  echo "0 passed, $count failed"
  exit 1
fi

# TB_PLACEMENT_RULE (bank or allowance) overrides the placement rule that the testbench holds rename to
# TB_STOP_AT_FAIL skips the tests not yet started once one fails other than as its known
# failure, for runs that need only the first failure (the mutants)
run_one() {
  if [ -n "${TB_STOP_AT_FAIL:-}" ] && [ -e "$1/logs/stop" ]; then
    echo "skipped after a failure" > "$1/logs/$2.$3.log"
    echo 125 > "$1/logs/$2.$3.rc"
    return
  fi
  timeout 900 "$1/obj/Vjv_tb" +test="$2" +seed="$3" +verilator+rand+reset+2 +verilator+seed+"$3" \
    ${TB_PLACEMENT_RULE:+"+placement_rule=$TB_PLACEMENT_RULE"} > "$1/logs/$2.$3.log" 2>&1
  local rc=$?
  echo $rc > "$1/logs/$2.$3.rc"
  if [ -n "${TB_STOP_AT_FAIL:-}" ]; then
    verdict "$1/logs" "$known" "$2" "$3"
    grep -q -E '^(PASS|XFAIL) ' "$1/logs/$2.$3.verdict" || touch "$1/logs/stop"
  fi
}
export -f run_one verdict
export known TB_PLACEMENT_RULE
echo "$tests" | xargs -P "$jobs" -n 2 bash -c 'run_one "$0" "$1" "$2"' "$build"

summarize "$build/logs" "$known" <<< "$tests"
