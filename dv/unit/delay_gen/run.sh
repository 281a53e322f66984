#!/usr/bin/env bash
# Build the delay generator unit testbench and run it over fixed seeds
set -euo pipefail
cd "$(dirname "$0")/../../.."

out=${1:?build folder}
seeds=${SEEDS:-"1 2 3 4 5 6 7 8"}
mkdir -p "$out"
out=$(cd "$out" && pwd)

verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
  --timescale 1ns/1ps -j "${JOBS:-8}" -CFLAGS -O1 \
  -f dv/unit/delay_gen/tb.f --top-module tb_delay_gen -Mdir "$out/obj" -o Vtb_delay_gen \
  >"$out/build.log" 2>&1 || { tail -40 "$out/build.log"; exit 1; }

pass=0 fail=0
for seed in $seeds; do
  log="$out/seed_$seed.log"
  rc=0
  (cd "$out" && ./obj/Vtb_delay_gen +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +seed="$seed") >"$log" 2>&1 || rc=$?
  if [[ $rc -eq 0 ]] && grep -q ' passed, 0 failed$' "$log"; then
    pass=$((pass + 1))
    echo "PASS seed $seed: $(grep ' passed, ' "$log")"
  else
    fail=$((fail + 1))
    echo "FAIL seed $seed rc=$rc log=$log"
  fi
done
echo "$pass passed, $fail failed"
[[ $fail -eq 0 ]]
