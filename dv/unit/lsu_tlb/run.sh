#!/usr/bin/env bash
# run from the repository root
set -euo pipefail

out=build/lsu_tlb
mkdir -p "$out"

verilator --cc --exe --build -j "${JOBS:-0}" -O2 --assert \
  --x-assign unique --x-initial unique \
  -Irtl --top-module jv_lsu_tlb --Mdir "$out/obj" -o tb_lsu_tlb \
  -CFLAGS "-O1 -std=c++17" \
  rtl/jv_lsu_tlb.v dv/checkers/jv_lsu_tlb_chk.sv \
  dv/unit/lsu_tlb/tb_lsu_tlb.cpp >"$out/build.log" 2>&1 || {
  cat "$out/build.log"
  exit 1
}

"$out/obj/tb_lsu_tlb" +verilator+rand+reset+2
