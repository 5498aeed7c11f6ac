#!/bin/sh
# Builds and runs the FMA unit test from the repository root.
set -e
out=build/fma
mkdir -p "$out"

python3 dv/unit/fma/fma_vectors.py "$out/vectors.txt" "$out/random.txt"

verilator --cc --exe --build -j "${JOBS:-0}" --assert \
  --x-assign unique --x-initial unique \
  -Wno-fatal -Irtl -Mdir "$out/obj" --top-module jv_fma -o jv_fma_tb \
  -CFLAGS -O1 \
  rtl/jv_fma.v rtl/jv_fma_lane.v rtl/jv_fma_csa.v rtl/jv_fma_lzc.v rtl/jv_fma_unpack.v \
  dv/checkers/jv_fma_chk.sv dv/unit/fma/jv_fma_tb.cpp >"$out/build.log"

verilator --cc --exe --build -j "${JOBS:-0}" \
  -Wno-fatal -Irtl -Mdir "$out/lane_obj" --top-module jv_fma_lane -o jv_fma_lane_tb \
  -CFLAGS -O1 \
  rtl/jv_fma_lane.v rtl/jv_fma_csa.v rtl/jv_fma_lzc.v rtl/jv_fma_unpack.v \
  dv/unit/fma/jv_fma_lane_tb.cpp >"$out/lane_build.log"

# the group test and the lane mark test, summed in one closing line
set +e
"$out/obj/jv_fma_tb" +verilator+rand+reset+2 +verilator+seed+11 +seed=1 "$out/vectors.txt" | tee "$out/group.log"
"$out/lane_obj/jv_fma_lane_tb" "$out/vectors.txt" "$out/random.txt" | tee "$out/lane.log"
cat "$out/group.log" "$out/lane.log" | awk '
  /^[0-9]+ passed, [0-9]+ failed$/ { passed += $1; failed += $3; lines++ }
  END {
    if (lines != 2) failed++
    printf "fma: %d passed, %d failed\n", passed, failed
    exit failed != 0
  }'
