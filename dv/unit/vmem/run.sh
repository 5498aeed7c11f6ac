#!/usr/bin/env bash
# run from the repository root
set -euo pipefail

out=build/vmem
mkdir -p "$out"

verilator --cc --exe --build -j "${JOBS:-0}" -O2 --assert \
  --x-assign unique --x-initial unique \
  -Irtl --top-module jv_vmem --Mdir "$out/obj" -o tb_vmem \
  rtl/jv_vmem.v rtl/jv_vmem_load.v rtl/jv_vmem_store.v rtl/jv_vmem_check.v rtl/jv_vmem_index.v \
  rtl/jv_ram_1r1w.v \
  dv/models/fakeregfile_64x64.v dv/checkers/jv_vmem_chk.sv dv/checkers/jv_vmem_stream_chk.sv \
  dv/unit/vmem/tb_vmem.cpp >"$out/build.log" 2>&1 || {
  cat "$out/build.log"
  exit 1
}

"$out/obj/tb_vmem" +verilator+rand+reset+2
