#!/usr/bin/env bash
# run from the repository root
set -euo pipefail

out=build/lsu_csr
mkdir -p "$out"

verilator --cc --exe --build -j "${JOBS:-0}" -O2 --assert \
  --x-assign unique --x-initial unique \
  -Irtl --top-module jv_lsu_csr --Mdir "$out/obj" -o tb_lsu_csr \
  -CFLAGS "-O1 -std=c++17 -I$(pwd)/sw" \
  rtl/jv_lsu_csr.v dv/checkers/jv_lsu_csr_chk.sv \
  dv/unit/lsu_csr/tb_lsu_csr.cpp >"$out/build.log" 2>&1 || {
  cat "$out/build.log"
  exit 1
}

"$out/obj/tb_lsu_csr" +verilator+rand+reset+2
