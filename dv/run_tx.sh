#!/usr/bin/env bash
# Build the transmit testbench once per size and run a test list: dv/run_tx.sh <build folder> <list>
set -euo pipefail

out=${1:?build folder}
list=${2:?test list}
known=${KNOWN:-dv/tests/tx_known_failures.txt}
jobs=${JOBS:-3}
time_limit=${TEST_TIMEOUT:-180}

[[ -f $list ]] || { echo "run_tx: no test list $list"; exit 2; }
tests=$(grep -v '^\s*#' "$list" | grep . || true)
[[ -n $tests ]] || { echo "run_tx: $list names no test"; exit 2; }

# Sizes named in the list
cfgs=()
grep -q 'cfg=reduced' <<<"$tests" && cfgs+=(reduced)
grep -v 'cfg=' <<<"$tests" | grep -q . && cfgs+=(full)

dv/build_txtb.sh "$out" "${cfgs[@]}"

mkdir -p "$out/logs"
run_one() {
  local out=$1 limit=$2 name=$3 seed=$4
  shift 4
  local cfg=full args=()
  for a in "$@"; do
    case $a in
      cfg=*) cfg=${a#cfg=} ;;
      *) args+=("$a") ;;
    esac
  done
  local log="$out/logs/${name}_${seed}_${cfg}.log"
  if [[ -n ${COVERAGE_DIR:-} ]]; then
    args+=("+verilator+coverage+file+$COVERAGE_DIR/${cfg}_${name}_${seed}.dat")
  fi
  local start=$SECONDS rc=0
  (cd "$out/logs" && timeout "$limit" "../$cfg/Vnbf_txtb" +TEST="$name" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 "${args[@]}") >"$log" 2>&1 || rc=$?
  if [[ $rc -eq 0 ]] && grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED' "$log"; then
    echo "PASS $name $seed $cfg $((SECONDS - start))s"
  elif grep -q '^TEST FAILED' "$log"; then
    echo "FAIL $name $seed $cfg $((SECONDS - start))s log=$log"
  elif grep -q 'Assertion failed in nbf_txtb\.dut\.' "$log"; then
    echo "FAIL $name $seed $cfg $((SECONDS - start))s design assertion, log=$log"
  else
    echo "BROKEN $name $seed $cfg $((SECONDS - start))s rc=$rc log=$log"
  fi
}
export -f run_one

xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$@"' "$out" "$time_limit" <<<"$tests" |
  tee "$out/results.txt"

# Verdicts. A known failure must still run to a verdict, a crash or time-out never counts.
listed() { grep -v '^\s*#' "$known" 2>/dev/null | grep -q "^$1:"; }
pass=0 fail=0 kfail=0
while read -r verdict name seed cfg _; do
  case $verdict in
    PASS)
      pass=$((pass + 1))
      listed "$name" && echo "NOTE $name passes but is listed as a known failure"
      ;;
    FAIL)
      if listed "$name"; then kfail=$((kfail + 1)); else fail=$((fail + 1)); fi
      ;;
    *) fail=$((fail + 1)) ;;
  esac
done <"$out/results.txt"

while IFS=: read -r name _; do
  grep -q "^$name " <<<"$tests" || { echo "known failure $name is not in $list"; fail=$((fail + 1)); }
done < <(grep -v '^\s*#' "$known" 2>/dev/null | grep . || true)

total=$(grep -c . <<<"$tests")
seen=$(grep -c . "$out/results.txt" || true)
[[ $seen -eq $total ]] || { echo "ran $seen of $total tests"; fail=$((fail + total - seen)); }
echo "known failures: $kfail"
echo "$pass passed, $fail failed"
[[ $fail -eq 0 ]]
