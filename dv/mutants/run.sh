#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy and run its test
# ============================================================================
# Usage: dv/mutants/run.sh [id ...]   (default: every row of mutants.tsv)
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
table=dv/mutants/mutants.tsv
first_runs=dv/mutants/first_runs.txt
waived=dv/mutants/waived.txt
out=build/mutants

# Mutant builds share the compiler cache of the tree's own test builds
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}

# One test on a mutated copy: <copy> <test>; prints its verdict. The test
# rebuilds only its own build, shared or not, and takes its job slots from the
# pool of the caller.
run_test() {
  local copy=$1 test=$2 log=$1/run.${2//\//.}.log
  local failures
  (cd "$copy" && FIRST_FAILURE=1 dv/run_tests.sh "$test") >"$log" 2>&1
  # A timeout is no kill, only a failure the testbench reports itself. A known
  # failure of the unmutated design is no kill either.
  failures=$(grep -E '^FAIL ' "$log" | grep -v ' (known: ')
  if grep -q -E '^FAIL [^ ]+ build$' <<<"$failures"; then
    echo BUILD-ERROR
  elif grep -q -E '^FAIL [^ ]+ exit ' <<<"$failures"; then
    echo KILLED
  elif grep -q -E '^FAIL [^ ]+ timeout' <<<"$failures"; then
    echo TIMEOUT
  elif [[ -z $failures ]] && tail -n 1 "$log" | grep -q -E '^[0-9]+ passed, [0-9]+ failed$'; then
    echo SURVIVED
  else
    echo NO-RESULT
  fi
}

# One mutant: <id>; prints "<id> <verdict> <deciding test> <seconds> <file:line>"
# A survivor of the named test is run against the unit's added mutant tests
# (dv/unit/<unit>_mut_*), which were written to kill survivors.
run_one() {
  local id=$1 row file line old new test copy current indent start verdict extra
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  IFS=$'\t' read -r _ file line old new test _ <<<"$row"
  test=${test%%/*}
  copy=$out/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv "$copy"/
  [[ -d tests ]] && cp -r tests "$copy"/

  # Edits above a drawn line shift it, so the nearest line with the old text
  # is taken. The line is gone only when no line holds that text.
  current=$(sed -n "${line}p" "$copy/$file")
  if [[ $(echo "$current" | sed 's/^ *//;s/ *$//') != "$old" ]]; then
    line=$(OLD_TEXT="$old" awk -v drawn="$line" '
      { text = $0; sub(/^ +/, "", text); sub(/ +$/, "", text) }
      text == ENVIRON["OLD_TEXT"] {
        distance = (NR > drawn) ? NR - drawn : drawn - NR
        if (best == "" || distance < best) { best = distance; found = NR }
      }
      END { print found }' "$copy/$file")
    if [[ -z $line ]]; then
      echo "$id LINE-GONE $file"
      return
    fi
    current=$(sed -n "${line}p" "$copy/$file")
  fi
  indent=$(echo "$current" | sed 's/[^ ].*//')
  MUTANT_LINE="$indent$new" awk -v n="$line" \
    'NR == n { print ENVIRON["MUTANT_LINE"]; next } { print }' \
    "$copy/$file" >"$copy/$file.new" && mv "$copy/$file.new" "$copy/$file"

  # The run that killed the mutant before goes first and alone, whether of
  # the named test or of an added mutant test of its unit. Anything but a
  # kill or a build error falls back to the whole test, so the verdict is
  # that of the whole test.
  start=$SECONDS
  first=$(awk -v id="$id" '$1 == id { print $2 }' "$first_runs" 2>/dev/null)
  verdict=
  if [[ -n $first && (${first%%/*} == "$test" || ${first%%/*} == "${test%%_*}"_mut_*) ]]; then
    verdict=$(run_test "$copy" "$first")
    if [[ $verdict == KILLED ]]; then
      test=$first
    elif [[ $verdict != BUILD-ERROR ]]; then
      verdict=
    fi
  fi
  [[ -z $verdict ]] && verdict=$(run_test "$copy" "$test")
  if [[ $verdict == SURVIVED ]]; then
    for extra in "$copy"/dv/unit/"${test%%_*}"_mut_*/; do
      [[ -f $extra/files.f ]] || continue
      extra=$(basename "$extra")
      if [[ $(run_test "$copy" "$extra") == KILLED ]]; then
        verdict=KILLED
        test=$extra
        break
      fi
    done
  fi
  echo "$id $verdict $test $((SECONDS - start))s $file:$line"
}
export -f run_test run_one
export table first_runs out

ids=("$@")
if [[ ${#ids[@]} -eq 0 ]]; then
  mapfile -t ids < <(awk -F'\t' '/^M[0-9]+\t/ { print $1 }' "$table")
fi
# Every mutant waits for its job slots, so one is started per slot
jobs=${JOBS:-$(nproc)}
source dv/scripts/slots.sh
slots_open "$jobs" || exit 1
mkdir -p "$out"
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}' | sort >"$out/results.txt"
cat "$out/results.txt"

# Every mutant not killed fails the target unless waived with a reason
unwaived=0
known_survivors=dv/mutants/known_survivors.txt
while read -r id verdict _; do
  if [[ $verdict == SURVIVED ]] && grep -q -E "^$id " "$known_survivors" 2>/dev/null; then
    echo "known survivor $id (listed in $known_survivors)"
  elif [[ $verdict != KILLED ]] && ! grep -q -E "^$id " "$waived" 2>/dev/null; then
    unwaived=$((unwaived + 1))
  fi
done <"$out/results.txt"
killed=$(grep -c ' KILLED ' "$out/results.txt" || true)
echo "$killed killed, $unwaived not killed and not waived, of ${#ids[@]} mutants"
[[ $unwaived -eq 0 ]]
