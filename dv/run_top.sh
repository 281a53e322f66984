#!/usr/bin/env bash
# Build the top-level testbench and run a list of tests in parallel
set -euo pipefail

out=${1:?build folder}
list=${2:?test list}
known=${KNOWN:-dv/tests/known_failures.txt}
jobs=${JOBS:-$(nproc)}

# Configurations named in the list
mapfile -t cfgs < <(grep -v '^\s*#' "$list" | grep -o 'cfg=[a-z]*' | sort -u | cut -d= -f2)
grep -v '^\s*#' "$list" | grep -v 'cfg=' | grep -q . && cfgs+=(full)
mapfile -t cfgs < <(printf '%s\n' "${cfgs[@]}" | sort -u)

JOBS=$jobs dv/build_tb.sh "$out" "${cfgs[@]}"

mkdir -p "$out/logs"
run_one() {
  local out=$1 name=$2 seed=$3
  shift 3
  local cfg=full args=()
  for a in "$@"; do
    case $a in
      cfg=*) cfg=${a#cfg=} ;;
      +CASE=/*) args+=("$a") ;;
      +CASE=*) args+=("+CASE=$PWD/${a#+CASE=}") ;;
      *) args+=("$a") ;;
    esac
  done
  local log="$out/logs/${name}_${seed}.log"
  [[ $cfg == full ]] || log="$out/logs/${name}_${seed}_${cfg}.log"
  if [[ -n ${COVERAGE_DIR:-} ]]; then
    args+=("+verilator+coverage+file+$COVERAGE_DIR/${cfg}_${name}_${seed}.dat")
  fi
  local start=$SECONDS rc=0
  (cd "$out/logs" && "../$cfg/Vnbf_tb" +TEST="$name" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 "${args[@]}") >"$log" 2>&1 || rc=$?
  if [[ $rc -eq 0 ]] && grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED' "$log"; then
    echo "PASS $name $seed $((SECONDS - start))s"
  else
    echo "FAIL $name $seed $((SECONDS - start))s rc=$rc log=$log"
  fi
}
export -f run_one

# Product-size tests first, because they take longest
tests=$(grep -v '^\s*#' "$list" | grep .)
{ grep -v 'cfg=reduced' <<<"$tests" || true; grep 'cfg=reduced' <<<"$tests" || true; } |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$@"' "$out" | tee "$out/results.txt"

pass=0 fail=0 kfail=0
while read -r verdict name seed _; do
  if [[ $verdict == PASS ]]; then
    pass=$((pass + 1))
    grep -qx "$name" "$known" 2>/dev/null && echo "NOTE $name passes but is listed as a known failure"
  elif grep -qx "$name" "$known" 2>/dev/null; then
    kfail=$((kfail + 1))
  else
    fail=$((fail + 1))
  fi
done <"$out/results.txt"

total=$(grep -v '^\s*#' "$list" | grep -c . || true)
seen=$(wc -l <"$out/results.txt")
[[ $seen -eq $total ]] || { echo "ran $seen of $total tests"; fail=$((fail + total - seen)); }
echo "known failures: $kfail"
echo "$pass passed, $fail failed"
[[ $fail -eq 0 ]]
