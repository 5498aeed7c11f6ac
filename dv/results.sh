# sourced by the suites' run scripts; reads "name seed" lines and prints the verdict of each test from
# its log and exit code in LOGS, against the suite's known failures, then the closing line
# usage: summarize LOGS KNOWN PATTERN <<< "$tests", where PATTERN picks a failing log's first line
summarize() {
  local logs=$1 known=$2 pattern=$3
  local passed=0 failed=0 expected=0 name seed log rc reason first
  while read -r name seed; do
    log="$logs/$name.$seed.log"
    rc=$(cat "$logs/$name.$seed.rc" 2> /dev/null || echo 1)
    reason=$(awk -v a="$name/$seed" -v b="$name" '$1 == a || $1 == b { $1 = ""; sub(/^ /, ""); print; exit }' "$known")
    if [ "$rc" = 0 ] && grep -q "^RESULT $name $seed PASS" "$log"; then
      if [ -n "$reason" ]; then
        echo "XPASS $name/$seed: listed as a known failure but passed"
        failed=$((failed + 1))
      else
        echo "PASS  $name/$seed"
        passed=$((passed + 1))
      fi
    else
      first=$(grep -m 1 -E "$pattern" "$log" || echo "exit $rc, no result line")
      if [ -n "$reason" ]; then
        echo "XFAIL $name/$seed: $reason"
        expected=$((expected + 1))
      else
        echo "FAIL  $name/$seed: $first"
        failed=$((failed + 1))
      fi
    fi
  done
  echo "$passed passed, $failed failed, $expected expected failures"
  [ "$failed" -eq 0 ]
}
