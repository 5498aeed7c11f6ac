#!/usr/bin/env bash
# proves surviving mutant 12 equivalent to the design under the rename side of the issue interface
set -euo pipefail
cd "$(dirname "$0")/../../.."

work=build/mutants/equiv12
rm -rf "$work"
mkdir -p "$work"
cp rtl/jv_defs.vh rtl/jv_issue.v dv/mutants/equiv/jv_issue_miter.sv dv/mutants/equiv/equiv_m12.sby "$work"

# the mutant copy takes row 12 of the table, found by its text, under another module name
IFS=$'\t' read -r _ _ file _ old new _ < <(grep -P '^12\t' dv/mutants/mutants.tsv)
[ "$file" = rtl/jv_issue.v ] || { echo "row 12 is not in rtl/jv_issue.v"; exit 1; }
OLD="$old" NEW="$new" python3 - "$work" << 'PY'
import os, sys
work = sys.argv[1]
lines = open(os.path.join(work, "jv_issue.v")).read().split("\n")
hits = [i for i, l in enumerate(lines) if l.strip() == os.environ["OLD"]]
if len(hits) != 1:
    sys.exit("row 12: line gone")
lines[hits[0]] = lines[hits[0]].replace(os.environ["OLD"], os.environ["NEW"], 1)
text = "\n".join(lines).replace("module jv_issue (", "module jv_issue_mutant (", 1)
open(os.path.join(work, "jv_issue_mutant.v"), "w").write(text)
PY

(cd "$work" && timeout 900 sby -f equiv_m12.sby > sby.log 2>&1) || true
if grep -q "DONE (PASS" "$work/sby.log"; then
  echo "mutant 12 proved equivalent"
  echo "equivalence: 1 passed, 0 failed"
else
  tail -n 20 "$work/sby.log"
  echo "equivalence: 0 passed, 1 failed"
  exit 1
fi
