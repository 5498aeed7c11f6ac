#!/usr/bin/env bash
# lint and elaboration of the reduced builds, and the smoke test of the one the testbench can drive
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

# the testbench is written for sixteen lanes, so only the layout build narrows them
reduced=(JV_CTX_N=2 JV_PREG_N=96)
layout=(JV_CTX_N=2 JV_PREG_N=96 JV_LANE_N=4)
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

lint() {
  verilator --lint-only -Wall -Irtl "${@/#/+define+}" rtl/jv_lint.vlt -f rtl/jv.f \
    dv/models/fakeregfile_64x64.v --top-module jv_top &&
    slang -q -Irtl "${@/#/-D}" -f rtl/jv.f dv/models/fakeregfile_64x64.v --top jv_top
}

elab() {
  DEFINES="$*" yosys -q -c syn/elab.tcl
}

# the smoke test must have run and passed, not merely left an empty list
smoke() {
  TB_DEFINES="$*" TB_BUILD=build/tb_reduced TB_LIST=dv/tb/tests_reduced.txt \
    bash dv/tb/run_tests.sh && grep -q '^PASS  smoke/1$' "$out/smoke.log"
}

# an illegal count must stop lint and elaboration with the name of the rule it breaks
rejected() {
  local define=$1
  local rule=$2
  ! verilator --lint-only -Irtl "+define+$define" -f rtl/jv.f dv/models/fakeregfile_64x64.v \
    --top-module jv_top > "$out/rejected.log" 2>&1 && grep -q "$rule" "$out/rejected.log" &&
    ! slang -q -Irtl "-D$define" -f rtl/jv.f dv/models/fakeregfile_64x64.v --top jv_top \
      > "$out/rejected.log" 2>&1 && grep -q "$rule" "$out/rejected.log" &&
    ! DEFINES="$define" yosys -q -l "$out/rejected.log" -c syn/elab.tcl > /dev/null 2>&1 &&
    grep -q "$rule" "$out/rejected.log"
}

echo "reduced build: ${reduced[*]}"
echo "layout build: ${layout[*]}"
check lint lint "${reduced[@]}"
check elab elab "${reduced[@]}"
check smoke smoke "${reduced[@]}"
check lint_layout lint "${layout[@]}"
check elab_layout elab "${layout[@]}"
check rejected_contexts rejected JV_CTX_N=3 jv_config_error_contexts_not_a_power_of_two
check rejected_unit_queue rejected JV_UQ_DEPTH=6 jv_config_error_unit_queue_depth_not_a_power_of_two
check rejected_bank_rows rejected JV_PREG_N=288 jv_config_error_bank_over_64_rows
check rejected_lanes rejected JV_LANE_N=2 jv_config_error_fewer_than_four_lanes

echo "reduced: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
