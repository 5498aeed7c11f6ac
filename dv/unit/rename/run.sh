#!/bin/sh
# Builds and runs the rename unit test from the repository root.
out=build/rename
mkdir -p "$out"

if ! verilator --cc --exe --build -j "${JOBS:-0}" --assert \
  --x-assign unique --x-initial unique --public-flat-rw \
  -Wno-fatal -Irtl -Mdir "$out/obj" --top-module jv_rename -o jv_rename_tb \
  -CFLAGS -O1 \
  rtl/jv_ram_1r1w.v dv/models/fakeregfile_64x64.v rtl/jv_rename.v rtl/jv_rename_rob.v rtl/jv_rename_free.v \
  dv/checkers/jv_rename_chk.sv dv/unit/rename/jv_rename_tb.cpp >"$out/build.log" 2>&1; then
  tail -n 20 "$out/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

"$out/obj/jv_rename_tb" +verilator+rand+reset+2 +verilator+seed+11
