#!/usr/bin/env bash
# Run mutants against their tests: [MUTANT_BLOCK=rx|tx|flow] dv/mutants/run.sh [id ...]
set -euo pipefail
cd "$(dirname "$0")/../.."

# The transmit and flow blocks keep their own tables and lists and run under
# folders of their own
case ${MUTANT_BLOCK:-rx} in
  rx)
    table=dv/mutants/mutants.tsv
    retest=dv/mutants/retest.txt
    waived=dv/mutants/waived.txt
    equivalent=dv/mutants/equivalent.txt
    out=${MUTANT_BUILD:-build/mutants}
    ;;
  tx)
    table=dv/mutants/tx_mutants.tsv
    retest=dv/mutants/tx_retest.txt
    waived=dv/mutants/tx_waived.txt
    equivalent=dv/mutants/tx_equivalent.txt
    out=${MUTANT_BUILD:-build/mutants}/tx
    ;;
  flow)
    table=dv/mutants/flow_mutants.tsv
    retest=dv/mutants/flow_retest.txt
    waived=dv/mutants/flow_waived.txt
    equivalent=dv/mutants/flow_equivalent.txt
    out=${MUTANT_BUILD:-build/mutants}/flow
    ;;
  *)
    echo "unknown block $MUTANT_BLOCK, expected rx, tx or flow" >&2
    exit 2
    ;;
esac
jobs=${MUTANT_JOBS:-${JOBS:-$(nproc)}}
build_jobs=${MUTANT_BUILD_JOBS:-2}
build_limit=${MUTANT_BUILD_LIMIT:-1800}

