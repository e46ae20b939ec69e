#!/usr/bin/env bash
# ============================================================================
# run.sh : unit netlists in the RTL top level, reset release from X
# ============================================================================
set -uo pipefail

# The whole script is one group, so bash reads it before running any of it
# and an edit during a long run cannot change the running copy.
{

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
cfg=GSB_CFG_GATE
out=build/netlist
jobs=${NETLIST_JOBS:-2}
delay=${NETLIST_DELAY:-1458}
mem_gb=${NETLIST_MEM_GB:-16}
reset_mem_gb=${NETLIST_RESET_MEM_GB:-14}
timeout_s=${NETLIST_TIMEOUT:-14400}
lib_dir=build/synth/lib
failed=0

# Steps in order: the reset check, then the units, smallest first
all_steps="reset gsb_control gsb_dma gsb_time_base gsb_sample_router gsb_probe_gen gsb_port
  gsb_hist gsb_probe_chk gsb_classifier gsb_correlator"
steps=${NETLIST_STEPS:-$all_steps}

fail() {
  echo "FAIL $*"
  failed=1
}

# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------
# <unit>: <testbench> <configuration> <netlist> <RTL file it replaces>
# The probe and DMA testbenches are written for the reduced configuration
# with eight ports, so their units are synthesized at that size.
declare -A unit_bench unit_cfg unit_netlist unit_rtl
add_unit() {
  unit_bench[$1]=$2
  unit_cfg[$1]=$3
  unit_netlist[$1]=$4
  unit_rtl[$1]=$5
}
add_unit gsb_control       sys   GSB_CFG_GATE  gsb_control       rtl/ctrl/gsb_control.sv
add_unit gsb_time_base     sys   GSB_CFG_GATE  gsb_time_base     rtl/time/gsb_time_base.sv
add_unit gsb_port          sys   GSB_CFG_GATE  gsb_port_0        rtl/port/gsb_port.sv
add_unit gsb_classifier    sys   GSB_CFG_GATE  gsb_classifier    rtl/cls/gsb_classifier.sv
add_unit gsb_correlator    sys   GSB_CFG_GATE  gsb_correlator    rtl/corr/gsb_correlator.sv
add_unit gsb_sample_router sys   GSB_CFG_GATE  gsb_sample_router rtl/router/gsb_sample_router.sv
add_unit gsb_hist          sys   GSB_CFG_GATE  gsb_hist          rtl/hist/gsb_hist.sv
add_unit gsb_probe_gen     probe GSB_CFG_SMALL gsb_probe_gen     rtl/probe/gsb_probe_gen.sv
add_unit gsb_probe_chk     probe GSB_CFG_SMALL gsb_probe_chk     rtl/probe/gsb_probe_chk.sv
add_unit gsb_dma           dma   GSB_CFG_SMALL gsb_dma           rtl/dma/gsb_dma.sv

# <testbench>: top module, run, checked totals (lines of the log compared
# between the RTL and the netlist run)
declare -A bench_top bench_run bench_totals
bench_top[sys]=tb_top_sys
bench_top[probe]=tb_top_small
bench_top[dma]=tb_top_small
bench_run[sys]="dv/top/top_sys/runs basic"
bench_run[probe]="dv/top/top_probe/runs latency"
bench_run[dma]="dv/top/top_dma/runs basic"
bench_totals[sys]='^checked:'
bench_totals[probe]='^(stream [0-9]+|lane [0-9]+ |histogram [0-9]+:|[0-9]+ DMA records checked|worst probe latency)'
bench_totals[dma]='^(ring [0-9]+:|records checked|AXI4: )'

# ----------------------------------------------------------------------------
# Tools and models
# ----------------------------------------------------------------------------
for tool in yosys verilator iverilog vvp timeout /usr/bin/time; do
  command -v "$tool" >/dev/null || { echo "FAIL $tool not found"; exit 1; }
done
if [[ -z ${FLOW_HOME:-} || ! -d $FLOW_HOME/platforms/asap7/verilog/stdcell ]]; then
  echo "FAIL FLOW_HOME not set or ASAP7 cell models missing"
  exit 1
fi
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
cell_models=("$cells"/*RVT*.v)
[[ ${#cell_models[@]} -eq 5 ]] || { echo "FAIL expected 5 RVT cell models in $cells"; exit 1; }
# Verilator takes the combinational models and the project's flop models
comb_models=("$cells"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_*.v)
for model in "${comb_models[@]}"; do
  [[ -f $model ]] || { echo "FAIL cell model $model missing"; exit 1; }
done
for step_name in $steps; do
  [[ $step_name == reset || -n ${unit_bench[$step_name]:-} ]] ||
    { echo "FAIL unknown step $step_name"; exit 1; }
done

mkdir -p "$out" "$lib_dir"
for lib in "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_{AO_RVT_SS_nldm_211120.lib.gz,INVBUF_RVT_SS_nldm_220122.lib.gz,OA_RVT_SS_nldm_211120.lib.gz,SEQ_RVT_SS_nldm_220123.lib,SIMPLE_RVT_SS_nldm_211120.lib.gz}; do
  name=$lib_dir/$(basename "$lib" .gz)
  [[ -s $name ]] || { zcat -f "$lib" >"$name.$$" && mv "$name.$$" "$name"; } ||
    { echo "FAIL liberty $lib"; exit 1; }
done

# One measured step: <folder> <name> <memory cap in GB> <command...>. The cap
# keeps a run that outgrows the machine from starving other jobs.
step() {
  local dir=$1 name=$2 cap=$3
  shift 3
  (
    ulimit -v $((cap * 1024 * 1024))
    exec /usr/bin/time -f "%e %M" -o "$dir/$name.time" \
      timeout "$timeout_s" "$@" >"$dir/$name.log" 2>&1
  )
  local rc=$?
  # A failed command puts its exit status on a line of its own before the figures
  if read -r wall peak_kb < <(tail -n 1 "$dir/$name.time" 2>/dev/null) &&
    [[ $peak_kb =~ ^[0-9]+$ ]]; then
    awk -v name="$name" -v wall="$wall" -v kb="$peak_kb" \
      'BEGIN { printf "%s %s s wall, %.2f GB peak\n", name, wall, kb / 1048576 }'
  else
    echo "$name: no time record, exit $rc"
  fi
  return $rc
}

seconds() { tail -n 1 "$1" 2>/dev/null | awk '{ print $1 }'; }
peak_gb() { tail -n 1 "$1" 2>/dev/null | awk '$2 ~ /^[0-9]+$/ { printf "%.2f", $2 / 1048576 }'; }

# ----------------------------------------------------------------------------
# Synthesis, one unit per Yosys run
# ----------------------------------------------------------------------------
# A netlist newer than every RTL file and than the script is kept.
fresh() {
  [[ -s $1 && -z $(find rtl syn/netlist.tcl -newer "$1" -print -quit) ]]
}

# <configuration> <netlist names...>, with "gsb_top" for the glue
synthesize() {
  local size=$1 dir=$out/$1 module name
  shift
  mkdir -p "$dir"
  if ! fresh "$dir/units.txt"; then
    TMPDIR=/tmp NETLIST_PART=elab NETLIST_DIR=$dir NETLIST_LIB_DIR=$lib_dir NETLIST_DELAY=$delay \
      NETLIST_CFG=$size step "$dir" synth_elab 8 yosys -q -l "$dir/synth_elab.yosys.log" \
      -c syn/netlist.tcl || { echo "FAIL elaboration at $size, see $dir/synth_elab.log"; return 1; }
  fi
  for name in "$@"; do
    fresh "$dir/$name.v" && continue
    rm -f "$dir/$name.v"
    if [[ $name == gsb_top ]]; then
      module=top
    else
      module=$(awk -v name="$name" '$2 == name { print $1 }' "$dir/units.txt")
      [[ -n $module ]] || { echo "FAIL no unit $name at $size"; return 1; }
    fi
    while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do wait -n; done
    TMPDIR=/tmp NETLIST_PART=$module NETLIST_DIR=$dir NETLIST_LIB_DIR=$lib_dir \
      NETLIST_DELAY=$delay NETLIST_CFG=$size step "$dir" "synth_$name" 8 \
      yosys -q -l "$dir/synth_$name.yosys.log" -c syn/netlist.tcl </dev/null &
  done
  wait
  for name in "$@"; do
    [[ -s $dir/$name.v ]] || { echo "FAIL synthesis of $name at $size, see $dir/synth_$name.log"; return 1; }
  done
}

cell_count() { awk '/ cells$/ { print $1; exit }' "$out/$1/stat_$2.txt"; }

SECONDS=0
gate_names=()
small_names=()
for step_name in $steps; do
  if [[ $step_name == reset ]]; then
    gate_names+=(gsb_top)
  elif [[ ${unit_cfg[$step_name]} == GSB_CFG_GATE ]]; then
    gate_names+=("${unit_netlist[$step_name]}")
  else
    small_names+=("${unit_netlist[$step_name]}")
  fi
done
# The whole netlist takes every unit of the gate-level configuration
if [[ " $steps " == *" reset "* ]]; then
  mkdir -p "$out/$cfg"
  fresh "$out/$cfg/units.txt" || synthesize "$cfg" || exit 1
  while read -r _ name; do gate_names+=("$name"); done <"$out/$cfg/units.txt"
fi
if [[ ${#gate_names[@]} -gt 0 ]]; then
  mapfile -t gate_names < <(printf '%s\n' "${gate_names[@]}" | sort -u)
  synthesize "$cfg" "${gate_names[@]}" || exit 1
fi
if [[ ${#small_names[@]} -gt 0 ]]; then
  synthesize GSB_CFG_SMALL "${small_names[@]}" || exit 1
fi
echo "synthesis $SECONDS s wall"

# ----------------------------------------------------------------------------
# Reset release from X on the whole netlist (Icarus)
# ----------------------------------------------------------------------------
# The whole netlist, then the units that drive the watched outputs on their own
reset_check() {
  local dir=$out/$cfg scope=$1 order
  shift
  if step "$dir" "iverilog_$scope" "$reset_mem_gb" iverilog -g2012 "$@" -o "$dir/reset_$scope" \
    -s tb_gate_reset dv/gate/tb_gate_reset.sv "${cell_models[@]}" "$cells/empty.v" \
    rtl/prim/sim/fakeram7_64x256.sv rtl/prim/sim/fakeram7_256x256.sv \
    rtl/prim/sim/fakeregfile_128x64.sv; then
    for order in together staggered; do
      step "$dir" "reset_${scope}_$order" "$reset_mem_gb" vvp -n "$dir/reset_$scope" +order=$order
      grep -E "^(PASS|FAIL|INFO) " "$dir/reset_${scope}_$order.log"
      if grep -q "X-START $scope $order PASSED" "$dir/reset_${scope}_$order.log" &&
        ! grep -q "^FAIL " "$dir/reset_${scope}_$order.log"; then
        echo "PASS netlist reset release, $scope, $order"
      else
        fail "netlist reset release, $scope, $order, see $dir/reset_${scope}_$order.log"
      fi
    done
  else
    fail "Icarus build for the $scope reset check, see $dir/iverilog_$scope.log"
  fi
}

if [[ " $steps " == *" reset "* ]]; then
  dir=$out/$cfg
  names=()
  while read -r _ name; do names+=("$name"); done <"$dir/units.txt"
  netlist=$dir/gsb_top_netlist.v
  cat "$dir/gsb_top.v" >"$netlist"
  for name in "${names[@]}"; do
    cat "$dir/$name.v" >>"$netlist"
  done
  total=$(($(cell_count "$cfg" gsb_top) - ${#names[@]}))
  for name in "${names[@]}"; do
    total=$((total + $(cell_count "$cfg" "$name")))
  done
  ports=$(grep -c '^gsb_port\$' "$dir/units.txt")
  echo "netlist $cfg: $total cells in ${#names[@]} units, $ports ports"
  reset_check top "$netlist"
  reset_check units -DGSB_GATE_UNITS -DGSB_GATE_PORTS="$ports" "$dir/gsb_control.v" \
    "$dir/gsb_dma.v" "$dir/gsb_time_base.v" "$dir/gsb_port_0.v"
fi

# ----------------------------------------------------------------------------
# One unit netlist in the RTL top level (Verilator)
# ----------------------------------------------------------------------------
sim_flags=(--binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique -O2
  --timescale 1ns/1ps -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1")
netlist_flags=(-Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD)

# Files of a list, nested lists expanded
expand_list() {
  local line
  while read -r line; do
    line=${line%%//*}
    line=${line//[[:space:]]/}
    case $line in
      '') ;;
      -f*) expand_list "${line#-f}" ;;
      *) echo "$line" ;;
    esac
  done <"$1"
}

# Testbench sources of each bench, after the design
bench_files() {
  echo "+incdir+dv/top/env"
  printf '%s\n' dv/top/env/gsb_tb_if.sv dv/top/env/gsb_io_if.sv dv/top/env/gsb_tb_pkg.sv \
    dv/top/env/gsb_tb_io_pkg.sv dv/top/env/gsb_regs_pkg.sv dv/top/env/gsb_top_env_pkg.sv \
    dv/top/env/gsb_regmap.c
  case $1 in
    sys) printf '%s\n' dv/top/env/gsb_tb_harness.sv dv/top/top_sys/tb_top_sys.sv ;;
    probe | dma)
      printf '%s\n' +define+GSB_SHARED_DUT dv/top/env/gsb_tb_harness.sv \
        dv/top/top_probe/tb_top_probe.sv dv/top/top_dma/tb_top_dma.sv dv/top/top_small/tb_top_small.sv
      ;;
  esac
}

# Run arguments of <runs file> <run>, with its output paths moved to <folder>
run_args() {
  awk -v run="$2" '$1 == run { $1 = ""; print }' "$1" | sed "s|build/test/[a-z_]*|$3|g"
}

# <folder> <name> <testbench> <simulation>: one run, passed or failed
bench_run() {
  local dir=$1 name=$2 bench=$3 sim=$4 runs run args rc
  read -r runs run <<<"${bench_run[$bench]}"
  args=$(run_args "$runs" "$run" "$dir")
  [[ $bench != sys ]] && args+=" +bench=top_$bench"
  [[ -n $args ]] || { fail "no run $run in $runs"; return 1; }
  # shellcheck disable=SC2086
  step "$dir" "$name" "$mem_gb" "$sim" +verilator+rand+reset+2 $args
  rc=$?
  if [[ $rc -eq 0 ]] && grep -q "TEST PASSED" "$dir/$name.log" &&
    ! grep -q -E "TEST FAILED|%Error|%Fatal" "$dir/$name.log"; then
    return 0
  fi
  return 1
}

# RTL reference of one testbench: checked totals in <folder>/totals.txt
rtl_reference() {
  local bench=$1 size=$2 dir=$out/rtl_$1
  [[ -s $dir/totals.txt ]] && return 0
  mkdir -p "$dir"
  { expand_list rtl/gsb.f; bench_files "$bench"; } >"$dir/files.f"
  if ! step "$dir" build "$mem_gb" verilator "${sim_flags[@]}" -j "$jobs" --Mdir "$dir/obj_dir" \
    -o sim --top-module "${bench_top[$bench]}" -DGSB_TOP_CFG="$size" -DGSB_SYS_CFG="$size" \
    -f "$dir/files.f"; then
    fail "Verilator build of the RTL $bench testbench, see $dir/build.log"
    return 1
  fi
  if ! bench_run "$dir" run "$bench" "$dir/obj_dir/sim"; then
    fail "RTL ${bench_run[$bench]#* } run of the $bench testbench at $size, see $dir/run.log"
    return 1
  fi
  grep -E "${bench_totals[$bench]}" "$dir/run.log" >"$dir/totals.tmp"
  if [[ ! -s $dir/totals.tmp ]]; then
    fail "RTL $bench run printed no checked totals, see $dir/run.log"
    return 1
  fi
  mv "$dir/totals.tmp" "$dir/totals.txt"
  echo "PASS RTL $bench ${bench_run[$bench]#* } at $size"
}

# Result row of a unit, also kept in its folder: unit, cells, build seconds
# and GB, run seconds and GB, result
row() {
  printf '%-18s %9s %7s %6s %7s %6s  %s\n' "$@" | tee "$out/$1/result.txt"
}

unit_test() {
  local unit=$1 bench=${unit_bench[$1]} size=${unit_cfg[$1]} name=${unit_netlist[$1]}
  local dir=$out/$1 cells define
  cells=$(cell_count "$size" "$name")
  mkdir -p "$dir"
  rm -f "$dir"/*.time "$dir"/*.log
  if ! rtl_reference "$bench" "$size"; then
    row "$unit" "$cells" - - - - "not run: no RTL reference"
    return
  fi

  # The netlist takes the name the shell instantiates, and port 0 keeps the
  # RTL of the other ports under a name of its own.
  sed -E "s/^module $name\(/module ${unit}_netlist(/" "$out/$size/$name.v" >"$dir/netlist.v"
  define=GSB_NETLIST_$(tr '[:lower:]' '[:upper:]' <<<"${unit#gsb_}")
  {
    echo "+define+$define"
    expand_list rtl/gsb.f | grep -v -x "${unit_rtl[$unit]}"
    if [[ $unit == gsb_port ]]; then
      sed -E 's/^module gsb_port$/module gsb_port_rtl/' rtl/port/gsb_port.sv >"$dir/gsb_port_rtl.sv"
      echo "$dir/gsb_port_rtl.sv"
    fi
    echo "dv/gate/shell/$unit.sv"
    echo "rtl/prim/sim/fakeram7_64x256.sv"
    echo "rtl/prim/sim/fakeram7_256x256.sv"
    echo "rtl/prim/sim/fakeregfile_128x64.sv"
    echo "$dir/netlist.v"
    printf '%s\n' "${comb_models[@]}" dv/gate/asap7_flops.sv
    bench_files "$bench"
  } >"$dir/files.f"

  if ! step "$dir" build "$mem_gb" verilator "${sim_flags[@]}" "${netlist_flags[@]}" -j "$jobs" \
    --Mdir "$dir/obj_dir" -o sim --top-module "${bench_top[$bench]}" -DGSB_TOP_CFG="$size" \
    -DGSB_SYS_CFG="$size" -DGSB_NETLIST_CFG="$size" -f "$dir/files.f"; then
    fail "$unit: Verilator build, see $dir/build.log"
    row "$unit" "$cells" "$(seconds "$dir/build.time")" "$(peak_gb "$dir/build.time")" - - \
      "build failed"
    return
  fi
  if ! bench_run "$dir" run "$bench" "$dir/obj_dir/sim"; then
    fail "$unit: ${bench_run[$bench]#* } run, see $dir/run.log"
    row "$unit" "$cells" "$(seconds "$dir/build.time")" "$(peak_gb "$dir/build.time")" \
      "$(seconds "$dir/run.time")" "$(peak_gb "$dir/run.time")" "run failed"
    return
  fi
  grep -E "${bench_totals[$bench]}" "$dir/run.log" >"$dir/totals.txt"
  if cmp -s "$dir/totals.txt" "$out/rtl_$bench/totals.txt"; then
    echo "PASS $unit netlist, ${bench_run[$bench]#* } totals equal to RTL"
    row "$unit" "$cells" "$(seconds "$dir/build.time")" "$(peak_gb "$dir/build.time")" \
      "$(seconds "$dir/run.time")" "$(peak_gb "$dir/run.time")" pass
  else
    fail "$unit: totals differ from RTL"
    diff "$out/rtl_$bench/totals.txt" "$dir/totals.txt" | head -n 20
    row "$unit" "$cells" "$(seconds "$dir/build.time")" "$(peak_gb "$dir/build.time")" \
      "$(seconds "$dir/run.time")" "$(peak_gb "$dir/run.time")" "totals differ"
  fi
}

for step_name in $steps; do
  [[ $step_name == reset ]] && continue
  echo "unit $step_name at ${unit_cfg[$step_name]}, ${unit_bench[$step_name]} testbench"
  unit_test "$step_name"
done

[[ $failed -eq 0 ]] && echo "netlist_test passed"
exit $failed
}
