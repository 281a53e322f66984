#!/usr/bin/env bash
# Nagoya-BF synthesis in the OpenROAD flow and timing of its netlist
# Usage: syn/synth.sh [--sta-only]
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
nch=${NBF_NCH:-64}
nbeam=${NBF_NBEAM:-4}
cores=${NBF_SYN_CORES:-4}
work=${NBF_SYN_WORK:-$root/build/syn}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
nickname=nbf_${nch}x${nbeam}
sta_only=0
if [[ ${1:-} == --sta-only ]]; then
  sta_only=1
fi

# Yosys abc hangs when TERM is unset or TMPDIR is a long path.
export TMPDIR=/tmp
export TERM=${TERM:-dumb}
export PDK_ROOT=${PDK_ROOT:-/opt/pdk}
export FLOW_HOME=$flow_home

flow=(make --no-print-directory -C "$work" -f "$flow_home/Makefile"
  DESIGN_CONFIG="$root/syn/config.mk"
  WORK_HOME="$work"
  NBF_NCH="$nch"
  NBF_NBEAM="$nbeam"
  NUM_CORES="$cores")

results=$work/results/ihp-sg13g2/$nickname/base
reports=$work/reports/ihp-sg13g2/$nickname/base
logs=$work/logs/ihp-sg13g2/$nickname/base
summary=$work/summary_${nickname}.txt
mkdir -p "$work"

# Synthesis
# The flow does not track config.mk or the included headers, so we always
# start clean.
if ((!sta_only)); then
  git -C "$root" rev-parse HEAD >"$work/commit_${nickname}.txt"
  if ! git -C "$root" diff --quiet HEAD -- rtl syn; then
    echo "dirty" >>"$work/commit_${nickname}.txt"
  fi
  "${flow[@]}" clean_synth >/dev/null
  "${flow[@]}" synth
fi

# Run time of the three synthesis steps, from the flow's own logs
synth_seconds=$(awk '/^Elapsed time:/ {
    split($3, field, /[:[]/)
    n = 0
    for (i = 1; i in field && field[i] ~ /^[0-9.]+$/; i++) n = n * 60 + field[i]
    total += n
  } END { printf "%d", total }' "$logs"/1_*.log)

# Static timing
mkdir -p "$reports"
slow_libs=$("${flow[@]}" print-SLOW_LIB_FILES | sed -n 's/^SLOW_LIB_FILES: //p')
fast_libs=$("${flow[@]}" print-FAST_LIB_FILES | sed -n 's/^FAST_LIB_FILES: //p')

NBF_SYN_RESULTS=$results \
  NBF_SYN_SUMMARY=$summary \
  NBF_SYN_CONFIG="NCH=$nch NBEAM=$nbeam" \
  NBF_SYN_SECONDS=$synth_seconds \
  NBF_SYN_SLOW_LIBS=$slow_libs \
  NBF_SYN_FAST_LIBS=$fast_libs \
  openroad -threads "$cores" -no_init -no_splash -exit \
  -log "$reports/sta.log" "$root/syn/sta.tcl" >/dev/null

cp "$summary" "$work/summary.txt"
cat "$summary"
