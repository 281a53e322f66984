#!/usr/bin/env bash
# Reference model alone: directed checks, then random clean frames against flow_numpy.py
# Usage: dv/flowtb/model_check.sh <build folder> [seeds]
set -euo pipefail

out=${1:?build folder}
seeds=${2:-20}
mkdir -p "$out/cases"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
  -j "${BUILD_JOBS:-2}" rtl/nbf_flow_pkg.sv +incdir+dv/flowtb dv/flowtb/nbf_flowtb_pkg.sv \
  dv/flowtb/nbf_flowtb_if.sv dv/flowtb/nbf_flow_selftest.sv --top-module nbf_flow_selftest \
  -Mdir "$out" -o Vselftest -CFLAGS -O1 >"$out/build.log" 2>&1 ||
  { tail -30 "$out/build.log"; echo "model_check: build failed"; exit 1; }

"$out/Vselftest" | grep -q '^TEST PASSED' || { "$out/Vselftest"; echo "model_check: directed checks failed"; exit 1; }
fail=0
for seed in $(seq 1 "$seeds"); do
  kinds=(iq flow mixed)
  kind=${kinds[$((seed % 3))]}
  case_base="$out/cases/$kind$seed"
  python3 dv/flowtb/flow_numpy.py gen --seed "$seed" --kind "$kind" "$case_base.stim" "$case_base.expect" >/dev/null
  "$out/Vselftest" +STIM="$case_base.stim" +DUMP="$case_base.model" >"$case_base.log" 2>&1
  if python3 dv/flowtb/flow_numpy.py compare "$case_base.expect" "$case_base.model" >"$case_base.cmp"; then
    echo "PASS $kind $seed $(tail -1 "$case_base.cmp")"
  else
    echo "FAIL $kind $seed"; head -5 "$case_base.cmp"; fail=1
  fi
done
exit $fail
