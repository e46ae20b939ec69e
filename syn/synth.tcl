# ============================================================================
# synth.tcl : ASAP7 slow-corner synthesis for timing estimates
# ============================================================================
set top        $::env(SYNTH_TOP)
set file_lists $::env(SYNTH_FILES)
set out_dir    $::env(SYNTH_DIR)
set lib_dir    $::env(SYNTH_LIB_DIR)
set delay      $::env(SYNTH_DELAY)

# Optional: netlist module name, parameter overrides, units kept as black boxes
set name       [expr {[info exists ::env(SYNTH_NAME)] ? $::env(SYNTH_NAME) : $top}]
set params     [expr {[info exists ::env(SYNTH_PARAMS)] ? $::env(SYNTH_PARAMS) : ""}]
set units      [expr {[info exists ::env(SYNTH_BLACKBOX)] ? $::env(SYNTH_BLACKBOX) : ""}]

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
# Slow corner (SS, 0.63 V, 100 C) RVT cells, unpacked by the Makefile
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120
               SEQ_RVT_SS_nldm_220123 SIMPLE_RVT_SS_nldm_211120} {
  lappend cell_libs $lib_dir/asap7sc7p5t_$group.lib
}
set seq_lib $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# Platform dont_use list
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}

set lib_args {}
foreach lib $cell_libs {
  lappend lib_args -liberty $lib
}

foreach lib $cell_libs {
  yosys read_liberty -lib -ignore_miss_dir -setattr blackbox $lib
}

# ----------------------------------------------------------------------------
# Read and elaborate
# ----------------------------------------------------------------------------
set slang_args {}
foreach file $file_lists {
  if {[file extension $file] eq ".f"} {
    lappend slang_args -f $file
  } else {
    lappend slang_args $file
  }
}
foreach param $params {
  lappend slang_args -G $param
}
if {[llength $units] > 0} {
  lappend slang_args --keep-hierarchy
}
yosys read_slang -DSYNTHESIS -DGSB_ASAP7_MACROS {*}$slang_args -f rtl/prim/macros.f --top $top
yosys hierarchy -check -top $top

# ----------------------------------------------------------------------------
# Units as black boxes
# ----------------------------------------------------------------------------
# Each unit module is renamed to the module of its own netlist: the unit name,
# or <unit>_<index> for a generate copy other than index 0, because the copies
# differ by parameter (gsb_port takes PORT_INDEX).
if {[llength $units] > 0} {
  foreach unit $units {
    yosys blackbox "$unit\$*"
  }
  yosys hierarchy -top $top
  yosys tee -q -o $out_dir/modules.txt select -list-mod =gsb_*
  set module_list [open $out_dir/modules.txt]
  foreach module [split [read $module_list] "\n"] {
    set module [string trim $module]
    if {![regexp {^([^$]+)\$[^.]+\.(.*)$} $module match unit path]} {
      continue
    }
    if {[lsearch -exact $units $unit] < 0} {
      continue
    }
    set unit_name $unit
    if {[regexp {\[([0-9]+)\][^\[]*$} $path match index] && $index != 0} {
      set unit_name ${unit}_$index
    }
    yosys chtype -map $module $unit_name $top
    yosys rename $module $unit_name
  }
  close $module_list
  yosys tee -q -o $out_dir/modules.txt select -list-mod =gsb_*
}

# ----------------------------------------------------------------------------
# Generic synthesis
# ----------------------------------------------------------------------------
# Kogge-Stone carry lookahead, as in the layout flow, so adders map fast
yosys synth -top $top -flatten -noabc -booth \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
yosys chformal -remove
yosys delete t:\$print
yosys opt -purge

# Registers keep the name of the signal they drive
yosys rename -wire
if {$name ne $top} {
  yosys rename -top $name
}

# ----------------------------------------------------------------------------
# Technology mapping
# ----------------------------------------------------------------------------
yosys dfflibmap -liberty $seq_lib {*}$dont_use
yosys opt
yosys setundef -zero

# ABC maps against the given delay with the flow's default drive and load
set constr [open $out_dir/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
yosys abc -D $delay -constr $out_dir/abc.constr {*}$lib_args {*}$dont_use

yosys splitnets
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# ----------------------------------------------------------------------------
# Reports and netlist
# ----------------------------------------------------------------------------
yosys tee -o $out_dir/check.txt check -mapped
yosys tee -o $out_dir/stat.txt stat {*}$lib_args
yosys write_verilog -noattr -noexpr -nohex -nodec $out_dir/$name.v
