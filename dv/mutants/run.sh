#!/usr/bin/env bash
# applies each drawn fault to a copy of the tree and runs the test named in its row
# usage: dv/mutants/run.sh [UNIT ...]   (default: every unit in the table); JOBS sets the parallel runs
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
proofs=dv/mutants/equivalent.tsv
work=build/mutants
mkdir -p "$work"
units=" $* "

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local copy="$work/m$id" log="$work/m$id.log"
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -co --exclude-standard | grep -v "^build/" | tar -cf - -T - | tar -xf - -C "$copy"

  # a line that moved since the draw is found again by its text
  local actual moved
  actual=$(sed -n "${line}p" "$copy/$file" | sed -E 's/^\s+//')
  if [ "$actual" != "$old" ]; then
    moved=$(awk -v old="$old" '{ text = $0; sub(/^[ \t]+/, "", text) } text == old { print NR }' "$copy/$file")
    if [ "$(echo "$moved" | grep -c .)" -ne 1 ]; then
      echo "m$id $unit $file:$line: line gone"
      return
    fi
    line=$moved
  fi
  OLD="$old" NEW="$new" LINE="$line" python3 -c '
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
n = int(os.environ["LINE"]) - 1
lines[n] = lines[n].replace(os.environ["OLD"], os.environ["NEW"], 1)
open(path, "w").write("\n".join(lines))
' "$copy/$file"

  (cd "$copy" && JOBS=2 TB_STOP_AT_FAIL=1 timeout 1200 bash -c "$test") > "$log" 2>&1
  local status=$?
  local closing
  closing=$(grep -E '[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ "$status" -eq 124 ]; then
    echo "m$id $unit $file:$line: timeout"
  elif grep -q -E '%Error: Exiting due to|error: |FAIL build' "$log"; then
    echo "m$id $unit $file:$line: no build"
  elif [ "$status" -ne 0 ]; then
    echo "m$id $unit $file:$line: killed"
  elif [ -z "$closing" ]; then
    echo "m$id $unit $file:$line: no result line"
  elif grep -q -P "^$id\t" "$proofs" 2> /dev/null; then
    if bash -c "$(grep -P "^$id\t" "$proofs" | cut -f2)" > "$work/m$id.proof.log" 2>&1; then
      echo "m$id $unit $file:$line: survived, proved equivalent"
    else
      echo "m$id $unit $file:$line: survived, equivalence not proved"
    fi
  elif grep -q -P "^$id\t" "$waivers" 2> /dev/null; then
    echo "m$id $unit $file:$line: survived, waived"
  else
    echo "m$id $unit $file:$line: survived"
  fi
  rm -rf "$copy"
}
export -f run_one
export work waivers proofs

grep -P '^\d+\t' "$table" | while IFS=$'\t' read -r id unit rest; do
  if [ "$units" = "  " ] || [[ "$units" == *" $unit "* ]]; then
    printf '%s\t%s\t%s\n' "$id" "$unit" "$rest"
  fi
done > "$work/selected.tsv"

awk -F'\t' '{ for (i = 1; i <= 7; i++) printf "%s%c", $i, 0 }' "$work/selected.tsv" |
  xargs -0 -n 7 -P "${JOBS:-4}" bash -c 'run_one "$@"' _ | tee "$work/verdicts.txt"

killed=$(grep -c ': killed$' "$work/verdicts.txt")
waived=$(grep -c ': survived, waived$' "$work/verdicts.txt")
proved=$(grep -c ': survived, proved equivalent$' "$work/verdicts.txt")
total=$(grep -c . "$work/selected.tsv")
failed=$((total - killed - waived - proved))
echo "mutants: $((killed + waived + proved)) passed, $failed failed ($killed killed, $proved proved equivalent, $waived waived)"
[ "$failed" -eq 0 ]
