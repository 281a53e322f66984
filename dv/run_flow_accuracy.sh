#!/usr/bin/env bash
# Flow accuracy: stimulus and scenario from flow_accuracy.py, output beats from the RTL, figures against double precision
set -euo pipefail

out=${1:-build/flow_accuracy}
time_limit=${TEST_TIMEOUT:-300}

[[ -x dv/build_flowtb.sh ]] || { echo "FAIL dv/build_flowtb.sh missing"; exit 1; }
dv/build_flowtb.sh "$out/tb" full
tb=$(cd "$out/tb/full" && pwd)/Vnbf_flowtb
[[ -x $tb ]] || { echo "FAIL no testbench binary $tb"; exit 1; }

python3 dv/py/flow_accuracy.py prepare "$out"

rm -f "$out/rtl.dump"
rc=0
(cd "$out" && timeout "$time_limit" "$tb" +TEST=file_stim +STIM=flow.stim +DUMP=rtl.dump \
  +verilator+rand+reset+2 >rtl.log 2>&1) || rc=$?
run_ok=1
if [[ $rc -ne 0 ]] || ! grep -q '^TEST PASSED' "$out/rtl.log" || grep -q '^TEST FAILED' "$out/rtl.log"; then
  tail -20 "$out/rtl.log"
  echo "FAIL RTL run (exit $rc), see $out/rtl.log"
  run_ok=0
fi

# Score what was dumped even after a failed run, so its figures are seen
score_ok=1
python3 dv/py/flow_accuracy.py score "$out" || score_ok=0
[[ $run_ok -eq 1 && $score_ok -eq 1 ]]
