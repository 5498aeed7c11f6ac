#!/bin/sh
# builds and runs the convert and register-file unit test from the repository root
set -e
out=build/cvt
mkdir -p "$out"

python3 dv/unit/cvt/cvt_vectors.py "$out/vectors.txt"

if ! verilator --cc --exe --build -j "${JOBS:-0}" --assert \
  --x-assign unique --x-initial unique \
  -Irtl -Mdir "$out/obj" --top-module jv_cvt_tb -o jv_cvt_tb -CFLAGS -O1 \
  rtl/jv_cvt.v rtl/jv_cvt_lane.v rtl/jv_ram_1r1w.v rtl/jv_vrf.v \
  dv/models/fakeregfile_64x64.v \
  dv/checkers/jv_cvt_chk.sv dv/checkers/jv_ram_1r1w_chk.sv dv/checkers/jv_vrf_chk.sv \
  dv/unit/cvt/jv_cvt_tb.sv dv/unit/cvt/jv_cvt_tb.cpp >"$out/build.log" 2>&1; then
  tail -n 40 "$out/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

"$out/obj/jv_cvt_tb" +verilator+rand+reset+2 +verilator+seed+7 +seed=1 "$out/vectors.txt"
