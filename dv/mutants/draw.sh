#!/usr/bin/env bash
# Draw mutant lines: [MUTANT_BLOCK=rx|tx|flow] dv/mutants/draw.sh [seed [lines per class]]
set -euo pipefail
cd "$(dirname "$0")/../.."

block=${MUTANT_BLOCK:-rx}
mutate=dv/mutants/mutate.py
per_class=${2:-15}

# Units are the module files. The package, the top level, the SRAM wrappers and
# the reset synchronizer carry no logic of their own to mutate, and the sine
# table of the flow block is generated.
case $block in
  rx)
    table=dv/mutants/mutants.tsv
    top_list=dv/tests/top_tests.txt
    prefix=m
    seed=${1:-nagoya}
    mapfile -t files < <(ls rtl/*.sv | grep -vE '/nbf_(tx_.*|flow_.*|sync)\.sv$' |
      grep -vE '/nbf_(pkg|top|sram_1p|sram_2p|rst_sync)\.sv$')
    ;;
  tx)
    table=dv/mutants/tx_mutants.tsv
    top_list=dv/tests/tx_tests.txt
    prefix=t
    seed=${1:-atsuta}
    mapfile -t files < <(ls rtl/nbf_tx_*.sv | grep -vE '/nbf_tx_(pkg|top)\.sv$')
    ;;
  flow)
    table=dv/mutants/flow_mutants.tsv
    top_list=dv/tests/flow_tests.txt
    prefix=f
    seed=${1:-tokoname}
    mapfile -t files < <(ls rtl/nbf_flow_*.sv | grep -vE '/nbf_flow_(pkg|top|sincos)\.sv$')
    ;;
  *)
    echo "unknown block $block, expected rx, tx or flow" >&2
    exit 2
    ;;
esac

# The table is written once. A later draw needs a seed of its own and only
# appends rows with new ids, skipping lines that already have a row.
first_id=1
taken=""
new_table=1
if [[ -f $table ]]; then
  new_table=0
  if [[ $# -eq 0 ]] || grep -q "^# draw seed=$seed " "$table"; then
    echo "$table exists. Give a seed not used before to add rows." >&2
    exit 1
  fi
  last=$(grep -v '^#' "$table" | tail -n +2 | cut -f1 | tr -d "$prefix" | sort -n | tail -1)
  first_id=$((10#${last:-0} + 1))
  taken=$(grep -v '^#' "$table" | tail -n +2 | cut -f3,4)
fi

candidates=$(python3 "$mutate" lines "${files[@]}")
if [[ -n $taken ]]; then
  candidates=$(awk -F'\t' 'NR == FNR { seen[$1 FS $2] = 1; next } !(($2 FS $3) in seen)' \
    <(echo "$taken") <(echo "$candidates"))
fi

drawn=""
for class in control datapath; do
  lines=$(awk -F'\t' -v class="$class" '$4 == class' <<<"$candidates" |
    shuf --random-source=<(yes "$seed-$class") |
    python3 "$mutate" spread "$per_class")
  drawn+=$(sort -t$'\t' -k2,2 -k3,3n <<<"$lines")$'\n'
done

rows=$(python3 "$mutate" pick --seed "$seed" --first-id "$first_id" --top-list "$top_list" \
  --block "$block" <<<"${drawn%$'\n'}")
count=$(grep -c . <<<"$rows")
last_id=$((first_id + count - 1))

{
  if [[ $new_table -eq 1 ]]; then
    echo "# Every row is a deliberate test bug. It is applied only to a copy of the RTL in the"
    echo "# mutant build folder, never to rtl/. A row whose line is rewritten takes the same"
    echo "# fault on the line that now does that job. A row leaves only when it does not build"
    echo "# or its line is gone, and later draws only add rows."
  fi
  printf '# draw seed=%s lines=%d ids=%s%02d-%s%02d\n' "$seed" "$count" "$prefix" "$first_id" \
    "$prefix" "$last_id"
  if [[ $new_table -eq 1 ]]; then
    printf 'id\tunit\tfile\tline\tclass\told\tnew\ttest\n'
  fi
  echo "$rows"
} >>"$table"

echo "added $count rows to $table"
