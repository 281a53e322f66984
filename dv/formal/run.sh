#!/usr/bin/env bash
# Run every SymbiYosys proof in dv/formal: dv/formal/run.sh <build folder> [name ...]
set -euo pipefail
cd "$(dirname "$0")/../.."

out=${1:?build folder}
shift
jobs=${JOBS:-$(nproc)}
command -v sby >/dev/null || { echo "missing tool: sby"; exit 1; }

if [[ $# -gt 0 ]]; then
  proofs=("$@")
else
  mapfile -t proofs < <(ls dv/formal/*.sby | xargs -n1 basename | sed 's/\.sby$//')
fi
[[ ${#proofs[@]} -gt 0 ]] || { echo "no proofs found"; exit 1; }

mkdir -p "$out"
out=$(cd "$out" && pwd)
root=$PWD

# Each proof runs in its own folder, and its verdict is read from the status
# file that sby writes. Anything but PASS, a missing file included, fails.
prove() {
  local root=$1 out=$2 name=$3
  local start=$SECONDS
  rm -rf "$out/$name"
  (cd "$root/dv/formal" && timeout 1800 sby -f -d "$out/$name" "$name.sby") \
    >"$out/$name.log" 2>&1 || true
  local verdict
  verdict=$(cat "$out/$name/status" 2>/dev/null | awk '{print $1}')
  if [[ $verdict == PASS ]]; then
    echo "PASS $name $((SECONDS - start))s"
  else
    echo "FAIL $name ${verdict:-no status} $((SECONDS - start))s log=$out/$name.log"
  fi
}
export -f prove

printf '%s\n' "${proofs[@]}" | xargs -P "$jobs" -I{} bash -c 'prove "$0" "$1" {}' "$root" "$out" |
  tee "$out/results.txt"

# A listed proof that does not pass is counted apart and does not fail the run
known=dv/formal/known_failures.txt
pass=0 fail=0 kfail=0
while read -r verdict name _; do
  if [[ $verdict == PASS ]]; then
    pass=$((pass + 1))
    grep -qx "$name" "$known" && echo "NOTE $name passes but is listed as a known failure"
  elif grep -qx "$name" "$known"; then
    kfail=$((kfail + 1))
  else
    fail=$((fail + 1))
  fi
done <"$out/results.txt"
seen=$(wc -l <"$out/results.txt")
[[ $seen -eq ${#proofs[@]} ]] || { echo "ran $seen of ${#proofs[@]} proofs"; fail=$((fail + ${#proofs[@]} - seen)); }
echo "formal: $pass passed, $kfail known failures, $fail failed"
[[ $fail -eq 0 ]]
