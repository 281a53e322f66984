#!/usr/bin/env bash
# Build the receive and processor pairing testbench and run a test list: dv/run_flow_pair.sh <build folder> <list>
set -euo pipefail

out=${1:?build folder}
list=${2:?test list}
known=${KNOWN:-dv/flowpair/known_failures.txt}
jobs=${JOBS:-1}
build_jobs=${BUILD_JOBS:-2}
rx_f=${NBF_RTL_F:-rtl/nbf.f}
flow_f=${NBF_FLOW_RTL_F:-rtl/nbf_flow.f}
time_limit=${TEST_TIMEOUT:-300}

[[ -f $list ]] || { echo "run_flow_pair: no test list $list"; exit 2; }
tests=$(grep -v '^\s*#' "$list" | grep . || true)
[[ -n $tests ]] || { echo "run_flow_pair: $list names no test"; exit 2; }
for f in "$rx_f" "$flow_f"; do
  [[ -f $f ]] || { echo "run_flow_pair: no file list $f"; exit 1; }
done

# Both blocks share the common packages and units, which Verilator must see once
mkdir -p "$out/reduced"
awk '!seen[$0]++' "$rx_f" "$flow_f" >"$out/rtl.f"
read -r -a extra <<<"${NBF_VFLAGS:-}"
verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --output-split 20000 --timescale 1ns/1ps "${extra[@]}" \
  -f "$out/rtl.f" -f dv/flowpair/flowpair.f --top-module nbf_flowpair_tb \
  -DNBF_TB_NCH=16 -DNBF_TB_NBEAM=2 -DNBF_FLOWTB_NBEAM=2 \
  -Mdir "$out/reduced" -o Vnbf_flowpair_tb >"$out/reduced/build.log" 2>&1 ||
  { tail -40 "$out/reduced/build.log"; echo "run_flow_pair: Verilator failed"; exit 1; }
make -C "$out/reduced" -f Vnbf_flowpair_tb.mk -j "$build_jobs" OPT_FAST=-O1 OPT_GLOBAL=-O1 \
  >>"$out/reduced/build.log" 2>&1 ||
  { tail -40 "$out/reduced/build.log"; echo "run_flow_pair: C++ build failed"; exit 1; }

mkdir -p "$out/logs"
run_one() {
  local out=$1 limit=$2 name=$3 seed=$4
  shift 4
  local log="$out/logs/${name}_${seed}.log"
  local start=$SECONDS rc=0
  # Assertions of the RTL log an error and the run goes on, so that the pairing checks still
  # reach a verdict. Any such error fails the test.
  (cd "$out/logs" && timeout "$limit" ../reduced/Vnbf_flowpair_tb +TEST="$name" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 +verilator+error+limit+1000 "$@") >"$log" 2>&1 || rc=$?
  local asserts plant=0
  for a in "$@"; do [[ $a == +PLANT ]] && plant=1; done
  asserts=$(grep -c 'Assertion failed in .*nbf_flowpair_tb\.u_' "$log" || true)
  if [[ $plant -eq 1 ]]; then
    # The planted run carries one wrong line number and one wrong beat, and each check must
    # report exactly its own
    if grep -q '^TEST FAILED' "$log" && grep -q '^PLANT map=1 model=1$' "$log"; then
      echo "PASS $name $seed $((SECONDS - start))s planted mismatches found"
    else
      echo "FAIL $name $seed $((SECONDS - start))s planted mismatches not reported once each, log=$log"
    fi
  elif [[ $rc -eq 0 && $asserts -eq 0 ]] && grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED' "$log"; then
    echo "PASS $name $seed $((SECONDS - start))s"
  elif grep -q '^TEST FAILED' "$log" || grep -q '^TEST PASSED' "$log"; then
    echo "FAIL $name $seed $((SECONDS - start))s assertions=$asserts log=$log"
  else
    echo "BROKEN $name $seed $((SECONDS - start))s rc=$rc log=$log"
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
seen=$(grep -c . "$out/results.txt" || true)
[[ $seen -eq $total ]] || { echo "ran $seen of $total tests"; fail=$((fail + total - seen)); }
echo "known failures: $kfail"
echo "$pass passed, $fail failed"
[[ $fail -eq 0 ]]
