#!/usr/bin/env bash
# run from the repository root
set -u
build=build/model
mkdir -p "$build"
cxx="${CXX:-g++} -std=c++17 -O2 -Wall -Wextra -Werror -Idv/model"

python3 dv/arith/gen_vectors.py "$build/vectors.txt" || { echo "0 passed, 1 failed"; exit 1; }
$cxx -o "$build/jv_arith_check" dv/arith/jv_arith_check.cpp dv/model/jv_fp.cpp || { echo "0 passed, 1 failed"; exit 1; }
$cxx -o "$build/jv_model_test" dv/model/jv_model_test.cpp dv/model/jv_model.cpp dv/model/jv_fp.cpp || { echo "0 passed, 1 failed"; exit 1; }
$cxx -o "$build/jv_lsu_model_test" dv/model/jv_lsu_model_test.cpp dv/model/jv_lsu_model.cpp || { echo "0 passed, 1 failed"; exit 1; }

passed=0
failed=0
for run in "$build/jv_arith_check $build/vectors.txt" "$build/jv_model_test" "$build/jv_lsu_model_test"; do
  echo "== $run"
  $run > "$build/last.out" 2>&1
  status=$?
  cat "$build/last.out"
  tally=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/last.out" | tail -n 1)
  if [ -z "$tally" ]; then
    echo "no result line, exit status $status"
    failed=$((failed + 1))
    continue
  fi
  passed=$((passed + $(echo "$tally" | cut -d' ' -f1)))
  failed=$((failed + $(echo "$tally" | cut -d' ' -f3)))
  if [ "$status" -ne 0 ] && [ "$(echo "$tally" | cut -d' ' -f3)" -eq 0 ]; then
    echo "exit status $status"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
