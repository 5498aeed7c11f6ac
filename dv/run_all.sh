#!/usr/bin/env bash
# runs every test suite and sums their closing lines
cd "$(dirname "$0")/.."

suites=(dv/arith/run.sh dv/unit/fma/run.sh dv/unit/cvt/run.sh dv/unit/issue/run.sh
        dv/unit/rename/run.sh dv/unit/vmem/run.sh dv/unit/lsu_req/run.sh dv/unit/lsu_tlb/run.sh
        dv/unit/lsu_load/run.sh dv/unit/lsu_csr/run.sh dv/unit/lsu_store/run.sh dv/unit/lsu/run.sh
        dv/tb/run_tests.sh dv/cluster/run.sh
        dv/run_reduced.sh)
passed=0
failed=0
for suite in "${suites[@]}"; do
  log="build/logs/$(echo "$suite" | tr / _).log"
  mkdir -p build/logs
  if [ ! -f "$suite" ]; then
    echo "FAIL $suite: missing"
    failed=$((failed + 1))
    continue
  fi
  bash "$suite" > "$log" 2>&1
  status=$?
  line=$(grep -E '^([A-Za-z_-]+: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "FAIL $suite: no closing line (exit $status), see $log"
    tail -n 20 "$log"
    failed=$((failed + 1))
    continue
  fi
  p=$(echo "$line" | sed -E 's/^([A-Za-z_-]+: )?([0-9]+) passed, ([0-9]+) failed.*/\2/')
  f=$(echo "$line" | sed -E 's/^([A-Za-z_-]+: )?([0-9]+) passed, ([0-9]+) failed.*/\3/')
  if [ "$status" -ne 0 ] && [ "$f" -eq 0 ]; then
    f=1
  fi
  echo "$suite: $p passed, $f failed"
  [ "$f" -ne 0 ] && tail -n 30 "$log"
  passed=$((passed + p))
  failed=$((failed + f))
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
