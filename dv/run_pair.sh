#!/usr/bin/env bash
# Build the pairing testbench and run a test list: dv/run_pair.sh <build folder> <list>
set -euo pipefail

out=${1:?build folder}
list=${2:?test list}
known=${KNOWN:-dv/tests/pair_known_failures.txt}
jobs=${JOBS:-2}
build_jobs=${BUILD_JOBS:-2}
rx_f=${NBF_RTL_F:-rtl/nbf.f}
tx_f=${NBF_TX_RTL_F:-rtl/nbf_tx.f}
time_limit=${TEST_TIMEOUT:-300}

[[ -f $list ]] || { echo "run_pair: no test list $list"; exit 2; }
tests=$(grep -v '^\s*#' "$list" | grep . || true)
[[ -n $tests ]] || { echo "run_pair: $list names no test"; exit 2; }

# Sizes named in the list: the receive block always at 16 channels and 2 beams, the transmit
# block at 16 elements (reduced) or 64 (tx64)
declare -A tx_sizes=([reduced]=16 [tx64]=64)
cfgs=()
grep -v 'cfg=' <<<"$tests" | grep -q . && cfgs+=(reduced)
for cfg in $(grep -o 'cfg=[a-z0-9]*' <<<"$tests" | sort -u | cut -d= -f2); do
  [[ -n ${tx_sizes[$cfg]:-} ]] || { echo "run_pair: unknown size $cfg"; exit 2; }
  [[ " ${cfgs[*]} " == *" $cfg "* ]] || cfgs+=("$cfg")
done

# Both blocks share the common packages and units, which Verilator must see once
mkdir -p "$out"
awk '!seen[$0]++' "$rx_f" "$tx_f" >"$out/rtl.f"
read -r -a extra <<<"${NBF_VFLAGS:-}"
for cfg in "${cfgs[@]}"; do
  mkdir -p "$out/$cfg"
  verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --output-split 20000 --timescale 1ns/1ps "${extra[@]}" \
    -f "$out/rtl.f" -f dv/pair/pair.f --top-module nbf_pair_tb \
    -DNBF_TB_NCH=16 -DNBF_TB_NBEAM=2 -DNBF_PAIR_TX_NCH="${tx_sizes[$cfg]}" \
    -Mdir "$out/$cfg" -o Vnbf_pair_tb >"$out/$cfg/build.log" 2>&1 ||
    { tail -40 "$out/$cfg/build.log"; echo "run_pair: Verilator failed for $cfg"; exit 1; }
  make -C "$out/$cfg" -f Vnbf_pair_tb.mk -j "$build_jobs" OPT_FAST=-O1 OPT_GLOBAL=-O1 \
    >>"$out/$cfg/build.log" 2>&1 ||
    { tail -40 "$out/$cfg/build.log"; echo "run_pair: C++ build failed for $cfg"; exit 1; }
done

mkdir -p "$out/logs"
run_one() {
  local out=$1 limit=$2 name=$3 seed=$4
  shift 4
  local cfg=reduced args=()
  for a in "$@"; do
    case $a in
      cfg=*) cfg=${a#cfg=} ;;
      *) args+=("$a") ;;
    esac
  done
  local log="$out/logs/${name}_${seed}_${cfg}.log"
  local start=$SECONDS rc=0
  # Assertions of the RTL log an error and the run goes on, so that the pairing checks still
  # reach a verdict. Any such error fails the test.
  (cd "$out/logs" && timeout "$limit" "../$cfg/Vnbf_pair_tb" +TEST="$name" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 +verilator+error+limit+1000 "${args[@]}") \
    >"$log" 2>&1 || rc=$?
  local asserts
  asserts=$(grep -c 'Assertion failed in nbf_pair_tb\.u_' "$log" || true)
  if [[ $rc -eq 0 && $asserts -eq 0 ]] && grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED' "$log"; then
    echo "PASS $name $seed $cfg $((SECONDS - start))s"
  elif grep -q '^TEST FAILED' "$log" || grep -q '^TEST PASSED' "$log"; then
    echo "FAIL $name $seed $cfg $((SECONDS - start))s assertions=$asserts log=$log"
  else
    echo "BROKEN $name $seed $cfg $((SECONDS - start))s rc=$rc log=$log"
  fi
}
export -f run_one

xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$@"' "$out" "$time_limit" <<<"$tests" |
  tee "$out/results.txt"

# A known failure must still reach a verdict, and a crash or time-out never counts as one
listed() { grep -v '^\s*#' "$known" 2>/dev/null | grep -q "^$1 $2:"; }
pass=0 fail=0 kfail=0
while read -r verdict name seed _; do
  case $verdict in
    PASS)
      pass=$((pass + 1))
      listed "$name" "$seed" && echo "NOTE $name $seed passes but is listed as a known failure"
      ;;
    FAIL)
      if listed "$name" "$seed"; then kfail=$((kfail + 1)); else fail=$((fail + 1)); fi
      ;;
    *) fail=$((fail + 1)) ;;
  esac
done <"$out/results.txt"

total=$(grep -c . <<<"$tests")
seen=$(wc -l <"$out/results.txt")
[[ $seen -eq $total ]] || { echo "ran $seen of $total tests"; fail=$((fail + total - seen)); }
echo "known failures: $kfail"
echo "$pass passed, $fail failed"
[[ $fail -eq 0 ]]
