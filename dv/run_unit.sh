#!/usr/bin/env bash
# Run every unit testbench; each folder under dv/unit has its own run.sh
set -euo pipefail

out=${1:-build/unit}
pass=0 fail=0
for dir in dv/unit/*/; do
  unit=$(basename "$dir")
  if "$dir/run.sh" "$out/$unit"; then
    echo "PASS unit $unit"
    pass=$((pass + 1))
  else
    echo "FAIL unit $unit"
    fail=$((fail + 1))
  fi
done
echo "$pass passed, $fail failed"
[[ $fail -eq 0 ]]
