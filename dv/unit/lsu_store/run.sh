#!/usr/bin/env bash
# run from the repository root
set -euo pipefail

out=build/lsu_store
mkdir -p "$out"

verilator --cc --exe --build -j "${JOBS:-0}" -O2 --assert \
  --x-assign unique --x-initial unique \
  -Irtl --top-module jv_lsu_store --Mdir "$out/obj" -o tb_lsu_store \
  -CFLAGS "-O1 -std=c++17" \
  rtl/jv_lsu_store.v rtl/jv_lsu_store_write.v rtl/jv_ram_1r1w.v dv/models/fakeregfile_64x64.v \
  dv/checkers/jv_lsu_store_chk.sv dv/checkers/jv_ram_1r1w_chk.sv \
  dv/unit/lsu_store/tb_lsu_store.cpp >"$out/build.log" 2>&1 || {
  cat "$out/build.log"
  exit 1
}

"$out/obj/tb_lsu_store" +verilator+rand+reset+2
