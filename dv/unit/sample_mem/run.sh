#!/usr/bin/env bash
# Build and run the sample memory unit testbench: dv/unit/sample_mem/run.sh [build folder]
set -euo pipefail
cd "$(dirname "$0")/../../.."

out=${1:-build/unit/sample_mem}
flist=${FLIST:-dv/unit/sample_mem/sample_mem.f}
jobs=${JOBS:-$(nproc)}

vflags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style
  --x-assign unique --x-initial unique -j "$jobs" -CFLAGS -O1)

# Configurations as NCH NBEAM and the seeds each one runs
declare -A seeds=([4x4]="1 2 3 4" [4x2]="1 2")

fails=0
for cfg in 4x4 4x2; do
  nch=${cfg%x*}
  nbeam=${cfg#*x}
  mkdir -p "$out/$cfg"
  verilator "${vflags[@]}" -f "$flist" --top-module tb_sample_mem \
    -GNCH="$nch" -GNBEAM="$nbeam" -Mdir "$out/$cfg" -o Vtb \
    >"$out/$cfg/build.log" 2>&1 || { tail -40 "$out/$cfg/build.log"; exit 1; }

  for seed in ${seeds[$cfg]}; do
    log="$out/$cfg/seed$seed.log"
    rc=0
    "$out/$cfg/Vtb" +SEED="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1 || rc=$?
    if [[ $rc -eq 0 ]] && grep -q '^TEST PASSED' "$log"; then
      echo "PASS $cfg seed $seed: $(grep -o '[0-9]* passed, [0-9]* failed' "$log")"
    else
      echo "FAIL $cfg seed $seed rc=$rc log=$log"
      grep -m 5 -E 'MISMATCH|Error|Assertion|MISSING|watchdog' "$log" || true
      fails=$((fails + 1))
    fi
  done
done

[[ $fails -eq 0 ]] || { echo "$fails run(s) failed"; exit 1; }
