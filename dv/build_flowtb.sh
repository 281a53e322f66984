#!/usr/bin/env bash
# Build the flow testbench: dv/build_flowtb.sh <folder> <full|reduced> [full|reduced]
set -euo pipefail

out=${1:?build folder}
shift
rtl_f=${NBF_FLOW_RTL_F:-rtl/nbf_flow.f}
jobs=${BUILD_JOBS:-2}
declare -A beams=([full]=4 [reduced]=2)

[[ -f $rtl_f ]] || { echo "build_flowtb: no file list $rtl_f"; exit 1; }
for cfg in "$@"; do
  [[ -n ${beams[$cfg]:-} ]] || { echo "build_flowtb: unknown size $cfg"; exit 2; }
  mkdir -p "$out/$cfg"
  verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --output-split 20000 --timescale 1ns/1ps \
    -f "$rtl_f" -f dv/flowtb/tb.f --top-module nbf_flowtb -DNBF_FLOWTB_NBEAM="${beams[$cfg]}" \
    ${NBF_FLOW_VFLAGS:-} \
    -Mdir "$out/$cfg" -o Vnbf_flowtb >"$out/$cfg/build.log" 2>&1 ||
    { tail -40 "$out/$cfg/build.log"; echo "build_flowtb: Verilator failed for $cfg"; exit 1; }
  make -C "$out/$cfg" -f Vnbf_flowtb.mk -j "$jobs" OPT_FAST=-O1 OPT_GLOBAL=-O1 \
    >>"$out/$cfg/build.log" 2>&1 ||
    { tail -40 "$out/$cfg/build.log"; echo "build_flowtb: C++ build failed for $cfg"; exit 1; }
done
