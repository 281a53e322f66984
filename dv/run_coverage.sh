#!/usr/bin/env bash
# Coverage of the RTL over the top-level test list: dv/run_coverage.sh <build folder>
set -euo pipefail
cd "$(dirname "$0")/.."

out=${1:?build folder}
list=${TEST_LIST:-dv/tests/top_tests.txt}
command -v verilator_coverage >/dev/null || { echo "missing tool: verilator_coverage"; exit 1; }

mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -rf "$out/data" "$out/merged.dat" "$out/annotate"
mkdir -p "$out/data"

# Tests
# The coverage build is optimized like the test build. Built at -O0, its
# tests ran about nine times slower in make coverage, which cost far more than
# the optimization takes to compile.
export NBF_TB_VFLAGS="--coverage-line --coverage-user $PWD/dv/coverage/coverage.vlt"
export COVERAGE_DIR="$out/data"
dv/run_top.sh "$out/top" "$list" || { echo "coverage: a test failed"; exit 1; }

# Every passing test must have left its data file
missing=0
while read -r verdict name seed _; do
  [[ $verdict == PASS ]] || continue
  if ! compgen -G "$out/data/*_${name}_${seed}.dat" >/dev/null; then
    echo "coverage: no data from $name $seed"
    missing=$((missing + 1))
  fi
done <"$out/top/results.txt"
[[ $missing -eq 0 ]] || exit 1

# Merge and check
verilator_coverage --write "$out/merged.dat" "$out"/data/*.dat
verilator_coverage --annotate "$out/annotate" "$out/merged.dat" >/dev/null
python3 dv/coverage/check.py "$out/merged.dat" dv/coverage/exclusions.txt
