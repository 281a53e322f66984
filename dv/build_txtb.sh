#!/usr/bin/env bash
# Build the transmit testbench: dv/build_txtb.sh <folder> <full|reduced> [full|reduced]
set -euo pipefail

out=${1:?build folder}
shift
rtl_f=${NBF_TX_RTL_F:-rtl/nbf_tx.f}
jobs=${BUILD_JOBS:-2}
declare -A sizes=([full]=64 [reduced]=16)

for cfg in "$@"; do
  [[ -n ${sizes[$cfg]:-} ]] || { echo "build_txtb: unknown size $cfg"; exit 2; }
  mkdir -p "$out/$cfg"
  verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --output-split 20000 --timescale 1ns/1ps \
    -f "$rtl_f" -f dv/txtb/tb.f --top-module nbf_txtb -DNBF_TXTB_NCH="${sizes[$cfg]}" \
    ${NBF_TX_VFLAGS:-} \
    -Mdir "$out/$cfg" -o Vnbf_txtb >"$out/$cfg/build.log" 2>&1 ||
    { tail -40 "$out/$cfg/build.log"; echo "build_txtb: Verilator failed for $cfg"; exit 1; }
  make -C "$out/$cfg" -f Vnbf_txtb.mk -j "$jobs" OPT_FAST=-O1 OPT_GLOBAL=-O1 \
    >>"$out/$cfg/build.log" 2>&1 ||
    { tail -40 "$out/$cfg/build.log"; echo "build_txtb: C++ build failed for $cfg"; exit 1; }
done
