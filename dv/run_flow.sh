#!/usr/bin/env bash
# Build the flow testbench once per size and run a test list: dv/run_flow.sh <build folder> <list>
set -euo pipefail

out=${1:?build folder}
list=${2:?test list}
known=${KNOWN:-dv/tests/flow_known_failures.txt}
jobs=${JOBS:-1}
time_limit=${TEST_TIMEOUT:-900}

[[ -f $list ]] || { echo "run_flow: no test list $list"; exit 2; }
tests=$(grep -v '^\s*#' "$list" | grep . || true)
[[ -n $tests ]] || { echo "run_flow: $list names no test"; exit 2; }

# Sizes named in the list
cfgs=()
grep -q 'cfg=reduced' <<<"$tests" && cfgs+=(reduced)
grep -v 'cfg=' <<<"$tests" | grep -q . && cfgs+=(full)

dv/build_flowtb.sh "$out" "${cfgs[@]}"

logs="$out/logs/$(basename "$list" .txt)"
mkdir -p "$logs"
run_one() {
  local logs=$1 limit=$2 name=$3 seed=$4
  shift 4
  local cfg=full args=() plant=0
  for a in "$@"; do
    case $a in
      cfg=*) cfg=${a#cfg=} ;;
      +PLANT) plant=1; args+=("$a") ;;
      +STIM=/*) args+=("$a") ;;
      +STIM=*) args+=("+STIM=$PWD/${a#+STIM=}") ;;
      *) args+=("$a") ;;
    esac
  done
  local log="$logs/${name}_${seed}_${cfg}.log"
  local start=$SECONDS rc=0
  (cd "$logs" && timeout "$limit" "../../$cfg/Vnbf_flowtb" +TEST="$name" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 "${args[@]}") >"$log" 2>&1 || rc=$?
  local took=$((SECONDS - start))
  if [[ $plant -eq 1 ]]; then
    # The planted run carries one wrong expectation and must fail with exactly one mismatch
    if grep -q '^TEST FAILED' "$log" && grep -q '^CAMPAIGN .* mismatches=1 ' "$log"; then
      echo "PASS $name $seed $cfg ${took}s planted mismatch found"
    else
      echo "FAIL $name $seed $cfg ${took}s planted mismatch not reported exactly once, log=$log"
    fi
  elif [[ $rc -eq 0 ]] && grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED' "$log"; then
    echo "PASS $name $seed $cfg ${took}s"
  elif grep -q '^TEST FAILED' "$log"; then
    echo "FAIL $name $seed $cfg ${took}s log=$log"
  else
    echo "BROKEN $name $seed $cfg ${took}s rc=$rc log=$log"
  fi
}
export -f run_one

xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$@"' "$logs" "$time_limit" <<<"$tests" |
  tee "$logs/results.txt"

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
done <"$logs/results.txt"

while IFS=: read -r name _; do
  grep -q "^$name " <<<"$tests" || { echo "known failure $name is not in $list"; fail=$((fail + 1)); }
done < <(grep -v '^\s*#' "$known" 2>/dev/null | grep . || true)

total=$(grep -c . <<<"$tests")
seen=$(grep -c . "$logs/results.txt" || true)
[[ $seen -eq $total ]] || { echo "ran $seen of $total tests"; fail=$((fail + total - seen)); }

# Campaign totals, from one CAMPAIGN line per campaign run
if grep -q '^fault_campaign ' <<<"$tests"; then
  keys=(lines damaged flagged clean exact mismatches hangs dropped)
  declare -A sum=()
  while read -r name seed rest; do
    [[ $name == fault_campaign ]] || continue
    cfg=full
    [[ $rest =~ cfg=([a-z]+) ]] && cfg=${BASH_REMATCH[1]}
    [[ $rest == *+PLANT* ]] && continue
    counts=$(grep -s '^CAMPAIGN ' "$logs/${name}_${seed}_${cfg}.log" || true)
    if [[ $(grep -c . <<<"$counts") -ne 1 ]]; then
      echo "campaign seed $seed $cfg: no counts"
      fail=$((fail + 1))
      continue
    fi
    for field in $counts; do
      [[ $field == *=* ]] || continue
      key=${field%%=*}
      sum[$key]=$((${sum[$key]:-0} + ${field#*=}))
    done
  done <<<"$tests"
  printf 'campaign totals:'
  for key in "${keys[@]}"; do printf ' %s=%d' "$key" "${sum[$key]:-0}"; done
  echo
  if [[ ${sum[mismatches]:-0} -ne 0 || ${sum[hangs]:-0} -ne 0 || ${sum[dropped]:-0} -ne 0 ||
    ${sum[flagged]:-0} -ne ${sum[damaged]:-0} || ${sum[exact]:-0} -ne ${sum[clean]:-0} ||
    ${sum[damaged]:-0} -eq 0 ]]; then
    echo "campaign: a mismatch, hang, dropped beat or unflagged damaged line"
    fail=$((fail + 1))
  fi
fi

echo "known failures: $kfail"
echo "$pass passed, $fail failed"
[[ $fail -eq 0 ]]
