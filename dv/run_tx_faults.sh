#!/usr/bin/env bash
# Transmit fault campaign: dv/run_tx_faults.sh <build folder> [run list]
set -euo pipefail

out=${1:?build folder}
list=${2:-dv/tests/tx_fault_campaign.txt}
jobs=${JOBS:-3}
time_limit=${TEST_TIMEOUT:-300}

runs=$(grep -v '^\s*#' "$list" | grep . || true)
[[ -n $runs ]] || { echo "run_tx_faults: $list names no run"; exit 2; }
cfgs=()
grep -q 'cfg=reduced' <<<"$runs" && cfgs+=(reduced)
grep -v 'cfg=' <<<"$runs" | grep -q . && cfgs+=(full)
dv/build_txtb.sh "$out" "${cfgs[@]}"

mkdir -p "$out/faults"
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
  (cd "$out/faults" && timeout "$limit" "../$cfg/Vnbf_txtb" +TEST="$name" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 "${args[@]}") \
    >"$out/faults/${name}_${seed}_${cfg}.log" 2>&1 || true
}
export -f run_one
xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$@"' "$out" "$time_limit" <<<"$runs"

# Counts per run, then the sums. A run with +PLANT carries one wrong expectation and
# must fail with exactly one mismatch, which shows that the comparison is live.
keys=(events damaged flagged clean exact mismatches hangs unexpected_drive)
fail=0
declare -A sum=()
printf '%-6s %-8s' seed cfg
printf ' %9s' "${keys[@]}"
echo
while read -r name seed rest; do
  cfg=full
  [[ $rest =~ cfg=([a-z]+) ]] && cfg=${BASH_REMATCH[1]}
  log="$out/faults/${name}_${seed}_${cfg}.log"
  counts=$(grep -s '^CAMPAIGN ' "$log" || true)
  if [[ $(grep -c . <<<"$counts") -ne 1 ]]; then
    echo "FAIL $name $seed $cfg: no counts in $log"
    fail=1
    continue
  fi
  declare -A v=()
  for field in $counts; do
    [[ $field == *=* ]] && v[${field%%=*}]=${field#*=}
  done
  for key in "${keys[@]}"; do
    [[ ${v[$key]:-} =~ ^[0-9]+$ ]] || { echo "FAIL $name $seed: $key unreadable"; fail=1; continue 2; }
  done
  printf '%-6s %-8s' "$seed" "$cfg"
  for key in "${keys[@]}"; do printf ' %9d' "${v[$key]}"; done
  echo
  if [[ $rest == *+PLANT* ]]; then
    if grep -q '^TEST FAILED' "$log" && [[ ${v[mismatches]} -eq 1 ]]; then
      echo "planted mismatch of seed $seed found"
    else
      echo "FAIL $name $seed: the planted mismatch was not reported exactly once"
      fail=1
    fi
    continue
  fi
  if ! grep -q '^TEST PASSED' "$log" || grep -q '^TEST FAILED' "$log"; then
    echo "FAIL $name $seed $cfg: see $log"
    fail=1
  fi
  if [[ ${v[mismatches]} -ne 0 || ${v[hangs]} -ne 0 || ${v[unexpected_drive]} -ne 0 ||
    ${v[flagged]} -ne ${v[damaged]} || ${v[exact]} -ne ${v[clean]} || ${v[clean]} -eq 0 ]]; then
    echo "FAIL $name $seed $cfg: mismatch, hang, drive from a damaged descriptor or unflagged event"
    fail=1
  fi
  for key in "${keys[@]}"; do sum[$key]=$((${sum[$key]:-0} + ${v[$key]})); done
done <<<"$runs"

printf '%-15s' total
for key in "${keys[@]}"; do printf ' %9d' "${sum[$key]:-0}"; done
echo
[[ ${sum[damaged]:-0} -gt 0 ]] || { echo "FAIL: the campaign damaged no event"; fail=1; }
[[ $fail -eq 0 ]] && echo "transmit fault campaign passed" || echo "transmit fault campaign failed"
exit "$fail"
