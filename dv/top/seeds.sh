#!/usr/bin/env bash
# ============================================================================
# seeds.sh : further seeds of the top-level random run
# ============================================================================
# Usage: dv/top/seeds.sh N [first seed]
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
count=${1:?usage: dv/top/seeds.sh N [first seed]}
first=${2:-1000}
out=build/test/top_sys
build=build/test/top_small
sim=$build/obj_dir/sim
timeout_s=${TEST_TIMEOUT:-600}

# The system harness runs in the shared reduced build, selected by +bench.
# Build it once when no simulator is there yet.
mkdir -p "$out"
if [[ ! -x $sim ]]; then
  mkdir -p "$build"
  if ! verilator --binary --timing --assert -Wno-fatal --x-initial unique \
    --x-assign unique -O2 -j 2 --timescale 1ns/1ps --top-module tb_top_small \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
    --Mdir "$build/obj_dir" -o sim -f dv/top/top_small/files.f >"$out/build.log" 2>&1; then
    echo "FAIL build, see $out/build.log"
    exit 1
  fi
fi

# Seeds one after the other, the same pass rule as dv/run_tests.sh
failed=0
for ((seed = first; seed < first + count; seed++)); do
  log=$out/seed_$seed.log
  timeout "$timeout_s" "$sim" +verilator+rand+reset+2 +bench=top_sys +verilator+coverage+file+"$out/seed_$seed.dat" \
    +verilator+seed+"$seed" +test=random +seed="$seed" >"$log" 2>&1
  rc=$?
  if [[ $rc -eq 0 ]] && grep -q "TEST PASSED" "$log" &&
    ! grep -q -E "TEST FAILED|%Error|%Fatal" "$log"; then
    echo "PASS seed $seed"
  else
    echo "FAIL seed $seed (exit $rc, $log)"
    failed=$((failed + 1))
  fi
done
[[ $failed -eq 0 ]]
