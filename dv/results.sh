# sourced by the suites' run scripts and by the coverage run
# usage: verdict LOGS KNOWN NAME SEED decides one test's verdict from its log and exit code in LOGS against
# the suite's known failures and writes it to LOGS/NAME.SEED.verdict; summarize LOGS KNOWN <<< "$tests"
# does so for every "name seed" line and prints the verdicts and the closing line

# an entry of a known-failures list is "name/seed<tab>pattern<tab>reason", the pattern an extended regular
# expression that every failing line of the listed failure matches
verdict() {
  local logs=$1 known=$2 name=$3 seed=$4
  local run="$name/$seed" log="$logs/$name.$seed.log"
  local failing='^ERROR|%Error|%Fatal|error at cycle|scenario not reached|not met: '
  local rc entry rest pattern reason lines unmatched status count result

  rc=$(cat "$logs/$name.$seed.rc" 2> /dev/null || echo none)
  entry=$(awk -v run="$run" '$1 == run { print; exit }' "$known" 2> /dev/null)
  if [ "$rc" = 0 ] && grep -q "^RESULT $name $seed PASS" "$log" 2> /dev/null; then
    if [ -n "$entry" ]; then
      result="XPASS $run: listed as a known failure but passed"
    else
      result="PASS  $run"
    fi
    echo "$result" > "$logs/$name.$seed.verdict"
    return
  fi
  if [ -z "$entry" ]; then
    result="FAIL  $run: $(grep -m 1 -E "$failing|^RESULT" "$log" 2> /dev/null || echo "exit $rc, no result line")"
    echo "$result" > "$logs/$name.$seed.verdict"
    return
  fi

  # a listed run fails as listed only when it ran to its end and failed on nothing else
  rest=${entry#*$'\t'}
  pattern=${rest%%$'\t'*}
  reason=${rest#*$'\t'}
  lines=$(grep -E "$failing" "$log" 2> /dev/null)
  if [[ "$entry" != "$run"$'\t'?*$'\t'?* ]]; then
    result="FAIL  $run: its known-failures entry is not the run, a pattern and a reason separated by tabs"
  elif [ "$rc" != 1 ]; then
    result="FAIL  $run: exit $rc, not the listed failure"
  elif ! grep -q "^RESULT $name $seed FAIL" "$log"; then
    result="FAIL  $run: no result line, not the listed failure"
  elif [ -z "$lines" ]; then
    result="FAIL  $run: no failing line, not the listed failure"
  else
    unmatched=$(grep -E -v -e "$pattern" <<< "$lines")
    status=$?
    if [ "$status" -gt 1 ]; then
      result="FAIL  $run: the pattern of its known-failures entry is not an extended regular expression"
    elif [ "$status" -eq 0 ]; then
      result="FAIL  $run: not the listed failure: $(head -n 1 <<< "$unmatched")"
    else
      count=$(grep -c . <<< "$lines")
      [ "$count" = 1 ] && count="1 failing line" || count="$count failing lines"
      result="XFAIL $run ($count as listed): $reason"
    fi
  fi
  echo "$result" > "$logs/$name.$seed.verdict"
}

summarize() {
  local logs=$1 known=$2
  local passed=0 failed=0 expected=0 name seed result
  while read -r name seed; do
    verdict "$logs" "$known" "$name" "$seed"
    result=$(cat "$logs/$name.$seed.verdict")
    echo "$result"
    case "$result" in
      PASS*) passed=$((passed + 1)) ;;
      XFAIL*) expected=$((expected + 1)) ;;
      *) failed=$((failed + 1)) ;;
    esac
  done
  echo "$passed passed, $failed failed, $expected expected failures"
  [ "$failed" -eq 0 ]
}
