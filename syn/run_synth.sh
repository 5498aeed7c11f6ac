#!/usr/bin/env bash
# Synthesizes one top module to ASAP7 slow-corner cells and times it. The netlist
# of jv_top is simulated by syn/gates.sh (make gates).
# usage: syn/run_synth.sh [top]   environment: TOP, RTL_F (file list), OUT (folder),
# KEEP_HIERARCHY, CLOCK_PERIOD and the port delays read by syn/jv.sdc
set -euo pipefail
cd "$(dirname "$0")/.."

export TOP=${1:-${TOP:-jv_top}}
export RTL_F=${RTL_F:-rtl/jv.f}
export OUT=${OUT:-build/synth/$TOP}
export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
export LIB_DIR=$FLOW_HOME/platforms/asap7/lib/NLDM
[ -f "$RTL_F" ] || { echo "missing file list $RTL_F"; exit 1; }

# the stock flow's slow-corner RVT libraries, unpacked for abc
mkdir -p "$OUT/lib"
for lib in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
           SIMPLE_RVT_SS_nldm_211120; do
  gzip -dc "$LIB_DIR/asap7sc7p5t_$lib.lib.gz" > "$OUT/lib/$lib.lib"
done
cp "$LIB_DIR/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$OUT/lib/SEQ_RVT_SS_nldm_220123.lib"

reports=(stat.txt setup.rpt hold.rpt summary.txt)
rm -f "$OUT/$TOP.v" "${reports[@]/#/$OUT/}" "$OUT/reset_sim.log"
yosys -q -l "$OUT/synth.log" -c syn/synth.tcl
sta -no_init -no_splash -exit syn/sta.tcl > "$OUT/sta.log" 2>&1 || {
  tail -n 20 "$OUT/sta.log"; exit 1; }

# warning 1212 is a quirk of the PDK's own Liberty files; anything else fails
if grep -v '^Warning 1212:' "$OUT/sta.log" | grep -E -i '^(error|warning)'; then
  echo "sta reported problems, see $OUT/sta.log"
  exit 1
fi
if grep -E '^(Warning|ERROR)' "$OUT/synth.log"; then
  echo "yosys reported problems, see $OUT/synth.log"
  exit 1
fi
for report in "${reports[@]}"; do
  [ -s "$OUT/$report" ] || { echo "missing report $OUT/$report"; exit 1; }
done

cells=$(awk '/ cells$/ {n = $1} END {print n}' "$OUT/stat.txt")
macros=$(awk '/fakeregfile_64x64$/ {n = $1} END {print n + 0}' "$OUT/stat.txt")
[ -n "$cells" ] || { echo "no cell count in $OUT/stat.txt"; exit 1; }
echo "$TOP: $cells cells ($macros macros), $(cat "$OUT/summary.txt")"

# a unit alone sees the block's port delays on its internal ports, so its
# slack is reported but only the block fails on it
if [ "$TOP" != jv_top ]; then
  exit 0
fi
if ! grep -q -E '^setup slack [0-9.]+ ps, hold slack [0-9.]+ ps$' "$OUT/summary.txt"; then
  echo "$TOP: timing not met"
  exit 1
fi
