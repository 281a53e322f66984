#!/usr/bin/env bash
# Coverage of the receive and transmit RTL over their top-level test lists: dv/run_coverage.sh <build folder>
set -euo pipefail
cd "$(dirname "$0")/.."

out=${1:?build folder}
list=${TEST_LIST:-dv/tests/top_tests.txt}
tx_list=${TX_TEST_LIST:-dv/tests/tx_tests.txt}
command -v verilator_coverage >/dev/null || { echo "missing tool: verilator_coverage"; exit 1; }

mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -rf "$out/data" "$out/merged.dat" "$out/annotate" "$out/tx_data" "$out/tx_merged.dat" "$out/tx_annotate"
mkdir -p "$out/data" "$out/tx_data"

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
status=0
python3 dv/coverage/check.py "$out/merged.dat" dv/coverage/exclusions.txt || status=1

# Transmit tests, with the sequencer and fetch properties and the cover points bound in
echo "transmit coverage"
unset NBF_TB_VFLAGS
export NBF_TX_VFLAGS="--coverage-line --coverage-user $PWD/dv/coverage/coverage_tx.vlt -f $PWD/dv/coverage/tx_cover.f"
export COVERAGE_DIR="$out/tx_data"
dv/run_tx.sh "$out/tx" "$tx_list" || { echo "coverage: a transmit test failed"; exit 1; }

missing=0
while read -r verdict name seed cfg _; do
  [[ $verdict == PASS ]] || continue
  if [[ ! -f $out/tx_data/${cfg}_${name}_${seed}.dat ]]; then
    echo "coverage: no data from $name $seed $cfg"
    missing=$((missing + 1))
  fi
done <"$out/tx/results.txt"
[[ $missing -eq 0 ]] || exit 1

verilator_coverage --write "$out/tx_merged.dat" "$out"/tx_data/*.dat
verilator_coverage --annotate "$out/tx_annotate" "$out/tx_merged.dat" >/dev/null
python3 dv/coverage/check.py "$out/tx_merged.dat" dv/coverage/tx_exclusions.txt \
  --files rtl/nbf_tx_ --cover dv/coverage/nbf_tx_cover.sv --per-file || status=1
exit $status
