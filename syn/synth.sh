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
block=${NBF_BLOCK:-rx}
if [[ $block == tx ]]; then
  nickname=nbf_tx_${nch}
  top=nbf_tx_top
  nbeam_label=
elif [[ $block == flow ]]; then
  nickname=nbf_flow_${nbeam}
  top=nbf_flow_top
  nbeam_label=
else
  nickname=nbf_${nch}x${nbeam}
  top=nbf_top
  nbeam_label=" NBEAM=$nbeam"
fi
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
  NBF_BLOCK="$block"
  NUM_CORES="$cores")

results=$work/results/ihp-sg13g2/$nickname/base
joined=$work/results/ihp-sg13g2/$nickname/joined
reports=$work/reports/ihp-sg13g2/$nickname/base
logs=$work/logs/ihp-sg13g2/$nickname/base
summary=$work/summary_${nickname}.txt
mkdir -p "$work"

flow_var() {
  "${flow[@]}" "print-$1" | sed -n "s/^$1: //p"
}

# Leaf modules
# The transmit block and the I/Q and color-flow processor have none, because
# they have few repeated instances.
# Every channel and lane instance of these modules is the same logic, but the
# SystemVerilog frontend names each instance apart, so the flow would map
# each one again. We map each leaf once as its own design, keep it as a black
# box in the top, and join the netlists before timing.
if [[ $block == tx || $block == flow ]]; then
  leaves=()
else
  leaves=(${NBF_SYN_LEAVES-nbf_interp_engine nbf_delay_lane nbf_lane_reader})
fi

# The flow does not track config.mk or the included headers, so every run
# starts clean.
if ((!sta_only)); then
  git -C "$root" rev-parse HEAD >"$work/commit_${nickname}.txt"
  if ! git -C "$root" diff --quiet HEAD -- rtl syn; then
    echo "dirty" >>"$work/commit_${nickname}.txt"
  fi
  start=$SECONDS
  pids=()
  for leaf in "${leaves[@]}"; do
    ("${flow[@]}" NUM_CORES=1 DESIGN_NAME="$leaf" DESIGN_NICKNAME="${nickname}_$leaf" \
      SYNTH_SLANG_ARGS= clean_synth >/dev/null
    "${flow[@]}" NUM_CORES=1 DESIGN_NAME="$leaf" DESIGN_NICKNAME="${nickname}_$leaf" \
      SYNTH_SLANG_ARGS= "$work/results/ihp-sg13g2/${nickname}_$leaf/base/1_2_yosys.v" \
      >"$work/synth_$leaf.log" 2>&1) &
    pids+=($!)
  done
  "${flow[@]}" clean_synth >/dev/null
  "${flow[@]}" SYNTH_BLACKBOXES="${leaves[*]}" "$results/1_2_yosys.v"
  for pid in "${pids[@]}"; do
    wait "$pid" || { echo "leaf synthesis failed, see $work/synth_*.log"; exit 1; }
  done
  echo $((SECONDS - start)) >"$work/seconds_${nickname}.txt"

fi

# One database of the whole netlist for timing
mkdir -p "$joined"
"$root/syn/strip_leaf_params.py" "${leaves[*]}" "$results/1_2_yosys.v" "$joined/$top.v"
netlists=("$joined/$top.v")
for leaf in "${leaves[@]}"; do
  netlists+=("$work/results/ihp-sg13g2/${nickname}_$leaf/base/1_2_yosys.v")
done
cat "${netlists[@]}" >"$joined/${top}_joined.v"
cp "$results/1_2_yosys.sdc" "$joined/1_synth.sdc"
NBF_LINK_LEFS="$(flow_var TECH_LEF) $(flow_var SC_LEF) $(flow_var ADDITIONAL_LEFS)" \
  NBF_LINK_LIBS="$(flow_var SLOW_LIB_FILES)" \
  NBF_LINK_NETLISTS="${netlists[*]}" \
  NBF_LINK_DB="$joined/1_synth.odb" \
  NBF_LINK_TOP="$top" \
  openroad -no_init -no_splash -exit -log "$joined/link.log" "$root/syn/link_leaves.tcl" >/dev/null

# Wall time of the synthesis runs
synth_seconds=$(cat "$work/seconds_${nickname}.txt")

# Static timing
mkdir -p "$reports"
slow_libs=$(flow_var SLOW_LIB_FILES)
fast_libs=$(flow_var FAST_LIB_FILES)

NBF_SDC_SCOPE=block \
  NBF_SYN_RESULTS=$joined \
  NBF_SYN_SUMMARY=$summary \
  NBF_SYN_CONFIG="$top $([[ $block == flow ]] && echo "NBEAM=$nbeam" || echo "NCH=$nch${nbeam_label}")" \
  NBF_SYN_SECONDS=$synth_seconds \
  NBF_SYN_SLOW_LIBS=$slow_libs \
  NBF_SYN_FAST_LIBS=$fast_libs \
  openroad -threads "$cores" -no_init -no_splash -exit \
  -log "$reports/sta.log" "$root/syn/sta.tcl" >/dev/null

cp "$summary" "$work/summary.txt"
cat "$summary"

# Verdict
# Hold is left to the layout, because before clock tree synthesis the clock
# is ideal and hold is not yet repaired.
failing=$(sed -n 's/^Failing setup endpoints *//p' "$summary")
if [[ ! $failing =~ ^[0-9]+$ ]]; then
  echo "no count of failing setup endpoints in $summary"
  exit 1
fi
if ((failing > 0)); then
  echo "$nickname: setup fails at $failing endpoints at the slow corner"
  exit 1
fi