# Rows: id unit file line class old new test
declare -A unit_of file_of line_of old_of new_of test_of
order=()
while IFS=$'\t' read -r id unit file line class old new test; do
  [[ $id == \#* || $id == id || -z $id ]] && continue
  unit_of[$id]=$unit file_of[$id]=$file line_of[$id]=$line
  old_of[$id]=$old new_of[$id]=$new test_of[$id]=$test
  order+=("$id")
done <"$table"

# A later catching test replaces the drawn one, so the table keeps the drawn test.
while read -r id test; do
  [[ -z $id || $id == \#* ]] && continue
  [[ -n ${unit_of[$id]:-} && -n $test ]] || { echo "bad retest row for $id" >&2; exit 2; }
  test_of[$id]=$test
done <"$retest"

# Waivers: id and a reason, at most two
declare -A reason_of=()
while read -r id reason; do
  [[ -z $id || $id == \#* ]] && continue
  [[ -n ${unit_of[$id]:-} && -n $reason ]] || { echo "bad waiver row for $id" >&2; exit 2; }
  reason_of[$id]=$reason
done <"$waived"
if [[ ${#reason_of[@]} -gt 2 ]]; then
  echo "${#reason_of[@]} waivers, at most two are allowed" >&2
  exit 2
fi

# Rows proved equivalent: id, then the eqy file that proves it
declare -A proof_of=()
while read -r id proof _; do
  [[ -z $id || $id == \#* ]] && continue
  [[ -n ${unit_of[$id]:-} && -f $proof ]] || { echo "bad equivalence row for $id" >&2; exit 2; }
  [[ -z ${reason_of[$id]:-} ]] || { echo "$id is both waived and proved" >&2; exit 2; }
  proof_of[$id]=$proof
done <"$equivalent"

# Selection
selected=()
if [[ $# -gt 0 ]]; then
  for id in "$@"; do
    [[ -n ${unit_of[$id]:-} ]] || { echo "no row $id" >&2; exit 2; }
    selected+=("$id")
  done
else
  selected=("${order[@]}")
fi

# Tools. A proof that cannot run fails its row, so eqy is only needed for proved rows.
for id in "${selected[@]}"; do
  if [[ -n ${proof_of[$id]:-} ]] && ! command -v eqy >/dev/null; then
    echo "missing tool: eqy, needed for the proof of $id" >&2
    exit 2
  fi
done

# Verilator reuses the unmutated objects through ccache. Without ccache every copy
# compiles from scratch, which is slow but gives the same verdicts.
mkdir -p "$out"
out=$(cd "$out" && pwd)
export NBF_VFLAGS="--output-groups 0" NBF_FLOW_VFLAGS="--output-groups 0"
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=${MUTANT_CCACHE:-$out/ccache} CCACHE_MAXSIZE=8G
else
  echo "note: ccache not found, every mutant copy compiles in full"
fi

# One snapshot of rtl and dv for every copy, so that edits made in the
# working tree during a run cannot mix into it
rm -rf "$out/snapshot"
mkdir -p "$out/snapshot"
cp -r rtl dv "$out/snapshot/"

prepare() {
  local dir=$1
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$out/snapshot/rtl" "$out/snapshot/dv" "$dir/"
}

# Fields of a top-level test: name, seed, configuration and plusargs. Receive
# tests are named top:name:seed, transmit tests tx:name:seed and flow tests
# flow:name:seed.
test_fields() {
  local test=$1 kind name seed fields list=top_tests.txt
  IFS=: read -r kind name seed <<<"$test"
  [[ $kind == tx ]] && list=tx_tests.txt
  [[ $kind == flow ]] && list=flow_tests.txt
  fields=$(awk -v name="$name" -v seed="$seed" '$1 == name && $2 == seed { $1 = $2 = ""; print; exit }' \
    "$out/snapshot/dv/tests/$list")
  echo "$name $seed $fields"
}

test_cfg() {
  local arg cfg=full
  for arg in $(test_fields "$1"); do
    [[ $arg == cfg=* ]] && cfg=${arg#cfg=}
  done
  echo "$cfg"
}

# Build the top-level testbench of a copy. Prints built, no-build or time-out.
build_top() {
  local dir=$1 cfg=$2 rc=0
  (cd "$dir" && JOBS=$3 timeout "$build_limit" dv/build_tb.sh build/top "$cfg") >"$dir/build.log" 2>&1 || rc=$?
  if [[ $rc -eq 124 ]]; then
    echo time-out
  elif [[ $rc -ne 0 || ! -x $dir/build/top/$cfg/Vnbf_tb ]]; then
    echo no-build
  else
    echo built
  fi
}

# Run one test of a built copy. Prints passed, failed, crashed, no-build or
# time-out and leaves the output in the log named.
run_top() {
  local dir=$1 test=$2 limit=$3 log=$4 rc=0 name seed cfg=full args=() arg
  read -r name seed _ <<<"$(test_fields "$test")"
  for arg in $(test_fields "$test" | cut -d' ' -f3-); do
    case $arg in
      cfg=*) cfg=${arg#cfg=} ;;
      *) args+=("$arg") ;;
    esac
  done
  if [[ -z $seed ]]; then
    echo "no line for $test in the test list" >"$log"
    echo no-build
    return
  fi
  mkdir -p "$dir/logs"
  (cd "$dir/logs" && timeout "$limit" "$dir/build/top/$cfg/Vnbf_tb" +TEST="$name" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 "${args[@]}") >"$log" 2>&1 || rc=$?
  if [[ $rc -eq 124 ]]; then
    echo time-out
  elif [[ $rc -eq 0 ]] && grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED' "$log"; then
    echo passed
  elif grep -qE '^TEST FAILED|^ERROR test=|Assertion failed' "$log"; then
    echo failed
  else
    echo crashed
  fi
}

# The transmit runner builds its testbench and runs a list in one call, so a
# copy gets a list of its one test. Prints passed, failed, crashed, no-build or
# time-out and leaves the runner's output in the log named.
run_tx() {
  local dir=$1 test=$2 limit=$3 log=$4 jobs=$5 rc=0 name seed rest
  read -r name seed rest <<<"$(test_fields "$test")"
  if [[ -z $seed ]]; then
    echo "no line for $test in the test list" >"$log"
    echo no-build
    return
  fi
  echo "$name $seed $rest" >"$dir/tx_list.txt"
  (cd "$dir" && KNOWN=/dev/null JOBS=1 BUILD_JOBS=$jobs TEST_TIMEOUT=$limit \
    timeout $((build_limit + limit)) dv/run_tx.sh build/tx "$dir/tx_list.txt") >"$log" 2>&1 || rc=$?
  tx_verdict "$dir/build/tx" "$log" "$rc"
}

tx_verdict() {
  local build=$1 log=$2 rc=$3 result
  result=$(cat "$build/results.txt" 2>/dev/null | head -n 1)
  if grep -q '^run_tx: .* failed' "$log" || [[ -z $result && $rc -ne 124 ]]; then
    echo no-build
  elif [[ -z $result || $result == *rc=124* ]]; then
    echo time-out
  elif [[ $result == PASS* ]]; then
    echo passed
  elif [[ $result == FAIL* ]] || grep -qE '^ERROR test=|Assertion failed' "$build"/logs/*.log 2>/dev/null; then
    echo failed
  else
    echo crashed
  fi
}

# The flow runner works like the transmit one, with its results and logs in a
# folder named after the list
run_flow() {
  local dir=$1 test=$2 limit=$3 log=$4 jobs=$5 rc=0 name seed rest
  read -r name seed rest <<<"$(test_fields "$test")"
  if [[ -z $seed ]]; then
    echo "no line for $test in the test list" >"$log"
    echo no-build
    return
  fi
  echo "$name $seed $rest" >"$dir/flow_list.txt"
  (cd "$dir" && KNOWN=/dev/null JOBS=1 BUILD_JOBS=$jobs TEST_TIMEOUT=$limit \
    timeout $((build_limit + limit)) dv/run_flow.sh build/flow "$dir/flow_list.txt") >"$log" 2>&1 || rc=$?
  flow_verdict "$dir/build/flow" "$log" "$rc"
}

# The flow runner counts a design assertion as a crash, but here it is a kill
flow_verdict() {
  local build=$1 log=$2 rc=$3 result
  result=$(cat "$build/logs/flow_list/results.txt" 2>/dev/null | head -n 1)
  if grep -q '^build_flowtb: .* failed' "$log" || [[ -z $result && $rc -ne 124 ]]; then
    echo no-build
  elif [[ -z $result || $result == *rc=124* ]]; then
    echo time-out
  elif [[ $result == PASS* ]]; then
    echo passed
  elif [[ $result == FAIL* ]] || grep -qE '^ERROR test=|Assertion failed' "$build"/logs/flow_list/*.log 2>/dev/null; then
    echo failed
  else
    echo crashed
  fi
}

# Unit testbenches build and run in one script
run_unit() {
  local dir=$1 test=$2 limit=$3 log=$4 rc=0
  (cd "$dir" && JOBS=$build_jobs timeout "$limit" "$test" "$dir/build") >"$log" 2>&1 || rc=$?
  if [[ $rc -eq 124 ]]; then
    echo time-out
  elif [[ $rc -eq 0 ]]; then
    echo passed
  elif grep -rqE --include=build.log '%Error|error:|\*\*\* .*Error' "$dir/build" 2>/dev/null; then
    echo no-build
  elif grep -q '^FAIL ' "$log" && grep -rqE --include='*.log' --exclude=build.log \
    '^ERROR|MISMATCH|Assertion failed' "$dir/build"; then
    echo failed
  else
    echo crashed
  fi
}

# Drop generated C++ and objects to save space, logs stay
prune() {
  find "$1" \( -name '*.o' -o -name '*.a' -o -name '*.cpp' -o -name '*.h' -o -name '*.gch' -o -name '*.d' \
    -o -name 'V*_tb' -o -name 'V*_txtb' -o -name 'V*_flowtb' -o -name 'Vtb*' \) -type f -delete 2>/dev/null || true
}

test_key() {
  tr '/:.' '___' <<<"$1"
}

# Baselines: the unmutated testbench of each size is built once, which also fills
# the object cache, and every catching test must pass on it. A row of the top
# level builds once the baseline of its size is built, and runs its test once
# the baseline has run that test.
baseline_top() {
  local cfg=$1 dir="$out/baseline/top_$1" start=$SECONDS verdict test
  prepare "$dir"
  verdict=$(build_top "$dir" "$cfg" "$2")
  touch "$out/baseline/built_$cfg"
  echo "baseline build $cfg: $verdict in $((SECONDS - start)) s"
  for test in "${@:3}"; do
    start=$SECONDS
    if [[ $verdict == built ]]; then
      baseline_done "$test" "$(run_top "$dir" "$test" "${MUTANT_BASELINE_LIMIT:-3600}" \
        "$dir/$(test_key "$test").log")" "$start"
    else
      baseline_done "$test" no-build "$start"
    fi
  done
  prune "$dir/build"
}

# A transmit or flow baseline of one size runs all its tests in one call of
# the runner. Its build is done once the runner has made its log folder.
baseline_runner() {
  local kind=$1 cfg=$2 dir="$out/baseline/$1_$2" start=$SECONDS pid rc=0 test name seed verdict seconds
  local results
  prepare "$dir"
  for test in "${@:4}"; do
    test_fields "$test"
  done >"$dir/${kind}_list.txt"
  results=$dir/build/$kind/results.txt
  [[ $kind == flow ]] && results=$dir/build/flow/logs/flow_list/results.txt
  (cd "$dir" && KNOWN=/dev/null JOBS=$jobs BUILD_JOBS=$3 TEST_TIMEOUT=${MUTANT_BASELINE_LIMIT:-3600} \
    "dv/run_$kind.sh" "build/$kind" "$dir/${kind}_list.txt") >"$dir/run.log" 2>&1 &
  pid=$!
  while kill -0 "$pid" 2>/dev/null && [[ ! -d $dir/build/$kind/logs ]]; do
    sleep 2
  done
  touch "$out/baseline/built_${kind}_$cfg"
  echo "baseline build $kind $cfg: done in $((SECONDS - start)) s"
  wait "$pid" || rc=$?
  for test in "${@:4}"; do
    IFS=: read -r _ name seed <<<"$test"
    read -r verdict _ _ _ seconds _ < <(awk -v name="$name" -v seed="$seed" '$2 == name && $3 == seed' \
      "$results" 2>/dev/null) || true
    case ${verdict:-} in
      PASS) verdict=passed ;;
      FAIL) verdict=failed ;;
      BROKEN) verdict=crashed ;;
      *) verdict=no-build seconds=0s ;;
    esac
    echo "$verdict ${seconds%s}" >"$out/baseline/tests/$(test_key "$test").new"
    mv "$out/baseline/tests/$(test_key "$test").new" "$out/baseline/tests/$(test_key "$test")"
    echo "baseline $test: $verdict in ${seconds:-0}"
  done
  prune "$dir/build"
}

baseline_unit() {
  local test=$1 dir start=$SECONDS
  dir="$out/baseline/$(test_key "$test")"
  prepare "$dir"
  baseline_done "$test" "$(run_unit "$dir" "$test" "${MUTANT_BASELINE_LIMIT:-3600}" "$dir/test.log")" "$start"
  prune "$dir/build"
}

baseline_done() {
  local file
  file="$out/baseline/tests/$(test_key "$1")"
  echo "$2 $((SECONDS - $3))" >"$file.new"
  mv "$file.new" "$file"
  echo "baseline $1: $2 in $((SECONDS - $3)) s"
}

wait_for() {
  while [[ ! -f $1 ]]; do
    sleep 2
  done
}

# First line of the logs that names the failure
kill_detail() {
  grep -h -m1 -E 'MISMATCH|^ERROR|Assertion failed|hang:' "$@" 2>/dev/null | head -n 1 | cut -c1-110 || true
}

proof() {
  local id=$1 dir=$2 rc=0
  sed -e "s|@GOLD@|$out/snapshot/rtl|g" -e "s|@GATE@|$dir/rtl|g" "${proof_of[$id]}" >"$dir/proof.eqy"
  (cd "$dir" && timeout "${MUTANT_PROOF_LIMIT:-1200}" eqy -f proof.eqy -d eqy -j "${MUTANT_PROOF_JOBS:-2}") \
    >"$dir/proof.log" 2>&1 || rc=$?
  if [[ $rc -eq 0 ]] && grep -q 'DONE (PASS' "$dir/proof.log"; then
    echo proved
  elif [[ $rc -eq 124 ]]; then
    echo proof-time-out
  else
    echo not-proved
  fi
}

mutant() {
  local id=$1
  local dir="$out/$id" start=$SECONDS test=${test_of[$1]} status detail="" base_verdict base_seconds
  local limit verdict cfg logs
  prepare "$dir"
  if ! python3 dv/mutants/mutate.py apply "$dir/${file_of[$id]}" "${line_of[$id]}" "${old_of[$id]}" \
    "${new_of[$id]}" >"$dir/apply.log" 2>&1; then
    status=line-gone
    detail="no line with the old text in ${file_of[$id]}"
  elif [[ -n ${proof_of[$id]:-} ]]; then
    test="eqy:${proof_of[$id]##*/}"
    status=$(proof "$id" "$dir")
  else
    if [[ $test == top:* ]]; then
      cfg=$(test_cfg "$test")
      wait_for "$out/baseline/built_$cfg"
      verdict=$(build_top "$dir" "$cfg" "${row_build_jobs[$cfg]:-$build_jobs}")
    elif [[ $test == tx:* || $test == flow:* ]]; then
      cfg=$(test_cfg "$test")
      wait_for "$out/baseline/built_${test%%:*}_$cfg"
    fi
    wait_for "$out/baseline/tests/$(test_key "$test")"
    read -r base_verdict base_seconds <"$out/baseline/tests/$(test_key "$test")"
    if [[ $base_verdict != passed ]]; then
      status=not-measurable
      detail="baseline $base_verdict"
    else
      # A wall-clock limit of five baseline runs, at least five minutes
      limit=$((base_seconds * 5 > 300 ? base_seconds * 5 : 300))
      case $test in
        top:*)
          [[ $verdict == built ]] && verdict=$(run_top "$dir" "$test" "$limit" "$dir/test.log")
          ;;
        tx:*)
          verdict=$(run_tx "$dir" "$test" "$limit" "$dir/test.log" "${row_build_jobs[tx_$cfg]:-$build_jobs}")
          ;;
        flow:*)
          verdict=$(run_flow "$dir" "$test" "$limit" "$dir/test.log" "${row_build_jobs[flow_$cfg]:-$build_jobs}")
          ;;
        *) verdict=$(run_unit "$dir" "$test" "$limit" "$dir/test.log") ;;
      esac
      case $verdict in
        failed)
          status=killed
          mapfile -t logs < <(find "$dir/build" -name '*.log' ! -name build.log 2>/dev/null | sort)
          detail=$(kill_detail "${logs[@]}" "$dir/test.log")
          ;;
        passed)
          status=survived
          [[ -n ${reason_of[$id]:-} ]] && status=waived && detail=${reason_of[$id]:0:80}
          ;;
        *)
          status=$verdict
          [[ $verdict == no-build ]] && detail=$(grep -h -m1 '%Error' "$dir/build.log" "$dir/test.log" \
            "$dir"/build/tx/*/build.log "$dir"/build/flow/*/build.log 2>/dev/null | cut -c1-110) || true
          ;;
      esac
    fi
  fi
  prune "$dir/build"
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$status" "${unit_of[$id]}" "$test" $((SECONDS - start)) \
    "$detail" >"$dir/result"
  printf '%s %-14s %-18s %-32s %4ds %s\n' "$id" "$status" "${unit_of[$id]}" "$test" \
    $((SECONDS - start)) "$detail"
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

run_start=$SECONDS

# Proofs need no build and start at once. The other rows start as soon as a slot
# is free and wait there for their baseline. Rows of the full size come first,
# because their copies take longest to build, then the reduced size, then the
# unit tests.
declare -A tests_of_cfg
unit_tests=()
proved_rows=()
declare -A rank_of
for id in "${selected[@]}"; do
  test=${test_of[$id]}
  if [[ -n ${proof_of[$id]:-} ]]; then
    proved_rows+=("$id")
    continue
  fi
  case $test in
    top:*)
      cfg=$(test_cfg "$test")
      tests_of_cfg[$cfg]+="$test"$'\n'
      [[ $cfg == full ]] && rank_of[$id]=0 || rank_of[$id]=1
      ;;
    tx:* | flow:*)
      cfg=$(test_cfg "$test")
      tests_of_cfg[${test%%:*}_$cfg]+="$test"$'\n'
      [[ $cfg == full ]] && rank_of[$id]=0 || rank_of[$id]=1
      ;;
    *)
      unit_tests+=("$test")
      rank_of[$id]=2
      ;;
  esac
done
mapfile -t ranked < <(for id in "${!rank_of[@]}"; do echo "${rank_of[$id]} $id"; done | sort -k1,1n -k2,2 |
  cut -d' ' -f2)

rm -rf "$out/baseline"
mkdir -p "$out/baseline/tests"

if [[ ${#proved_rows[@]} -gt 0 ]]; then
  pool mutant "${proved_rows[@]}" &
fi

# Each baseline build gets half the cores, because the rows wait for them. A
# copy of the full size gets as many, because a row that ties a signal to a
# constant recompiles every file of the copy.
per_build=$((jobs / 2 > 1 ? jobs / 2 : 1))
declare -A row_build_jobs=([full]=$((per_build > build_jobs ? per_build : build_jobs)))
row_build_jobs[tx_full]=${row_build_jobs[full]}
row_build_jobs[flow_full]=${row_build_jobs[full]}
for cfg in "${!tests_of_cfg[@]}"; do
  mapfile -t cfg_tests < <(printf '%s' "${tests_of_cfg[$cfg]}" | sort -u)
  if [[ $cfg == tx_* || $cfg == flow_* ]]; then
    baseline_runner "${cfg%%_*}" "${cfg#*_}" "$per_build" "${cfg_tests[@]}" &
  else
    baseline_top "$cfg" "$per_build" "${cfg_tests[@]}" &
  fi
done
if [[ ${#unit_tests[@]} -gt 0 ]]; then
  mapfile -t unit_tests < <(printf '%s\n' "${unit_tests[@]}" | sort -u)
  (for test in "${unit_tests[@]}"; do baseline_unit "$test"; done) &
fi

# The pool's last wait also collects the baselines and the proofs
[[ ${#ranked[@]} -eq 0 ]] || pool mutant "${ranked[@]}"
wait

# Summary
{
  printf 'id\tverdict\tunit\ttest\tseconds\tdetail\n'
  for id in "${selected[@]}"; do cat "$out/$id/result"; done
} >"$out/summary.tsv"

declare -A count=()
bad=()
for id in "${selected[@]}"; do
  status=$(cut -f2 "$out/$id/result")
  count[$status]=$((${count[$status]:-0} + 1))
  case $status in
    killed | proved | waived) ;;
    *) bad+=("$id $status") ;;
  esac
done
echo "${#selected[@]} rows in $((SECONDS - run_start)) s: ${count[killed]:-0} killed," \
  "${count[proved]:-0} proved equivalent, ${count[waived]:-0} waived"
if [[ ${#bad[@]} -gt 0 ]]; then
  echo "${#bad[@]} row(s) neither killed, proved nor waived:"
  printf '  %s\n' "${bad[@]}"
  exit 1
fi
