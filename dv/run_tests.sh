#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : build and run every unit and top-level test
# ============================================================================
# Usage: dv/run_tests.sh [test ...]          build and run (default: all)
#        dv/run_tests.sh --list [test ...]   print "<dir> <run>" per run
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
out=build/test
jobs=${JOBS:-$(nproc)}
timeout_s=${TEST_TIMEOUT:-300}
coverage=${COVERAGE:-1}
known=dv/known_failures.txt

# Compiler cache shared by every build of this tree and its mutant copies
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
  export CCACHE_BASEDIR=$root
  export CCACHE_NOHASHDIR=1
fi

# C++ optimization of the generated model. Verilator's default -Os doubles
# the compile time of the few very large units of a top-level build, and the
# -O1 code runs as fast. Slow-path code runs once, so it is not optimized.
cxx_opt=${CXX_OPT:-"OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"}

# One test: build
build_one() {
  local dir=$1 name build_jobs=2 extra=()
  name=$(basename "$dir")
  # Whole-design builds are the long pole, so they get half the cores
  [[ $dir == dv/top/* && $jobs -gt 4 ]] && build_jobs=$((jobs / 2))
  [[ $coverage == 1 ]] && extra+=(--coverage-line --coverage-user)
  mkdir -p "$out/$name"
  TIMEFORMAT="$name build %R s wall, %U s user, %S s system"
  if { time verilator --binary --timing --assert -Wno-fatal --x-initial unique \
    --x-assign unique -O2 -j "$build_jobs" --timescale 1ns/1ps --top-module "tb_$name" \
    "${extra[@]}" -MAKEFLAGS "$cxx_opt" \
    --Mdir "$out/$name/obj_dir" -o "sim" -f "$dir/files.f" \
    >"$out/$name/build.log" 2>&1; } 2>"$out/$name/build.time"; then
    echo ok >"$out/$name/build.status"
  else
    echo failed >"$out/$name/build.status"
  fi
}

# One run: <test dir> <run name> <plusargs...>
run_one() {
  local dir=$1 run=$2 name log rc extra=()
  shift 2
  name=$(basename "$dir")
  log="$out/$name/$run.log"
  rm -f "$out/$name/$run.dat"
  if [[ $(cat "$out/$name/build.status" 2>/dev/null) != ok ]]; then
    echo "build failed, see $out/$name/build.log" >"$log"
    echo "FAIL $name/$run build" >"$log.result"
    return
  fi
  [[ $coverage == 1 ]] && extra+=("+verilator+coverage+file+$out/$name/$run.dat")
  TIMEFORMAT="$name/$run run %R s wall, %U s user, %S s system"
  { time timeout "$timeout_s" "$out/$name/obj_dir/sim" +verilator+rand+reset+2 "${extra[@]}" "$@" \
    >"$log" 2>&1; } 2>"$out/$name/$run.time"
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

# Test selection
list_only=0
if [[ ${1:-} == --list ]]; then
  list_only=1
  shift
fi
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
trap 'rm -f "$runlist"' EXIT
for d in "${dirs[@]}"; do
  if [[ -f $d/runs ]]; then
    grep -v -E '^\s*(#|$)' "$d/runs" | sed "s|^|$d |" >>"$runlist"
  else
    echo "$d $(basename "$d")" >>"$runlist"
  fi
done
if [[ $list_only == 1 ]]; then
  cut -d' ' -f1,2 "$runlist"
  exit 0
fi
for d in "${dirs[@]}"; do
  rm -f "$out/$(basename "$d")"/*.result
done

# Scheduler: a run starts as soon as its own build is done, ahead of any
# build still waiting, so unit runs proceed while the top builds compile
mkdir -p "$out"
for d in "${dirs[@]}"; do
  mkdir -p "$out/$(basename "$d")"
  rm -f "$out/$(basename "$d")/build.status"
done
builds=("${dirs[@]}")
mapfile -t runs <"$runlist"
active=0
while [[ $((${#builds[@]} + ${#runs[@]})) -gt 0 ]]; do
  started=0
  for i in "${!runs[@]}"; do
    read -r -a fields <<<"${runs[$i]}"
    if [[ -f $out/$(basename "${fields[0]}")/build.status ]]; then
      run_one "${fields[@]}" &
      unset 'runs[i]'
      started=1
      break
    fi
  done
  if [[ $started == 0 && ${#builds[@]} -gt 0 ]]; then
    build_one "${builds[0]}" &
    builds=("${builds[@]:1}")
    started=1
  fi
  active=$((active + started))
  if [[ $active -ge $jobs || ($started == 0 && $active -gt 0) ]]; then
    wait -n
    active=$((active - 1))
  elif [[ $started == 0 ]]; then
    break
  fi
done
wait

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

echo "$passed passed, $failed failed"
[[ $unknown -eq 0 ]]
