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

# an illegal count must stop lint and elaboration with the name of the rule it breaks, and of no other
named() {
  grep "$1" "$out/rejected.log" &&
    ! grep -o 'jv_config_error_[a-z0-9_]*' "$out/rejected.log" | grep -qvx "$1"
}

rejected() {
  local rule=$1
  shift
  ! verilator --lint-only -Irtl "${@/#/+define+}" -f rtl/jv.f dv/models/fakeregfile_64x64.v \
    --top-module jv_top > "$out/rejected.log" 2>&1 && named "$rule" &&
    ! slang -q -Irtl "${@/#/-D}" -f rtl/jv.f dv/models/fakeregfile_64x64.v --top jv_top \
      > "$out/rejected.log" 2>&1 && named "$rule" &&
    ! DEFINES="$*" yosys -q -l "$out/rejected.log" -c syn/elab.tcl > /dev/null 2>&1 &&
    named "$rule"
}

echo "reduced build: ${reduced[*]}"
echo "layout build: ${layout[*]}"
check lint lint "${reduced[@]}"
check elab elab "${reduced[@]}"
check smoke smoke "${reduced[@]}"
check lint_layout lint "${layout[@]}"
check elab_layout elab "${layout[@]}"
check rejected_contexts rejected jv_config_error_contexts_not_a_power_of_two JV_CTX_N=3
check rejected_unit_queue rejected jv_config_error_unit_queue_depth_not_a_power_of_two JV_UQ_DEPTH=6
check rejected_bank_rows rejected jv_config_error_bank_over_64_rows JV_PREG_N=288
check rejected_lanes rejected jv_config_error_fewer_than_four_lanes JV_LANE_N=2
check rejected_areg rejected jv_config_error_architectural_registers_not_a_power_of_two JV_AREG_N=24
check rejected_areg_banks rejected jv_config_error_fewer_architectural_registers_than_banks JV_AREG_N=2
check rejected_banks rejected jv_config_error_banks_not_a_power_of_two JV_BANK_N=5
check rejected_bank_pairs rejected jv_config_error_fewer_than_four_banks \
  JV_CTX_N=2 JV_BANK_N=2 JV_PREG_N=96
check rejected_bank_scan rejected jv_config_error_bank_under_9_rows JV_AREG_N=4 JV_PREG_N=32
check rejected_reserve rejected jv_config_error_reserve_below_two_registers JV_RESERVE=1
check rejected_free rejected jv_config_error_physical_registers_below_mapped_and_reserved \
  JV_PREG_N=132
check rejected_issue_afull rejected jv_config_error_almost_full_free_not_below_issue_depth \
  JV_IQ_AFULL_FREE=8

echo "reduced: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
