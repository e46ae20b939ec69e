#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy and run its test
# ============================================================================
# Usage: dv/mutants/run.sh [id ...]   (default: every row of mutants.tsv)
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
table=dv/mutants/mutants.tsv
waived=dv/mutants/waived.txt
out=build/mutants

# One mutant: <id>; prints "<id> <verdict>"
run_one() {
  local id=$1 row file line old new test copy current indent
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  IFS=$'\t' read -r _ file line old new test _ <<<"$row"
  copy=$out/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv "$copy"/
  [[ -d tests ]] && cp -r tests "$copy"/

  current=$(sed -n "${line}p" "$copy/$file")
  if [[ $(echo "$current" | sed 's/^ *//;s/ *$//') != "$old" ]]; then
    echo "$id LINE-GONE $file:$line"
    return
  fi
  indent=$(echo "$current" | sed 's/[^ ].*//')
  MUTANT_LINE="$indent$new" awk -v n="$line" \
    'NR == n { print ENVIRON["MUTANT_LINE"]; next } { print }' \
    "$copy/$file" >"$copy/$file.new" && mv "$copy/$file.new" "$copy/$file"

  (cd "$copy" && JOBS=2 dv/run_tests.sh "${test%%/*}") >"$copy/run.log" 2>&1
  if grep -q failed "$copy/build/test/${test%%/*}/build.status" 2>/dev/null; then
    echo "$id BUILD-ERROR $test"
  elif tail -n 1 "$copy/run.log" | grep -q -E '^[0-9]+ passed, [1-9][0-9]* failed$'; then
    echo "$id KILLED $test"
  elif tail -n 1 "$copy/run.log" | grep -q -E '^[0-9]+ passed, 0 failed$'; then
    echo "$id SURVIVED $test"
  else
    echo "$id BUILD-ERROR $test (no result)"
  fi
}
export -f run_one
export table out

ids=("$@")
if [[ ${#ids[@]} -eq 0 ]]; then
  mapfile -t ids < <(awk -F'\t' '/^M[0-9]+\t/ { print $1 }' "$table")
fi
mkdir -p "$out"
jobs=$(($(nproc) / 2))
[[ $jobs -lt 1 ]] && jobs=1
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}' | sort >"$out/results.txt"
cat "$out/results.txt"

# Survivors fail the target unless waived with a reason
unwaived=0
while read -r id verdict _; do
  if [[ $verdict == SURVIVED ]] && ! grep -q -E "^$id " "$waived" 2>/dev/null; then
    unwaived=$((unwaived + 1))
  fi
done <"$out/results.txt"
killed=$(grep -c ' KILLED ' "$out/results.txt" || true)
echo "$killed killed, $unwaived survived without waiver, of ${#ids[@]} mutants"
[[ $unwaived -eq 0 ]]
