#!/usr/bin/env bash
# ============================================================================
# run.sh : gate-level system test and reset release from X
# ============================================================================
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
cfg=${NETLIST_CFG:-GSB_CFG_GATE}
out=build/netlist/$cfg
jobs=${NETLIST_JOBS:-2}
delay=${NETLIST_DELAY:-1458}
mem_gb=${NETLIST_MEM_GB:-}
timeout_s=${NETLIST_TIMEOUT:-14400}
lib_dir=build/synth/lib
failed=0

fail() {
  echo "FAIL $*"
  failed=1
}

# ----------------------------------------------------------------------------
# Tools and models
# ----------------------------------------------------------------------------
for tool in yosys verilator iverilog vvp /usr/bin/time; do
  command -v "$tool" >/dev/null || { echo "FAIL $tool not found"; exit 1; }
done
if [[ -z ${FLOW_HOME:-} || ! -d $FLOW_HOME/platforms/asap7/verilog/stdcell ]]; then
  echo "FAIL FLOW_HOME not set or ASAP7 cell models missing"
  exit 1
fi
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
cell_models=("$cells"/*RVT*.v)
[[ ${#cell_models[@]} -eq 5 ]] || { echo "FAIL expected 5 RVT cell models in $cells"; exit 1; }

mkdir -p "$out" "$lib_dir"
for lib in "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_{AO_RVT_SS_nldm_211120.lib.gz,INVBUF_RVT_SS_nldm_220122.lib.gz,OA_RVT_SS_nldm_211120.lib.gz,SEQ_RVT_SS_nldm_220123.lib,SIMPLE_RVT_SS_nldm_211120.lib.gz}; do
  name=$lib_dir/$(basename "$lib" .gz)
  [[ -s $name ]] || { zcat -f "$lib" >"$name.$$" && mv "$name.$$" "$name"; } ||
    { echo "FAIL liberty $lib"; exit 1; }
done

# One measured step: <name> <command...>. The optional memory cap keeps a run
# that outgrows the machine from starving other jobs.
step() {
  local name=$1
  shift
  (
    [[ -n $mem_gb ]] && ulimit -v $((mem_gb * 1024 * 1024))
    exec /usr/bin/time -f "$name %e s wall, %M KB peak" -o "$out/$name.time" \
      timeout "$timeout_s" "$@" >"$out/$name.log" 2>&1
  )
  local rc=$?
  cat "$out/$name.time" 2>/dev/null
  return $rc
}

synth_part() {
  TMPDIR=/tmp NETLIST_PART=$1 NETLIST_DIR=$out NETLIST_LIB_DIR=$lib_dir NETLIST_DELAY=$delay \
    NETLIST_CFG=$cfg step "synth_$2" yosys -q -l "$out/synth_$2.yosys.log" -c syn/netlist.tcl
}

# ----------------------------------------------------------------------------
# Synthesis, one unit per run
# ----------------------------------------------------------------------------
# A netlist newer than every RTL file is kept. After a change to the script,
# remove the output folder.
fresh() {
  [[ -s $1 && -z $(find rtl -newer "$1" -print -quit) ]]
}

SECONDS=0
if ! fresh "$out/units.txt"; then
  synth_part elab elab || { echo "FAIL elaboration, see $out/synth_elab.log"; exit 1; }
fi

names=()
while read -r module name; do
  names+=("$name")
  fresh "$out/$name.v" && continue
  rm -f "$out/$name.v"
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do wait -n; done
  synth_part "$module" "$name" </dev/null &
done <"$out/units.txt"
wait
[[ ${#names[@]} -gt 0 ]] || { echo "FAIL no units found"; exit 1; }
for name in "${names[@]}"; do
  [[ -s $out/$name.v ]] || { echo "FAIL synthesis of $name, see $out/synth_$name.log"; exit 1; }
done
if ! fresh "$out/gsb_top.v"; then
  rm -f "$out/gsb_top.v"
  synth_part top gsb_top || { echo "FAIL synthesis of gsb_top, see $out/synth_gsb_top.log"; exit 1; }
fi

netlist=$out/gsb_top_netlist.v
cat "$out/gsb_top.v" >"$netlist"
for name in "${names[@]}"; do
  cat "$out/$name.v" >>"$netlist"
done

# Top-level cells less the unit instances, plus every unit
total=$(awk '/ cells$/ { print $1; exit }' "$out/stat_gsb_top.txt")
total=$((total - ${#names[@]}))
for name in "${names[@]}"; do
  total=$((total + $(awk '/ cells$/ { print $1; exit }' "$out/stat_$name.txt")))
done
ports=$(grep -c '^gsb_port\$' "$out/units.txt")
echo "netlist $cfg: $total cells in ${#names[@]} units, $ports ports, synthesis $SECONDS s wall"

# ----------------------------------------------------------------------------
# Reset release from X (Icarus)
# ----------------------------------------------------------------------------
# The whole netlist, then the units that drive the watched outputs on their own
reset_check() {
  local scope=$1 order
  shift
  if step "iverilog_$scope" iverilog -g2012 "$@" -o "$out/reset_$scope" -s tb_gate_reset \
    dv/gate/tb_gate_reset.sv "${cell_models[@]}" "$cells/empty.v" \
    rtl/prim/sim/fakeram7_256x256.sv rtl/prim/sim/fakeregfile_128x64.sv; then
    for order in together staggered; do
      step "reset_${scope}_$order" vvp -n "$out/reset_$scope" +order=$order
      grep -E "^(PASS|FAIL|INFO) " "$out/reset_${scope}_$order.log"
      if grep -q "X-START $scope $order PASSED" "$out/reset_${scope}_$order.log" &&
        ! grep -q "^FAIL " "$out/reset_${scope}_$order.log"; then
        echo "PASS netlist reset release, $scope, $order"
      else
        fail "netlist reset release, $scope, $order, see $out/reset_${scope}_$order.log"
      fi
    done
  else
    fail "Icarus build for the $scope reset check, see $out/iverilog_$scope.log"
  fi
}

reset_check top "$netlist"
reset_check units -DGSB_GATE_UNITS -DGSB_GATE_PORTS="$ports" "$out/gsb_control.v" "$out/gsb_dma.v" \
  "$out/gsb_time_base.v" "$out/gsb_port_0.v"

# ----------------------------------------------------------------------------
# System test basic, RTL and netlist (Verilator)
# ----------------------------------------------------------------------------
# The RTL run at the same configuration is the reference. The netlist run
# must pass and report the same checked totals.
sim_flags=(--binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique -O2
  --timescale 1ns/1ps --top-module tb_top_sys -DGSB_TOP_CFG="$cfg" -DGSB_SYS_CFG="$cfg"
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1")
run_args=$(awk '$1 == "basic" { $1 = ""; print }' dv/top/top_sys/runs)

basic_run() {
  local name=$1 sim=$2 dir=$3 rc
  # shellcheck disable=SC2086
  step "$name" "$sim" +verilator+rand+reset+2 ${run_args//build\/test\/top_sys/$dir}
  rc=$?
  if [[ $rc -eq 0 ]] && grep -q "TEST PASSED" "$out/$name.log" &&
    ! grep -q -E "TEST FAILED|%Error|%Fatal" "$out/$name.log"; then
    return 0
  fi
  fail "$name (exit $rc), see $out/$name.log"
  return 1
}

mkdir -p "$out/rtl"
if step rtl_build verilator "${sim_flags[@]}" -j "$jobs" --Mdir "$out/rtl/obj_dir" -o sim \
  -f dv/top/top_sys/files.f; then
  basic_run rtl_basic "$out/rtl/obj_dir/sim" "$out/rtl" && echo "PASS RTL top_sys/basic at $cfg"
else
  fail "Verilator build of the RTL, see $out/rtl_build.log"
fi

# Every unit is verilated and compiled on its own as a hierarchical block.
# The first pass still reads the whole netlist. One job at a time keeps two
# large units from being verilated together.
blocks=$out/hier_blocks.vlt
{
  echo '`verilator_config'
  for name in "${names[@]}"; do
    echo "hier_block -module \"$name\""
  done
} >"$blocks"
if step verilator_build verilator "${sim_flags[@]}" -Wno-lint -Wno-style -Wno-SPECIFYIGN \
  -Wno-TIMESCALEMOD -j 1 --hierarchical --Mdir "$out/obj_dir" -o sim "$blocks" \
  -f dv/gate/gate_sys.f "$netlist" "${cell_models[@]}"; then
  if basic_run basic "$out/obj_dir/sim" "$out"; then
    rtl_sum=$(grep "^checked:" "$out/rtl_basic.log" 2>/dev/null)
    gate_sum=$(grep "^checked:" "$out/basic.log")
    if [[ -n $rtl_sum && $gate_sum == "$rtl_sum" ]]; then
      echo "PASS netlist top_sys/basic, $gate_sum"
    else
      fail "netlist top_sys/basic totals differ from RTL: '$gate_sum' against '$rtl_sum'"
    fi
  fi
else
  fail "Verilator build of the netlist, see $out/verilator_build.log"
fi

[[ $failed -eq 0 ]] && echo "netlist_test passed"
exit $failed
