# ============================================================================
# gsb.sdc : clocks, port delays and exceptions for ASAP7
# ============================================================================
# Units are picoseconds and femtofarads, taken from the standard cell library.
# The same file constrains gsb_top and every unit top, so each clock is
# created only where its port exists (units name the core clock clk).

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------
set core_period 2083
set port_period 2560

# A sub-module of the port clock domain, laid out alone, names its clock clk
# as a core-domain one does. Its layout configuration sets GSB_PORT_CLOCK to
# that pin, so that it is timed at the port period.
set port_clock_pattern clk_port*
if {[info exists ::env(GSB_PORT_CLOCK)] && $::env(GSB_PORT_CLOCK) ne ""} {
  set port_clock_pattern $::env(GSB_PORT_CLOCK)
}

set core_clock_port [get_ports -quiet clk_core]
if {[llength $core_clock_port] == 0 && $port_clock_pattern ne "clk"} {
  set core_clock_port [get_ports -quiet clk]
}
if {[llength $core_clock_port] > 0} {
  create_clock -name clk_core -period $core_period $core_clock_port
}

set port_clocks {}
set port_clock_ports [get_ports -quiet $port_clock_pattern]
if {[llength $port_clock_ports] == 1} {
  create_clock -name clk_port -period $port_period $port_clock_ports
  lappend port_clocks clk_port
} else {
  foreach clock_port $port_clock_ports {
    regexp {\[([0-9]+)\]$} [get_full_name $clock_port] match index
    create_clock -name clk_port_$index -period $port_period $clock_port
    lappend port_clocks clk_port_$index
  }
}

# ----------------------------------------------------------------------------
# Clock-domain crossings
# ----------------------------------------------------------------------------
# The core and every port clock come from independent oscillators, and data
# crosses only through gsb_async_fifo and gsb_sync. Each path between two
# domains must arrive within one period of the faster clock, counted on the
# data path alone, so that the gray-code pointer bits reach their
# synchronizer in the same cycle and FIFO storage is read settled. Hold
# between domains has no meaning and is not checked.
set all_design_clocks [all_clocks]
foreach launch $all_design_clocks {
  foreach capture $all_design_clocks {
    if {[get_name $launch] eq [get_name $capture]} {
      continue
    }
    set crossing_limit [expr {min([get_property $launch period], [get_property $capture period])}]
    set_max_delay -ignore_clock_latency -from $launch -to $capture $crossing_limit
    set_false_path -hold -from $launch -to $capture
  }
}

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# Neighbouring blocks launch and capture at register boundaries, so 30% of
# the period is left outside the block on each side at the slow corner. The
# minimum delays give 3% of the period as hold margin on both sides.
set max_share 0.30
set min_share 0.03

set clock_ports {}
foreach clock_port [get_ports -quiet {clk clk_core clk_port*}] {
  lappend clock_ports [get_full_name $clock_port]
}

# Port-domain pins are the XGMII buses, every pin of a block with only a port
# clock, or the pins listed in GSB_PORT_PINS (the port side of a crossing
# FIFO laid out alone).
set port_pin_patterns {xgmii_*}
if {[llength $core_clock_port] == 0 && [llength $port_clock_ports] > 0} {
  set port_pin_patterns {*}
}
if {[info exists ::env(GSB_PORT_PINS)] && $::env(GSB_PORT_PINS) ne ""} {
  set port_pin_patterns $::env(GSB_PORT_PINS)
}

proc gsb_port_pin {name patterns} {
  regsub {\[[0-9]+\]$} $name {} bus
  foreach pattern $patterns {
    if {[string match $pattern $bus]} {
      return 1
    }
  }
  return 0
}

set port_inputs  {}
set port_outputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[lsearch -exact $clock_ports $name] < 0 && [gsb_port_pin $name $port_pin_patterns]} {
    lappend port_inputs $name
  }
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  if {[gsb_port_pin $name $port_pin_patterns]} {
    lappend port_outputs $name
  }
}

# XGMII bit b of a bus belongs to port b / (bus width / number of ports)
proc gsb_port_clock {port_name port_clocks} {
  if {[llength $port_clocks] == 1} {
    return [lindex $port_clocks 0]
  }
  if {![regexp {^(.*)\[([0-9]+)\]$} $port_name match bus bit]} {
    error "gsb.sdc: cannot place $port_name in a port domain"
  }
  set width [expr {[llength [get_ports "${bus}\[*\]"]] / [llength $port_clocks]}]
  return clk_port_[expr {$bit / $width}]
}

# The neighbouring blocks sit on the same balanced clock tree as this one, so
# port delays count from the clock's arrival at one of the block's own flops
# of that clock, not from the clock source. Without that, a laid-out block
# would see its whole clock insertion delay as hold violation on every
# registered input. With ideal clocks (make synth, and layout before clock
# tree synthesis) the two references are the same.
array set reference_option {}
proc gsb_reference {clock} {
  global reference_option
  if {![info exists reference_option($clock)]} {
    set clock_pins [all_registers -clock [get_clocks $clock] -clock_pins]
    set reference_option($clock) {}
    if {[llength $clock_pins] > 0} {
      set reference_option($clock) [list -reference_pin [lindex $clock_pins 0]]
    }
  }
  return $reference_option($clock)
}

foreach name $port_inputs {
  set clock [gsb_port_clock $name $port_clocks]
  set reference [gsb_reference $clock]
  set_input_delay -max [expr {$max_share * $port_period}] -clock $clock {*}$reference [get_ports $name]
  set_input_delay -min [expr {$min_share * $port_period}] -clock $clock {*}$reference [get_ports $name]
}
foreach name $port_outputs {
  set clock [gsb_port_clock $name $port_clocks]
  set reference [gsb_reference $clock]
  set_output_delay -max [expr {$max_share * $port_period}] -clock $clock {*}$reference [get_ports $name]
  set_output_delay -min [expr {-$min_share * $port_period}] -clock $clock {*}$reference [get_ports $name]
}

set core_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[lsearch -exact $clock_ports $name] < 0 && [lsearch -exact $port_inputs $name] < 0} {
    lappend core_inputs $name
  }
}
set core_outputs {}
foreach port [all_outputs] {
  set name [get_full_name $port]
  if {[lsearch -exact $port_outputs $name] < 0} {
    lappend core_outputs $name
  }
}

if {[llength $core_clock_port] > 0} {
  set reference [gsb_reference clk_core]
  if {[llength $core_inputs] > 0} {
    set_input_delay -max [expr {$max_share * $core_period}] -clock clk_core {*}$reference [get_ports $core_inputs]
    set_input_delay -min [expr {$min_share * $core_period}] -clock clk_core {*}$reference [get_ports $core_inputs]
  }
  if {[llength $core_outputs] > 0} {
    set_output_delay -max [expr {$max_share * $core_period}] -clock clk_core {*}$reference [get_ports $core_outputs]
    set_output_delay -min [expr {-$min_share * $core_period}] -clock clk_core {*}$reference [get_ports $core_outputs]
  }
}

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 3.9 [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------
# Reset inputs are asynchronous by definition. Each domain releases its reset
# through gsb_reset_sync, and recovery from that flop is checked in layout.
set reset_ports [get_ports -quiet {rst_n rst_core_n rst_port_n*}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

# The PPS input is sampled through gsb_sync and has no clock of its own.
set pps_port [get_ports -quiet pps_in]
if {[llength $pps_port] > 0} {
  set_false_path -from $pps_port
}
