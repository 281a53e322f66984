#!/usr/bin/env bash
# Accuracy scenario: echoes and tables from the companion, beams from the RTL, PRD per line
set -euo pipefail

out=${1:-build/accuracy}
jobs=${JOBS:-$(nproc)}

dv/build_tb.sh "$out/tb" full
python3 dv/py/accuracy.py prepare "$out"

run_case() {
  local dir=$1 tb=$2
  (cd "$dir" && "$tb" +TEST=case +CASE=. +OUT=rtl.txt +verilator+rand+reset+2 >rtl.log 2>&1) ||
    { echo "RTL run failed: $dir/rtl.log"; return 1; }
}
export -f run_case

tb=$(cd "$out/tb/full" && pwd)/Vnbf_tb
sed "s#^#$out/accuracy/#" "$out/accuracy/cases.txt" |
  xargs -P "$jobs" -I{} bash -c 'run_case "$0" "$1"' {} "$tb"

python3 dv/py/accuracy.py score "$out"
