#!/bin/sh
# Builds and runs the FMA unit test from the repository root.
set -e
out=build/fma
mkdir -p "$out"

python3 dv/unit/fma/fma_vectors.py "$out/vectors.txt"

verilator --cc --exe --build -j 0 --assert \
  --x-assign unique --x-initial unique \
  -Wno-fatal -Irtl -Mdir "$out/obj" --top-module jv_fma -o jv_fma_tb \
  -CFLAGS -O1 \
  rtl/jv_fma.v rtl/jv_fma_lane.v rtl/jv_fma_csa.v rtl/jv_fma_lzc.v rtl/jv_fma_unpack.v \
  dv/checkers/jv_fma_chk.sv dv/unit/fma/jv_fma_tb.cpp >"$out/build.log"

"$out/obj/jv_fma_tb" +verilator+rand+reset+2 +verilator+seed+11 +seed=1 "$out/vectors.txt"
