#!/usr/bin/env bash
# Run mutants against their tests: dv/mutants/run.sh [--ci] [id ...]
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
ci_list=dv/mutants/in_ci.txt
waived=dv/mutants/waived.txt
out=${MUTANT_BUILD:-build/mutants}
jobs=${MUTANT_JOBS:-3}
build_jobs=${JOBS:-2}

# Rows: id unit file line class old new test
declare -A unit_of file_of line_of old_of new_of test_of
order=()
while IFS=$'\t' read -r id unit file line class old new test; do
  [[ $id == \#* || $id == id || -z $id ]] && continue
  unit_of[$id]=$unit file_of[$id]=$file line_of[$id]=$line
  old_of[$id]=$old new_of[$id]=$new test_of[$id]=$test
  order+=("$id")
done <"$table"

# A later test that catches a row, when the drawn one cannot reach its line.
# The table itself is never edited.
retest=dv/mutants/retest.txt
if [[ -f $retest ]]; then
  while read -r id test; do
    [[ -z $id || $id == \#* ]] && continue
    [[ -n ${unit_of[$id]:-} && -n $test ]] || { echo "bad retest row for $id" >&2; exit 2; }
    test_of[$id]=$test
  done <"$retest"
fi

mapfile -t ci_units < <(grep -v '^\s*#' "$ci_list" | grep .)
in_ci() {
  local unit
  for unit in "${ci_units[@]}"; do
    [[ $1 == "$unit" ]] && return 0
  done
  return 1
}

# Waivers: id and a reason, at most two
declare -A reason_of
waivers=0
if [[ -f $waived ]]; then
  while read -r id reason; do
    [[ -z $id || $id == \#* ]] && continue
    [[ -n $reason ]] || { echo "waiver of $id has no reason" >&2; exit 2; }
    reason_of[$id]=$reason
    waivers=$((waivers + 1))
  done <"$waived"
fi
if [[ $waivers -gt 2 ]]; then
  echo "$waivers waivers, at most two are allowed" >&2
  exit 2
fi

# Selection
selected=()
if [[ ${1:-} == --ci ]]; then
  for id in "${order[@]}"; do
    in_ci "${unit_of[$id]}" && selected+=("$id")
  done
elif [[ $# -gt 0 ]]; then
  for id in "$@"; do
    [[ -n ${unit_of[$id]:-} ]] || { echo "no row $id" >&2; exit 2; }
    selected+=("$id")
  done
else
  selected=("${order[@]}")
fi
[[ ${#selected[@]} -gt 0 ]] || { echo "no rows selected" >&2; exit 2; }

# One snapshot of rtl and dv for every copy, so that edits made in the
# working tree during a run cannot mix into it
mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -rf "$out/snapshot"
mkdir -p "$out/snapshot"
cp -r rtl dv "$out/snapshot/"

# Copy of the snapshot, tests and logs inside it
prepare() {
  local dir=$1
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$out/snapshot/rtl" "$out/snapshot/dv" "$dir/"
}

# Run one test in a prepared copy. Prints passed, failed, no-build or time-out
# and leaves the test output in $dir/test.log.
run_test() {
  local dir=$1 test=$2 limit=$3
  local rc=0
  case $test in
    dv/unit/*)
      (cd "$dir" && JOBS=$build_jobs timeout "$limit" "$test" "$dir/build") >"$dir/test.log" 2>&1 || rc=$?
      if [[ $rc -eq 124 ]]; then
        echo time-out
      elif [[ $rc -eq 0 ]]; then
        echo passed
      elif find "$dir/build" -name build.log -exec grep -lE '%Error|error:|\*\*\* .*Error' {} + 2>/dev/null |
        grep -q .; then
        echo no-build
      else
        echo failed
      fi
      ;;
    top:*)
      local name seed cfg=full args=() fields
      IFS=: read -r _ name seed <<<"$test"
      fields=$(awk -v name="$name" -v seed="$seed" '$1 == name && $2 == seed { $1 = $2 = ""; print; exit }' \
        "$dir/dv/tests/top_tests.txt")
      for arg in $fields; do
        case $arg in
          cfg=*) cfg=${arg#cfg=} ;;
          *) args+=("$arg") ;;
        esac
      done
      (cd "$dir" && JOBS=$build_jobs timeout "$limit" dv/build_tb.sh build/top "$cfg") >"$dir/build.log" 2>&1 || rc=$?
      if [[ $rc -eq 124 ]]; then
        echo time-out
        return
      elif [[ $rc -ne 0 ]]; then
        echo no-build
        return
      fi
      mkdir -p "$dir/build/top/logs"
      (cd "$dir/build/top/logs" && timeout "$limit" "../$cfg/Vnbf_tb" +TEST="$name" +SEED="$seed" \
        +verilator+seed+"$seed" +verilator+rand+reset+2 "${args[@]}") >"$dir/test.log" 2>&1 || rc=$?
      if [[ $rc -eq 124 ]]; then
        echo time-out
      elif [[ $rc -eq 0 ]] && grep -q '^TEST PASSED' "$dir/test.log" && ! grep -q '^TEST FAILED' "$dir/test.log"; then
        echo passed
      else
        echo failed
      fi
      ;;
    *)
      echo "unknown test $test" >&2
      echo no-build
      ;;
  esac
}

# Drop generated C++ and objects to save space, logs stay
prune() {
  find "$1/build" \( -name '*.o' -o -name '*.a' -o -name '*.cpp' -o -name '*.h' -o -name '*.gch' -o -name '*.d' \) \
    -delete 2>/dev/null || true
}

test_key() {
  tr '/:.' '___' <<<"$1"
}

# Baseline: every test once on the unmutated snapshot. A test that fails there
# cannot measure a mutant yet.
baseline() {
  local test=$1 dir start verdict
  dir="$out/baseline/$(test_key "$test")"
  prepare "$dir"
  start=$SECONDS
  verdict=$(run_test "$dir" "$test" "${MUTANT_BASELINE_LIMIT:-3600}")
  echo "$verdict $((SECONDS - start))" >"$dir/result"
  prune "$dir"
  echo "baseline $test: $verdict in $((SECONDS - start)) s"
}

mutant() {
  local id=$1 dir base verdict seconds status detail="" start limit logs
  dir="$out/$id"
  base="$out/baseline/$(test_key "${test_of[$id]}")/result"
  start=$SECONDS
  prepare "$dir"
  read -r verdict seconds <"$base"
  if ! python3 dv/mutants/mutate.py apply "$dir/${file_of[$id]}" "${line_of[$id]}" "${old_of[$id]}" \
    "${new_of[$id]}" >/dev/null; then
    status=line-gone
  elif [[ $verdict != passed ]]; then
    status=not-measurable
    detail="baseline $verdict"
  else
    # A wall-clock limit of five baseline runs, at least five minutes
    limit=$((seconds * 5 > 300 ? seconds * 5 : 300))
    case $(run_test "$dir" "${test_of[$id]}" "$limit") in
      failed)
        status=killed
        mapfile -t logs < <(find "$dir/build" -name '*.log' ! -name build.log | sort)
        detail=$(grep -h -m1 -E 'MISMATCH|ERROR|Assertion|watchdog|%Error|TEST FAILED' "$dir/test.log" \
          "${logs[@]}" 2>/dev/null | head -n 1) || true
        [[ -n $detail ]] || detail=$(grep -m1 -E 'FAIL|rc=' "$dir/test.log") || true
        detail=${detail:0:110}
        ;;
      passed) status=survived ;;
      no-build) status=no-build ;;
      *) status=time-out ;;
    esac
  fi
  [[ $status == survived && -n ${reason_of[$id]:-} ]] && detail="waived: ${reason_of[$id]}"
  prune "$dir"
  echo "$status" >"$dir/result"
  printf '%s %-14s %-18s %-26s %4ds %s\n' "$id" "$status" "${unit_of[$id]}:${line_of[$id]}" \
    "${test_of[$id]}" $((SECONDS - start)) "$detail"
}

pool() {
  local item
  for item in "${@:2}"; do
    while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
      wait -n || true
    done
    "$1" "$item" &
  done
  wait
}

mapfile -t tests < <(for id in "${selected[@]}"; do echo "${test_of[$id]}"; done | sort -u)
pool baseline "${tests[@]}"
pool mutant "${selected[@]}"

# Summary
declare -A count=([killed]=0 [survived]=0 [no-build]=0 [time-out]=0 [line-gone]=0 [not-measurable]=0)
bad=0
for id in "${selected[@]}"; do
  status=$(cat "$out/$id/result")
  count[$status]=$((count[$status] + 1))
  if in_ci "${unit_of[$id]}" && [[ $status != killed ]]; then
    [[ $status == survived && -n ${reason_of[$id]:-} ]] || bad=$((bad + 1))
  fi
done
echo "${count[killed]} killed, ${count[survived]} survived, ${count[no-build]} no build, ${count[time-out]} time-out"
if [[ $((count[line-gone] + count[not-measurable])) -gt 0 ]]; then
  echo "${count[line-gone]} line gone, ${count[not-measurable]} not measurable yet"
fi
[[ $bad -eq 0 ]] || { echo "$bad mutant(s) of the CI units not killed"; exit 1; }
