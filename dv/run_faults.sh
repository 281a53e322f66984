#!/usr/bin/env bash
# Fault campaign: dv/run_faults.sh <build folder> [run list]
set -euo pipefail

out=${1:?build folder}
list=${2:-dv/tests/fault_campaign.txt}
jobs=${JOBS:-$(nproc)}

mapfile -t cfgs < <(grep -v '^\s*#' "$list" | grep -o 'cfg=[a-z]*' | sort -u | cut -d= -f2)
grep -v '^\s*#' "$list" | grep -v 'cfg=' | grep -q . && cfgs+=(full)
mapfile -t cfgs < <(printf '%s\n' "${cfgs[@]}" | sort -u)
JOBS=$jobs dv/build_tb.sh "$out" "${cfgs[@]}"

mkdir -p "$out/faults"
run_one() {
  local out=$1 name=$2 seed=$3
  shift 3
  local cfg=full args=()
  for a in "$@"; do
    case $a in
      cfg=*) cfg=${a#cfg=} ;;
      *) args+=("$a") ;;
    esac
  done
  local log="$out/faults/${name}_${seed}.log"
  (cd "$out/faults" && timeout 1800 "../$cfg/Vnbf_tb" +TEST="$name" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 "${args[@]}") >"$log" 2>&1 || true
}
export -f run_one
grep -v '^\s*#' "$list" | grep . | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$@"' "$out"

# Counts per run, then the sums. The run with +PLANT carries two wrong expectations and
# must fail with exactly two mismatches, which shows that the scoreboard compares.
fail=0
printf '%-8s %-5s %6s %8s %8s %6s %6s %8s %10s %6s %5s %5s\n' seed cfg lines damaged flagged \
  clean exact beats mismatches hangs late lost
declare -A sum=()
flag_names=(TABLE_CRC TABLE_AXI TABLE_FORMAT TABLE_NOT_READY MISSING_TRIGGER ABORTED EMPTY
  TRUNCATED DELAY_CLAMPED OUTPUT_SAT NO_CHANNELS CHANNEL_SAT CHANNEL_FAULT)
flag_sum=(0 0 0 0 0 0 0 0 0 0 0 0 0)
while read -r name seed rest; do
  cfg=full
  [[ $rest =~ cfg=([a-z]+) ]] && cfg=${BASH_REMATCH[1]}
  log="$out/faults/${name}_${seed}.log"
  counts=$(grep -s '^CAMPAIGN ' "$log" || true)
  flags=$(grep -s '^FLAGS ' "$log" || true)
  if [[ $(grep -c . <<<"$counts") -ne 1 || $(grep -c . <<<"$flags") -ne 1 ]]; then
    echo "FAIL $name $seed: no counts in $log"
    fail=1
    continue
  fi
  declare -A v=()
  for field in $counts; do
    [[ $field == *=* ]] && v[${field%%=*}]=${field#*=}
  done
  for key in lines damaged flagged clean exact beats mismatches hangs late lost; do
    if ! [[ ${v[$key]:-} =~ ^[0-9]+$ ]]; then
      echo "FAIL $name $seed: count $key unreadable in $log"
      fail=1
      continue 2
    fi
  done
  printf '%-8s %-5s %6d %8d %8d %6d %6d %8d %10d %6d %5d %5d\n' "$seed" "$cfg" "${v[lines]}" \
    "${v[damaged]}" "${v[flagged]}" "${v[clean]}" "${v[exact]}" "${v[beats]}" \
    "${v[mismatches]}" "${v[hangs]}" "${v[late]}" "${v[lost]}"
  if [[ $rest == *+PLANT* ]]; then
    if grep -q '^TEST FAILED' "$log" && [[ ${v[mismatches]} -eq 2 ]]; then
      echo "planted mismatches of seed $seed found"
    else
      echo "FAIL $name $seed: the two planted mismatches were not both reported"
      fail=1
    fi
    continue
  fi
  if ! grep -q '^TEST PASSED' "$log" || grep -q '^TEST FAILED' "$log"; then
    echo "FAIL $name $seed: see $log"
    fail=1
  fi
  if [[ ${v[mismatches]} -ne 0 || ${v[hangs]} -ne 0 || ${v[late]} -ne 0 || ${v[lost]} -ne 0 ||
    ${v[flagged]} -ne ${v[damaged]} || ${v[exact]} -ne ${v[clean]} ]]; then
    echo "FAIL $name $seed: mismatch, hang or unflagged line"
    fail=1
  fi
  for key in lines damaged flagged clean exact beats mismatches hangs late lost; do
    sum[$key]=$((${sum[$key]:-0} + ${v[$key]}))
  done
  read -r -a per_flag <<<"${flags#* * * }"
  if [[ ${#per_flag[@]} -ne 13 ]]; then
    echo "FAIL $name $seed: flag counts unreadable in $log"
    fail=1
    continue
  fi
  for f in "${!per_flag[@]}"; do flag_sum[f]=$((flag_sum[f] + per_flag[f])); done
done < <(grep -v '^\s*#' "$list" | grep .)

printf '%-14s %6d %8d %8d %6d %6d %8d %10d %6d %5d %5d\n' total "${sum[lines]:-0}" \
  "${sum[damaged]:-0}" "${sum[flagged]:-0}" "${sum[clean]:-0}" "${sum[exact]:-0}" \
  "${sum[beats]:-0}" "${sum[mismatches]:-0}" "${sum[hangs]:-0}" "${sum[late]:-0}" "${sum[lost]:-0}"
echo "damaged lines per flag:"
for f in "${!flag_names[@]}"; do printf '  %-16s %6d\n' "${flag_names[f]}" "${flag_sum[f]}"; done

# Flags that the campaign's faults must reach
for f in 0 2 3 5 6 11; do
  if [[ ${flag_sum[f]} -eq 0 ]]; then
    echo "FAIL: no line of the campaign had ${flag_names[f]}"
    fail=1
  fi
done
[[ $fail -eq 0 ]] && echo "fault campaign passed" || echo "fault campaign failed"
exit "$fail"
