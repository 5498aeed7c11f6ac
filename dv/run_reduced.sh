#!/usr/bin/env bash
# lint, elaboration and the smoke test of the reduced build that the layout of jv_sched and jv_rename uses
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

defines=(JV_CTX_N=2 JV_PREG_N=96)
out=build/reduced
mkdir -p "$out"
passed=0
failed=0

check() {
  local name=$1
  shift
  if "$@" > "$out/$name.log" 2>&1; then
    echo "PASS  $name"
    passed=$((passed + 1))
  else
    echo "FAIL  $name: see $out/$name.log"
    tail -n 20 "$out/$name.log"
    failed=$((failed + 1))
  fi
}

# the smoke test must have run and passed, not merely left an empty list
smoke() {
  TB_DEFINES="${defines[*]}" TB_BUILD=build/tb_reduced TB_LIST=dv/tb/tests_reduced.txt \
    bash dv/tb/run_tests.sh && grep -q '^PASS  smoke/1$' "$out/smoke.log"
}

echo "reduced build: ${defines[*]}"

check lint_verilator verilator --lint-only -Wall -Irtl "${defines[@]/#/+define+}" rtl/jv_lint.vlt \
  -f rtl/jv.f dv/models/fakeregfile_64x64.v --top-module jv_top
check lint_slang slang -q -Irtl "${defines[@]/#/-D}" -f rtl/jv.f dv/models/fakeregfile_64x64.v --top jv_top
check elab env DEFINES="${defines[*]}" yosys -q -c syn/elab.tcl
check smoke smoke

echo "reduced: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
