#!/usr/bin/env bash
# proves a surviving mutant equivalent to the design at the ports of its module
# usage: dv/mutants/equiv/run.sh ID   (12: jv_issue, 3: jv_fma, 38: jv_lsu_req, 46: jv_lsu_tlb)
set -euo pipefail
cd "$(dirname "$0")/../../.."

id=$1
case "$id" in
  12) module=jv_issue; sources=(rtl/jv_issue.v) ;;
  3) module=jv_fma; sources=(rtl/jv_fma.v rtl/jv_fma_lane.v rtl/jv_fma_csa.v rtl/jv_fma_lzc.v rtl/jv_fma_unpack.v) ;;
  38) module=jv_lsu_req; sources=(rtl/jv_lsu_req.v) ;;
  46) module=jv_lsu_tlb; sources=(rtl/jv_lsu_tlb.v) ;;
  *) echo "no miter for mutant $id"; exit 1 ;;
esac

work=build/mutants/equiv$id
rm -rf "$work"
mkdir -p "$work"
cp rtl/jv_defs.vh "${sources[@]}" "dv/mutants/equiv/${module}_miter.sv" "dv/mutants/equiv/equiv_m$id.sby" "$work"

# the mutant copy takes the row of the table, found by its text, under another module name
IFS=$'\t' read -r _ _ file _ old new _ < <(grep -P "^$id\t" dv/mutants/mutants.tsv)
[ "$file" = "rtl/$module.v" ] || { echo "row $id is not in rtl/$module.v"; exit 1; }
OLD="$old" NEW="$new" python3 - "$work" "$module" "$id" << 'PY'
import os, sys
work, module, row = sys.argv[1:4]
lines = open(os.path.join(work, module + ".v")).read().split("\n")
hits = [i for i, l in enumerate(lines) if l.strip() == os.environ["OLD"]]
if len(hits) != 1:
    sys.exit("row %s: line gone" % row)
lines[hits[0]] = lines[hits[0]].replace(os.environ["OLD"], os.environ["NEW"], 1)
text = "\n".join(lines)
for head in ("module %s (" % module, "module %s #(" % module):
    text = text.replace(head, head.replace(module, module + "_mutant"), 1)
open(os.path.join(work, module + "_mutant.v"), "w").write(text)
PY

(cd "$work" && timeout 900 sby -f "equiv_m$id.sby" > sby.log 2>&1) || true
if grep -q "DONE (PASS" "$work/sby.log"; then
  echo "mutant $id proved equivalent"
  echo "equivalence: 1 passed, 0 failed"
else
  tail -n 20 "$work/sby.log"
  echo "equivalence: 0 passed, 1 failed"
  exit 1
fi
