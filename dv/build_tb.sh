#!/usr/bin/env bash
# Build the top-level testbench: dv/build_tb.sh <folder> <full|reduced> [full|reduced]
set -euo pipefail

out=${1:?build folder}
shift
cfgs=("${@:-full}")
jobs=${JOBS:-$(nproc)}

# Both sizes build at once, so that the single-threaded steps of one build
# (Verilation, precompiled header, link) overlap the compile of the other. The
# product size gets two thirds of the jobs, because it has about twice the code.
if [[ ${#cfgs[@]} -gt 1 ]]; then
  [[ ${#cfgs[@]} -eq 2 && ${cfgs[0]} != "${cfgs[1]}" ]] || { echo "build_tb: give full, reduced or both"; exit 2; }
  if [[ $jobs -lt 2 ]]; then
    "$0" "$out" full && "$0" "$out" reduced
    exit
  fi
  full_jobs=$(((jobs * 2 + 2) / 3))
  [[ $full_jobs -lt $jobs ]] || full_jobs=$((jobs - 1))
  [[ $full_jobs -ge 1 ]] || full_jobs=1
  reduced_jobs=$((jobs - full_jobs > 1 ? jobs - full_jobs : 1))
  JOBS=$full_jobs "$0" "$out" full &
  full_pid=$!
  status=0
  JOBS=$reduced_jobs "$0" "$out" reduced || status=1
  wait "$full_pid" || status=1
  exit "$status"
fi
cfg=${cfgs[0]}

declare -A sizes=([full]="64 4" [reduced]="16 2")
[[ -n ${sizes[$cfg]:-} ]] || { echo "build_tb: unknown size $cfg"; exit 2; }
read -r nch nbeam <<<"${sizes[$cfg]}"

# The options leave out the job count, because Verilator runs again whenever
# its command line changes, and the fault campaign builds with other job counts
# than the tests. The C++ build follows separately.
vflags=(--cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style
  --x-assign unique --x-initial unique
  --output-split 20000 --timescale 1ns/1ps +incdir+dv/tb)

# Extra Verilator options from the caller, for example the coverage build, or
# --output-groups 0 so that an object cache can reuse every file a small RTL
# change leaves alone
read -r -a extra <<<"${NBF_TB_VFLAGS:-} ${NBF_VFLAGS:-}"

mkdir -p "$out/$cfg"
verilator "${vflags[@]}" "${extra[@]}" -f rtl/nbf.f -f dv/tb/tb.f --top-module nbf_tb \
  -DNBF_TB_NCH="$nch" -DNBF_TB_NBEAM="$nbeam" -Mdir "$out/$cfg" -o Vnbf_tb \
  >"$out/$cfg/build.log" 2>&1 || { tail -40 "$out/$cfg/build.log"; exit 1; }

# Only the code that runs every cycle is optimized. The run-once code (the
# __Slow files of initial values and coverage points, a quarter of the C++ in
# the test build and almost half in the coverage build) stays at -O0.
make -C "$out/$cfg" -f Vnbf_tb.mk -j "$jobs" OPT_FAST=-O1 OPT_GLOBAL=-O1 >>"$out/$cfg/build.log" 2>&1 ||
  { tail -40 "$out/$cfg/build.log"; exit 1; }
