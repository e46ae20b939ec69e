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
sim=$out/obj_dir/sim
timeout_s=${TEST_TIMEOUT:-600}

# Build once when no simulator is there yet
if [[ ! -x $sim ]]; then
  mkdir -p "$out"
  if ! verilator --binary --timing --assert -Wno-fatal --x-initial unique \
    --x-assign unique -O2 -j 2 --timescale 1ns/1ps --top-module tb_top_sys \
    --Mdir "$out/obj_dir" -o sim -f dv/top/top_sys/files.f >"$out/build.log" 2>&1; then
    echo "FAIL build, see $out/build.log"
    exit 1
  fi
fi

# Seeds one after the other, the same pass rule as dv/run_tests.sh
failed=0
for ((seed = first; seed < first + count; seed++)); do
  log=$out/seed_$seed.log
  timeout "$timeout_s" "$sim" +verilator+rand+reset+2 +verilator+coverage+file+"$out/seed_$seed.dat" \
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
