#!/usr/bin/env bash
# runs every SymbiYosys proof in parallel and sums the task verdicts
set -u
cd "$(dirname "$0")"
out=../../build/formal
proofs=(jv_issue jv_sched_queue jv_sched_shared_queue jv_vmem_load jv_rename jv_sched jv_csr)
export TMPDIR=/tmp
mkdir -p "$out"

tasks_of() {
  sed -n '/^\[tasks\]/,/^\[/{/^\[/d;p}' "$1.sby" | awk 'NF { print $1 }'
}

for proof in "${proofs[@]}"; do
  for task in $(tasks_of "$proof"); do
    rm -rf "$out/${proof}_$task"
    sby -f -d "$out/${proof}_$task" "$proof.sby" "$task" > "$out/${proof}_$task.log" 2>&1 &
  done
done
wait

# a task without a PASS verdict fails, whatever the reason
passed=0
failed=0
for proof in "${proofs[@]}"; do
  for task in $(tasks_of "$proof"); do
    verdict=$(awk '{ print $1; exit }' "$out/${proof}_$task/status" 2> /dev/null)
    seconds=$(awk '{ print $3; exit }' "$out/${proof}_$task/status" 2> /dev/null)
    if [ "$verdict" = PASS ]; then
      echo "PASS  $proof/$task (${seconds}s)"
      passed=$((passed + 1))
    else
      echo "FAIL  $proof/$task: ${verdict:-no verdict}, see $out/${proof}_$task/logfile.txt"
      grep -h -E 'failed assertion|unreached cover|ERROR' "$out/${proof}_$task/logfile.txt" 2> /dev/null | head -n 5
      failed=$((failed + 1))
    fi
  done
done
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
