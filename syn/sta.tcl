# ============================================================================
# sta.tcl : slow-corner setup timing of the synthesized netlist
# ============================================================================
set top     $::env(SYNTH_TOP)
set out_dir $::env(SYNTH_DIR)
set lib_dir $::env(SYNTH_LIB_DIR)

# ----------------------------------------------------------------------------
# Libraries and design
# ----------------------------------------------------------------------------
# Standard cells come first, so the SDC is read in picoseconds although the
# macro libraries are written in nanoseconds.
foreach group {AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120
               SEQ_RVT_SS_nldm_220123 SIMPLE_RVT_SS_nldm_211120} {
  read_liberty $lib_dir/asap7sc7p5t_$group.lib
}
# Timing groups on output pins of the ASAP7 cells are known and harmless
suppress_msg 1212
foreach macro {fakeram7_64x256 fakeram7_256x256 fakeregfile_128x64} {
  read_liberty $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/$macro.lib
}

# The assembled top is read from its glue netlist and one netlist per unit
set netlists $out_dir/$top.v
if {[info exists ::env(SYNTH_NETLISTS)]} {
  set netlists $::env(SYNTH_NETLISTS)
}
foreach netlist $netlists {
  read_verilog $netlist
}
link_design $top
read_sdc $::env(SYNTH_SDC)

# Reset nets are not buffered before placement, so recovery and removal are
# left to the layout flow and only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

# ----------------------------------------------------------------------------
# Path groups
# ----------------------------------------------------------------------------
# Paths through a block port go to their own groups, so the clock groups
# hold the paths inside the block (macro pins stay in the clock groups).
# Crossings inside the block fall in the group of their maximum delay
# exception (path delay).
set inputs    [all_inputs -no_clocks]
set outputs   [all_outputs]
set launches  [all_registers -clock_pins]
set captures  [all_registers -data_pins]
if {[llength $inputs] > 0 && [llength $captures] > 0} {
  group_path -name in_to_reg -from $inputs -to $captures
}
if {[llength $launches] > 0 && [llength $outputs] > 0} {
  group_path -name reg_to_out -from $launches -to $outputs
}
if {[llength $inputs] > 0 && [llength $outputs] > 0} {
  group_path -name in_to_out -from $inputs -to $outputs
}

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
set summary [open $out_dir/timing_summary.txt w]
puts $summary "design $top, ASAP7 RVT SS corner, ideal clocks, no wire load"
puts $summary [format "%-12s %10s %10s %10s" group wns_ps tns_ps failing]
set worst_all ""
foreach group [lsort [sta::path_group_names]] {
  set paths [find_timing_paths -path_delay max -path_group [list $group] -group_path_count 1]
  if {[llength $paths] == 0} {
    continue
  }
  set worst [[lindex $paths 0] slack]
  set failing [find_timing_paths -path_delay max -path_group [list $group] \
    -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]
  set total 0.0
  foreach path $failing {
    set total [expr {$total + [$path slack]}]
  }
  puts $summary [format "%-12s %10s %10s %10d" [string map {" " _} $group] [sta::format_time $worst 1] \
    [sta::format_time $total 1] [llength $failing]]
  if {$worst_all eq "" || $worst < $worst_all} {
    set worst_all $worst
  }
}
if {$worst_all eq ""} {
  puts $summary "setup_wns none: no constrained path"
} else {
  puts $summary "setup_wns [sta::format_time $worst_all 1]"
}
close $summary

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -slack_max 0 -sort_by_slack -fields {fanout} -digits 1 > $out_dir/failing_paths.txt
report_checks -path_delay max -group_path_count 1 -fields {fanout} -digits 1 \
  > $out_dir/worst_paths.txt
report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 \
  -slack_max 0 -sort_by_slack -format end > $out_dir/failing_endpoints.txt
report_checks -path_delay min -group_path_count 1 -digits 1 > $out_dir/hold_paths.txt
check_setup -verbose > $out_dir/check_setup.txt

# Every failing endpoint with its startpoint, worst first
set pairs [open $out_dir/failing_pairs.txt w]
foreach path [find_timing_paths -path_delay max -group_path_count 100000 -endpoint_path_count 1 \
  -slack_max 0 -sort_by_slack] {
  puts $pairs [format "%9.1f %s %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
close $pairs

# ----------------------------------------------------------------------------
# Clock-domain crossings
# ----------------------------------------------------------------------------
set crossing_file $out_dir/crossings.txt
source [file join [file dirname [info script]] crossings.tcl]

set summary [open $out_dir/timing_summary.txt a]
if {[llength $crossing_clocks] < 2} {
  puts $summary "crossing_wns none: one clock"
} elseif {$crossing_worst eq ""} {
  puts $summary "crossing_wns none: no path between [llength $crossing_clocks] clocks"
} else {
  puts $summary "crossing_wns [format %.1f $crossing_worst] $crossing_worst_path"
}
puts $summary "crossing_flagged [llength $crossing_flagged]"
close $summary

# ----------------------------------------------------------------------------
# Design size
# ----------------------------------------------------------------------------
set cell_count  0
set flop_count  0
set latch_count 0
set box_count   0
set cell_area   0.0
array set macro_count {}
array set ref_area {}
foreach lib_cell [get_lib_cells */*] {
  set ref_area([get_name $lib_cell]) [get_property $lib_cell area]
}
set iterator [sta::leaf_instance_iterator]
while {[$iterator has_next]} {
  set cell [$iterator next]
  set ref [get_property $cell ref_name]
  incr cell_count
  if {[regexp {^fake} $ref]} {
    incr macro_count($ref)
    continue
  }
  if {![info exists ref_area($ref)]} {
    incr box_count
    continue
  }
  if {[regexp {^(DFF|SDF)} $ref]} {
    incr flop_count
  } elseif {[regexp {^(DHL|DLL)} $ref]} {
    incr latch_count
  }
  set cell_area [expr {$cell_area + $ref_area($ref)}]
}
$iterator finish

set size [open $out_dir/design_size.txt w]
puts $size [format "%-10s %12d" cells $cell_count]
puts $size [format "%-10s %12.0f" area_um2 $cell_area]
puts $size [format "%-10s %12d" flops $flop_count]
puts $size [format "%-10s %12d" latches $latch_count]
puts $size [format "%-10s %12d" black_boxes $box_count]
foreach macro [lsort [array names macro_count]] {
  puts $size [format "%-10s %12d %s" macros $macro_count($macro) $macro]
}
close $size

# ----------------------------------------------------------------------------
# Unit boundaries
# ----------------------------------------------------------------------------
set units {}
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    lappend units $cell
  }
}
if {[llength $units] > 0} {
  source [file join [file dirname [info script]] boundary.tcl]
}
