#!/usr/bin/env bash
# Lay out one Nagoya-BF unit in the OpenROAD flow and summarize the result
# Usage: syn/pnr.sh UNIT [FLOW_TARGET]
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
unit=${1:?usage: syn/pnr.sh UNIT [FLOW_TARGET]}
target=${2:-finish}
cores=${NBF_PNR_CORES:-3}
base=${NBF_PNR_WORK:-$root/build/pnr}
work=$base/$unit
flow_home=${FLOW_HOME:-/opt/orfs/flow}

# Yosys abc hangs when TERM is unset or TMPDIR is a long path.
export TMPDIR=/tmp
export TERM=${TERM:-dumb}
export PDK_ROOT=${PDK_ROOT:-/opt/pdk}
export FLOW_HOME=$flow_home

flow=(make --no-print-directory -C "$work" -f "$flow_home/Makefile"
  DESIGN_CONFIG="$root/syn/config.mk"
  WORK_HOME="$work"
  NBF_UNIT="$unit"
  NUM_CORES="$cores")

mkdir -p "$work"
git -C "$root" rev-parse --short HEAD >"$work/commit.txt"
if ! git -C "$root" diff --quiet HEAD -- rtl syn; then
  echo "dirty" >>"$work/commit.txt"
fi

# The flow does not track config.mk or the RTL headers, so every run starts
# from an empty work folder.
"${flow[@]}" clean_all >/dev/null
"${flow[@]}" "$target"

python3 "$root/syn/pnr_report.py" "$base" "$unit"
