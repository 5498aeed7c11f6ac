#!/usr/bin/env bash
# applies each drawn fault to a copy of the tree and runs the test named in its row
# usage: dv/mutants/run.sh [UNIT ...]   (default: every unit in the table)
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
work=build/mutants
mkdir -p "$work"
units=("$@")

killed=0
survived=0
broken=0
while IFS=$'\t' read -r id unit file line old new test; do
  [[ "$id" =~ ^[0-9]+$ ]] || continue
  if [ ${#units[@]} -gt 0 ] && [[ ! " ${units[*]} " == *" $unit "* ]]; then
    continue
  fi
  copy="$work/m$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -co --exclude-standard | grep -v "^build/" | tar -cf - -T - | tar -xf - -C "$copy"

  # a line that moved since the draw is found again by its text
  actual=$(sed -n "${line}p" "$copy/$file" | sed -E 's/^\s+//')
  if [ "$actual" != "$old" ]; then
    moved=$(awk -v old="$old" '{ text = $0; sub(/^[ \t]+/, "", text) } text == old { print NR }' "$copy/$file")
    if [ "$(echo "$moved" | grep -c .)" -ne 1 ]; then
      echo "m$id $unit $file:$line: line gone"
      broken=$((broken + 1))
      continue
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

  log="$work/m$id.log"
  (cd "$copy" && timeout 900 bash -c "$test") > "$log" 2>&1
  status=$?
  closing=$(grep -E '[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ "$status" -eq 124 ]; then
    verdict="timeout (not a kill)"
    survived=$((survived + 1))
  elif grep -q -E '%Error: Exiting due to|error: |FAIL build' "$log"; then
    verdict="no build"
    broken=$((broken + 1))
  elif [ "$status" -ne 0 ]; then
    verdict="killed"
    killed=$((killed + 1))
  elif [ -z "$closing" ]; then
    verdict="no result line (not a kill)"
    survived=$((survived + 1))
  elif grep -q -P "^$id\t" "$waivers" 2> /dev/null; then
    verdict="survived (waived: $(grep -P "^$id\t" "$waivers" | cut -f2))"
  else
    verdict="survived"
    survived=$((survived + 1))
  fi
  echo "m$id $unit $file:$line: $verdict"
done < "$table"

echo "mutants: $killed passed, $survived failed, $broken not built"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
