#!/usr/bin/env bash
# runs every SymbiYosys proof in parallel and sums the task verdicts
set -u
cd "$(dirname "$0")"
out=../../build/formal
proofs=(jv_issue jv_sched_queue jv_sched_shared_queue jv_vmem_load jv_rename jv_sched jv_csr jv_vmem_store jv_sched_fma_arb jv_lsu_req jv_lsu_tlb jv_lsu_load)
known=known_failures.txt
export TMPDIR=/tmp
mkdir -p "$out"

tasks_of() {
  sed -n '/^\[tasks\]/,/^\[/{/^\[/d;p}' "$1.sby" | awk 'NF { print $1 }'
}

# the mode and depth of a task, from its own line or the shared one
option_of() {
  sed -n '/^\[options\]/,/^\[/{/^\[/d;p}' "$1.sby" |
    awk -v t="$2:" -v k="$3" '($1 == t && $2 == k) { v = $3; own = 1 } ($1 == k && !own) { v = $2 } END { print v }'
}

run_task() {
  rm -rf "$out/$1_$2"
  sby -f -d "$out/$1_$2" "$1.sby" "$2" > "$out/$1_$2.log" 2>&1
}

for proof in "${proofs[@]}"; do
  for task in $(tasks_of "$proof"); do
    run_task "$proof" "$task" &
  done
done
wait

# a task without a PASS verdict fails, whatever the reason, unless it is listed as a known failure
# ("proof/task<tab>verdicts<tab>reason") and ended with one of the verdicts its entry accepts;
# a listed task that passes fails too
passed=0
failed=0
expected=0
for proof in "${proofs[@]}"; do
  for task in $(tasks_of "$proof"); do
    verdict=$(awk '{ print $1; exit }' "$out/${proof}_$task/status" 2> /dev/null)
    seconds=$(awk '{ print $3; exit }' "$out/${proof}_$task/status" 2> /dev/null)
    mode=$(option_of "$proof" "$task" mode)
    depth=$(option_of "$proof" "$task" depth)
    entry=$(awk -F'\t' -v t="$proof/$task" '$1 == t { print; exit }' "$known")
    accepted=$(cut -s -f2 <<< "$entry")
    reason=$(cut -s -f3- <<< "$entry")
    case "$mode" in
      bmc) what="BMC at depth $depth" ;;
      prove) what="proved" ;;
      *) what="$mode" ;;
    esac
    if [ "$verdict" = PASS ] && [ -z "$entry" ]; then
      echo "PASS  $proof/$task: $what (${seconds}s)"
      passed=$((passed + 1))
    elif [ "$verdict" = PASS ]; then
      echo "XPASS $proof/$task: listed as a known failure but passed"
      failed=$((failed + 1))
    elif [ -n "$verdict" ] && [ -n "$reason" ] && [[ " $accepted " == *" $verdict "* ]]; then
      echo "XFAIL $proof/$task: $verdict, $reason"
      expected=$((expected + 1))
    elif [ -n "$entry" ]; then
      echo "FAIL  $proof/$task: ${verdict:-no verdict}, not a verdict that its known-failures entry accepts (${accepted:-none}), see $out/${proof}_$task/logfile.txt"
      grep -h -E 'failed assertion|unreached cover|ERROR' "$out/${proof}_$task/logfile.txt" 2> /dev/null | head -n 5
      failed=$((failed + 1))
    else
      echo "FAIL  $proof/$task: ${verdict:-no verdict}, see $out/${proof}_$task/logfile.txt"
      grep -h -E 'failed assertion|unreached cover|ERROR' "$out/${proof}_$task/logfile.txt" 2> /dev/null | head -n 5
      failed=$((failed + 1))
    fi
  done
done
echo "formal: $passed passed, $failed failed, $expected expected failures"
[ "$failed" -eq 0 ]
