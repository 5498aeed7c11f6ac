#!/usr/bin/env bash
# run from the repository root
set -euo pipefail

out=build/lsu_req
mkdir -p "$out"

verilator --cc --exe --build -j "${JOBS:-0}" -O2 --assert \
  --x-assign unique --x-initial unique \
  -Irtl --top-module jv_lsu_req --Mdir "$out/obj" -o tb_lsu_req \
  -CFLAGS "-O1 -std=c++17" \
  rtl/jv_lsu_req.v dv/checkers/jv_lsu_req_chk.sv \
  dv/unit/lsu_req/tb_lsu_req.cpp >"$out/build.log" 2>&1 || {
  cat "$out/build.log"
  exit 1
}

"$out/obj/tb_lsu_req" +verilator+rand+reset+2
