# ============================================================================
# netlist.tcl : gate-level simulation netlist, one unit per run
# ============================================================================
set part    $::env(NETLIST_PART)
set out_dir $::env(NETLIST_DIR)
set lib_dir $::env(NETLIST_LIB_DIR)
set delay   $::env(NETLIST_DELAY)
set elab    $out_dir/elab.il

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120
               SEQ_RVT_SS_nldm_220123 SIMPLE_RVT_SS_nldm_211120} {
  lappend cell_libs $lib_dir/asap7sc7p5t_$group.lib
}
set seq_lib $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}
set lib_args {}
foreach lib $cell_libs {
  lappend lib_args -liberty $lib
}

# ----------------------------------------------------------------------------
# Unit names
# ----------------------------------------------------------------------------
# Elaboration names each unit after its instance (gsb_port$gsb_top.g_port[3].u_port).
# The netlist calls it by its module name and index (gsb_port_3).
proc unit_name {module} {
  if {![regexp {^([^$]+)\$} $module -> base]} {
    return $module
  }
  foreach index [regexp -all -inline {\[(\d+)\]} $module] {
    if {[string is integer $index]} {
      append base _$index
    }
  }
  return $base
}

proc unit_modules {out_dir} {
  set units {}
  set list [open $out_dir/units.txt]
  foreach line [split [read $list] \n] {
    if {$line ne ""} {
      lappend units [lindex $line 0]
    }
  }
  close $list
  return $units
}

# ----------------------------------------------------------------------------
# Elaboration of the whole design
# ----------------------------------------------------------------------------
if {$part eq "elab"} {
  yosys read_slang -DSYNTHESIS -DGSB_ASAP7_MACROS -DGSB_TOP_CFG=$::env(NETLIST_CFG) \
    -f rtl/gsb.f -f rtl/prim/macros.f --top gsb_top --keep-hierarchy
  yosys hierarchy -check -top gsb_top
  yosys write_rtlil $elab

  # Units are the submodules of gsb_top except the reset synchronizer, listed
  # with their netlist names
  yosys tee -q -o $out_dir/modules.txt ls
  set modules [open $out_dir/modules.txt]
  set units [open $out_dir/units.txt w]
  foreach line [split [read $modules] \n] {
    set module [string trim $line]
    if {[regexp {^gsb_\w+\$gsb_top\.(u_\w+|g_port\[\d+\]\.u_port)$} $module] &&
        ![string match gsb_reset_sync* $module]} {
      puts $units "$module [unit_name $module]"
    }
  }
  close $modules
  close $units
  return
}

# ----------------------------------------------------------------------------
# Read one unit, or the top level with every unit as a black box
# ----------------------------------------------------------------------------
foreach lib $cell_libs {
  yosys read_liberty -lib -ignore_miss_dir -setattr blackbox $lib
}
yosys read_rtlil $elab

if {$part eq "top"} {
  set top gsb_top
  yosys hierarchy -top $top
  foreach module [unit_modules $out_dir] {
    yosys blackbox $module
  }
  yosys hierarchy -top $top
} else {
  set top $part
  yosys hierarchy -top $top
}

# ----------------------------------------------------------------------------
# Generic synthesis and mapping
# ----------------------------------------------------------------------------
yosys synth -top $top -flatten -noabc -booth \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
yosys chformal -remove
yosys delete t:\$print
yosys opt -purge

yosys dfflibmap -liberty $seq_lib {*}$dont_use
yosys opt
yosys setundef -zero

set constr [open $out_dir/abc_[unit_name $top].constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
yosys abc -D $delay -constr $out_dir/abc_[unit_name $top].constr {*}$lib_args {*}$dont_use
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# ----------------------------------------------------------------------------
# Names, reports and netlist
# ----------------------------------------------------------------------------
# Vectors are not split, so the channels between units keep their names.
if {$part eq "top"} {
  foreach module [unit_modules $out_dir] {
    yosys rename $module [unit_name $module]
    yosys chtype -map $module [unit_name $module] $top
  }
  set name gsb_top
} else {
  set name [unit_name $top]
  yosys rename $top $name
}
yosys tee -q -o $out_dir/check_$name.txt check -mapped
yosys tee -q -o $out_dir/stat_$name.txt stat {*}$lib_args
yosys write_verilog -noattr -noexpr -nohex -nodec $out_dir/$name.v
