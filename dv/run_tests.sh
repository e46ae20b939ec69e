#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : build and run every unit and top-level test
# ============================================================================
# Usage: dv/run_tests.sh [test ...]          build and run (default: all)
#        dv/run_tests.sh --list [test ...]   print "<dir> <run>" per run
# A test given as <test>/<run> runs that one run only. The tests of
# dv/layout run only when named.
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
out=build/test
jobs=${JOBS:-$(nproc)}
cpu_limit=${TEST_TIMEOUT:-300}
coverage=${COVERAGE:-1}
known=dv/known_failures.txt

# The CPU-time limit stops a run that spins, whatever the load. The
# wall-clock limit only catches a run that sleeps, so it is four times as long.
wall_limit=$((4 * cpu_limit))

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

# shellcheck source=dv/scripts/slots.sh
source dv/scripts/slots.sh
slots_open "$jobs" || exit 1

# ----------------------------------------------------------------------------
# Shared builds
# ----------------------------------------------------------------------------

# A test whose files.f is the single line "-f <dir>/files.f" runs on the
# build of <dir>, whose top module is tb_<dir name>. A build directory
# without a runs file is not a test of its own.
build_dir_of() {
  local dir=$1 lines
  mapfile -t lines < <(grep -v -E '^\s*(//.*)?$' "$dir/files.f")
  if [[ ${#lines[@]} -eq 1 && ${lines[0]} =~ ^-f[[:space:]]+(dv/[^[:space:]]+)/files\.f[[:space:]]*$ ]]; then
    echo "${BASH_REMATCH[1]}"
  else
    echo "$dir"
  fi
}

# The whole-design builds are the long pole, so they get half the cores
build_slots() {
  local slots=1
  if [[ $1 == dv/top/* || $1 == dv/layout/top_* ]]; then
    slots=$((jobs / 2))
    [[ $slots -gt 4 ]] && slots=4
    [[ $slots -lt 1 ]] && slots=1
  fi
  echo "$slots"
}

# ----------------------------------------------------------------------------
# Build and run
# ----------------------------------------------------------------------------

# One build: <build dir> <slots>
build_one() {
  local dir=$1 slots=$2 name extra=()
  name=$(basename "$dir")
  [[ $coverage == 1 ]] && extra+=(--coverage-line --coverage-user dv/coverage.vlt)
  mkdir -p "$out/$name"
  TIMEFORMAT="$name build %R s wall, %U s user, %S s system"
  if { time verilator --binary --timing --assert -Wno-fatal --x-initial unique \
    --x-assign unique -O2 -j "$slots" --timescale 1ns/1ps --top-module "tb_$name" \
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
  local dir=$1 run=$2 name build log rc extra=()
  shift 2
  name=$(basename "$dir")
  build=$(basename "${build_of[$dir]}")
  log="$out/$name/$run.log"
  rm -f "$out/$name/$run.dat"
  if [[ $(cat "$out/$build/build.status" 2>/dev/null) != ok ]]; then
    echo "build failed, see $out/$build/build.log" >"$log"
    echo "FAIL $name/$run build" >"$log.result"
    return
  fi
  [[ $build != "$name" ]] && extra+=("+bench=$name")
  [[ $coverage == 1 ]] && extra+=("+verilator+coverage+file+$out/$name/$run.dat")
  TIMEFORMAT="$name/$run run %R s wall, %U s user, %S s system"
  { time prlimit --cpu="$cpu_limit:$((cpu_limit + 10))" timeout "$wall_limit" \
    "$out/$build/obj_dir/sim" +verilator+rand+reset+2 "${extra[@]}" "$@" \
    >"$log" 2>&1; } 2>"$out/$name/$run.time"
  rc=$?
  if [[ $rc -eq 0 ]] && grep -q "TEST PASSED" "$log" &&
    ! grep -q -E "TEST FAILED|%Error|%Fatal" "$log"; then
    echo "PASS $name/$run" >"$log.result"
  elif [[ $rc -eq 124 ]]; then
    echo "FAIL $name/$run timeout after $wall_limit s wall" >"$log.result"
  elif [[ $rc -eq 152 || $rc -eq 137 ]]; then
    echo "FAIL $name/$run timeout after $cpu_limit s CPU" >"$log.result"
  else
    echo "FAIL $name/$run exit $rc" >"$log.result"
  fi
}

# ----------------------------------------------------------------------------
# Test selection
# ----------------------------------------------------------------------------

list_only=0
if [[ ${1:-} == --list ]]; then
  list_only=1
  shift
fi

declare -A build_of=()
declare -A shared=()
all=()
for f in dv/top/*/files.f dv/unit/*/files.f dv/layout/*/files.f; do
  [[ -f $f ]] || continue
  d=$(dirname "$f")
  [[ $d == dv/layout/* ]] || all+=("$d")
  build_of[$d]=$(build_dir_of "$d")
  [[ ${build_of[$d]} != "$d" ]] && shared[${build_of[$d]}]=1
done
is_test() {
  [[ -f $1/runs || -z ${shared[$1]:-} ]]
}

# A test named whole runs every run, even when a run of it is named too
dirs=()
declare -A only_run=() whole=()
if [[ $# -gt 0 ]]; then
  for name in "$@"; do
    only=
    if [[ $name == */* ]]; then
      only=${name#*/}
      name=${name%%/*}
    fi
    for d in dv/unit/"$name" dv/top/"$name" dv/layout/"$name"; do
      if [[ -f $d/files.f ]] && is_test "$d"; then
        [[ -n ${whole[$d]:-}${only_run[$d]:-} ]] || dirs+=("$d")
        if [[ -n $only ]]; then
          only_run[$d]+=" $only"
        else
          whole[$d]=1
        fi
      fi
    done
  done
  for d in "${!whole[@]}"; do
    unset "only_run[$d]"
  done
else
  for d in "${all[@]}"; do
    is_test "$d" && dirs+=("$d")
  done
fi

# Run list: one line per run, "<dir> <run> <plusargs...>"
runlist=$(mktemp)
trap 'rm -f "$runlist"' EXIT
for d in "${dirs[@]}"; do
  if [[ -f $d/runs ]]; then
    grep -v -E '^\s*(#|$)' "$d/runs" | sed "s|^|$d |" >"$runlist.dir"
  else
    echo "$d $(basename "$d")" >"$runlist.dir"
  fi
  if [[ -n ${only_run[$d]:-} ]]; then
    : >"$runlist.one"
    for run in ${only_run[$d]}; do
      if ! awk -v run="$run" '$2 == run' "$runlist.dir" | grep . >>"$runlist.one"; then
        echo "no run $run in $d"
        rm -f "$runlist.dir" "$runlist.one"
        exit 1
      fi
    done
    sort -u -k2,2 "$runlist.one" >"$runlist.dir"
    rm -f "$runlist.one"
  fi
  cat "$runlist.dir" >>"$runlist"
done
rm -f "$runlist.dir"
if [[ $list_only == 1 ]]; then
  cut -d' ' -f1,2 "$runlist"
  exit 0
fi

# Builds in order of first use, each once
builds=()
declare -A listed=()
for d in "${dirs[@]}"; do
  b=${build_of[$d]}
  if [[ -z ${listed[$b]:-} ]]; then
    builds+=("$b")
    listed[$b]=1
  fi
done

mkdir -p "$out"
for d in "${dirs[@]}"; do
  mkdir -p "$out/$(basename "$d")"
  rm -f "$out/$(basename "$d")"/*.result
done
for b in "${builds[@]}"; do
  mkdir -p "$out/$(basename "$b")"
  rm -f "$out/$(basename "$b")/build.status"
done

# ----------------------------------------------------------------------------
# Scheduler
# ----------------------------------------------------------------------------

# Every build and run holds its slots from the shared pool. A run starts as
# soon as its own build is done, ahead of any build still waiting, so unit
# runs proceed while the top builds compile.
# With FIRST_FAILURE=1 (mutant runs) no run starts once one has failed its
# checks, because the verdict is already decided.
first_failure=${FIRST_FAILURE:-0}
failed_checks() {
  local d result name
  [[ $first_failure == 1 ]] || return 1
  for d in "${dirs[@]}"; do
    for result in "$out/$(basename "$d")"/*.result; do
      [[ -f $result ]] && grep -q -E '^FAIL [^ ]+ exit ' "$result" || continue
      # A known failure fails without the mutant, so it decides nothing
      name=$(awk '{ print $2; exit }' "$result")
      grep -q -E "^$name( |$)" "$known" 2>/dev/null || return 0
    done
  done
  return 1
}

mapfile -t runs <"$runlist"
while [[ $((${#builds[@]} + ${#runs[@]})) -gt 0 ]]; do
  if failed_checks; then
    break
  fi
  slots_take 1 || exit 1
  started=0
  for i in "${!runs[@]}"; do
    read -r -a fields <<<"${runs[$i]}"
    if [[ -f $out/$(basename "${build_of[${fields[0]}]}")/build.status ]]; then
      (
        run_one "${fields[@]}"
        slots_give 1
      ) &
      unset 'runs[i]'
      started=1
      break
    fi
  done
  if [[ $started == 0 && ${#builds[@]} -gt 0 ]]; then
    b=${builds[0]}
    builds=("${builds[@]:1}")
    slots=$(build_slots "$b")
    slots_give 1
    slots_take "$slots" || exit 1
    (
      build_one "$b" "$slots"
      slots_give "$slots"
    ) &
    started=1
  fi
  if [[ $started == 0 ]]; then
    slots_give 1
    wait -n
  fi
done
wait

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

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
