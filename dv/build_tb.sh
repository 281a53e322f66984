#!/usr/bin/env bash
# Build the top-level testbench: dv/build_tb.sh <folder> <full|reduced>
set -euo pipefail

out=${1:?build folder}
cfg=${2:-full}
jobs=${JOBS:-$(nproc)}

declare -A sizes=([full]="64 4" [reduced]="16 2")
read -r nch nbeam <<<"${sizes[$cfg]}"

vflags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style
  --x-assign unique --x-initial unique -j "$jobs" -CFLAGS -O1
  --output-split 20000 --timescale 1ns/1ps +incdir+dv/tb)

# Extra Verilator options from the caller, for example the coverage build, or
# --output-groups 0 so that an object cache can reuse every file a small RTL
# change leaves alone
read -r -a extra <<<"${NBF_TB_VFLAGS:-} ${NBF_VFLAGS:-}"

mkdir -p "$out/$cfg"
verilator "${vflags[@]}" "${extra[@]}" -f rtl/nbf.f -f dv/tb/tb.f --top-module nbf_tb \
  -DNBF_TB_NCH="$nch" -DNBF_TB_NBEAM="$nbeam" -Mdir "$out/$cfg" -o Vnbf_tb \
  >"$out/$cfg/build.log" 2>&1 || { tail -40 "$out/$cfg/build.log"; exit 1; }
