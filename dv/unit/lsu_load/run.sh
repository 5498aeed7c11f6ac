#!/usr/bin/env bash
# run from the repository root
set -euo pipefail

out=build/lsu_load
mkdir -p "$out"

verilator --cc --exe --build -j "${JOBS:-0}" -O2 --assert \
  --x-assign unique --x-initial unique \
  -Irtl --top-module jv_lsu_load --Mdir "$out/obj" -o tb_lsu_load \
  -CFLAGS "-O1 -std=c++17" \
  rtl/jv_lsu_load.v rtl/jv_ram_1r1w.v rtl/jv_ram_1r1w_mask.v dv/models/fakeregfile_64x64.v \
  dv/checkers/jv_lsu_load_chk.sv dv/checkers/jv_ram_1r1w_chk.sv dv/checkers/jv_ram_1r1w_mask_chk.sv \
  dv/unit/lsu_load/tb_lsu_load.cpp >"$out/build.log" 2>&1 || {
  cat "$out/build.log"
  exit 1
}

"$out/obj/tb_lsu_load" +verilator+rand+reset+2
