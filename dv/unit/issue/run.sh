#!/bin/sh
# Unit test of jv_issue and jv_csr with their checkers. Run from the repository root.
set -e
out=build/issue
mkdir -p "$out"
verilator --cc --exe --build --assert -Wall --x-assign unique --x-initial unique \
  -O2 -j "${JOBS:-0}" --top-module jv_issue_tb -Irtl -Mdir "$out/obj" \
  -CFLAGS "-O1 -std=c++17 -I$(pwd)/sw" \
  rtl/jv_issue.v rtl/jv_csr.v \
  dv/checkers/jv_issue_chk.sv dv/checkers/jv_csr_chk.sv \
  dv/unit/issue/jv_issue_tb.sv dv/unit/issue/tb_issue.cpp >"$out/build.log" 2>&1 ||
  { cat "$out/build.log"; exit 1; }
"$out/obj/Vjv_issue_tb" +jv_contract_off=8 +verilator+seed+1 +verilator+rand+reset+2
