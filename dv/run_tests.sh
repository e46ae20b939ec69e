#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : build and run every unit and top-level test
# ============================================================================
# Usage: dv/run_tests.sh [test ...]   (default: every dv/unit/*/ and dv/top/*/)
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
out=build/test
jobs=${JOBS:-$(nproc)}
timeout_s=${TEST_TIMEOUT:-300}
known=dv/known_failures.txt

# Compiler cache shared by every build of this tree and its mutant copies
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
  export CCACHE_BASEDIR=$root
  export CCACHE_NOHASHDIR=1
fi

# One test: build
build_one() {
  local dir=$1 name build_jobs=2
  name=$(basename "$dir")
  # Whole-design builds are the long pole, so they get half the cores
  [[ $dir == dv/top/* && $jobs -gt 4 ]] && build_jobs=$((jobs / 2))
  mkdir -p "$out/$name"
  if verilator --binary --timing --assert -Wno-fatal --x-initial unique \
    --x-assign unique -O2 -j "$build_jobs" --timescale 1ns/1ps --top-module "tb_$name" \
    --Mdir "$out/$name/obj_dir" -o "sim" -f "$dir/files.f" \
    >"$out/$name/build.log" 2>&1; then
    echo ok >"$out/$name/build.status"
  else
    echo failed >"$out/$name/build.status"
  fi
}

# One run: <test dir> <run name> <plusargs...>
run_one() {
  local dir=$1 run=$2 name log rc
  shift 2
  name=$(basename "$dir")
  log="$out/$name/$run.log"
  if [[ $(cat "$out/$name/build.status" 2>/dev/null) != ok ]]; then
    echo "build failed, see $out/$name/build.log" >"$log"
    echo "FAIL $name/$run build" >"$log.result"
    return
  fi
  timeout "$timeout_s" "$out/$name/obj_dir/sim" +verilator+rand+reset+2 "$@" \
    >"$log" 2>&1
  rc=$?
  if [[ $rc -eq 0 ]] && grep -q "TEST PASSED" "$log" &&
    ! grep -q -E "TEST FAILED|%Error|%Fatal" "$log"; then
    echo "PASS $name/$run" >"$log.result"
  elif [[ $rc -eq 124 ]]; then
    echo "FAIL $name/$run timeout" >"$log.result"
  else
    echo "FAIL $name/$run exit $rc" >"$log.result"
  fi
}
export -f build_one run_one
export out timeout_s jobs

# Test selection
dirs=()
if [[ $# -gt 0 ]]; then
  for name in "$@"; do
    for d in dv/unit/"$name" dv/top/"$name"; do
      [[ -f $d/files.f ]] && dirs+=("$d")
    done
  done
else
  for f in dv/top/*/files.f dv/unit/*/files.f; do
    [[ -f $f ]] && dirs+=("$(dirname "$f")")
  done
fi

# Run list: one line per run, "<dir> <run> <plusargs...>"
runlist=$(mktemp)
for d in "${dirs[@]}"; do
  if [[ -f $d/runs ]]; then
    grep -v -E '^\s*(#|$)' "$d/runs" | sed "s|^|$d |" >>"$runlist"
  else
    echo "$d $(basename "$d")" >>"$runlist"
  fi
done
for d in "${dirs[@]}"; do
  rm -f "$out/$(basename "$d")"/*.result
done

# Build and run in parallel
printf '%s\n' "${dirs[@]}" |
  xargs -P "$jobs" -I{} bash -c 'build_one {}'
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <"$runlist"

# Summary
passed=0
failed=0
unknown=0
while read -r dir run _; do
  name=$(basename "$dir")
  result=$(cat "$out/$name/$run.log.result" 2>/dev/null || echo "FAIL $name/$run no result")
  if [[ $result == PASS* ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    reason=$(grep -E "^$name/$run( |$)" "$known" 2>/dev/null | head -1 | cut -d' ' -f2-)
    if [[ -n $reason ]]; then
      echo "$result (known: $reason)"
    else
      echo "$result"
      unknown=$((unknown + 1))
    fi
  fi
done <"$runlist"
rm -f "$runlist"

echo "$passed passed, $failed failed"
[[ $unknown -eq 0 ]]
