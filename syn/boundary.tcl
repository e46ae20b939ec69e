# ============================================================================
# boundary.tcl : logic and slack at the unit boundaries
# ============================================================================
# Sourced by sta.tcl with the assembled top linked and timed. A pin whose
# outside net reaches a top-level port is left to the port groups.

proc gsb_cell_kind {cell} {
  set ref [get_property $cell ref_name]
  if {[regexp {^(DFF|SDF|fake)} $ref]} {
    return register
  }
  if {[regexp {^TIE} $ref]} {
    return constant
  }
  set lib_cell [get_lib_cells -of_objects $cell]
  if {[get_property $lib_cell is_buffer] || [get_property $lib_cell is_inverter]} {
    return buffer
  }
  return logic
}

proc gsb_leaf_pins {net direction prefix} {
  set found {}
  foreach pin [get_pins -quiet -of_objects $net] {
    if {![get_property $pin is_hierarchical] && [get_property $pin direction] eq $direction &&
        [string first $prefix [get_full_name $pin]] == 0} {
      lappend found $pin
    }
  }
  return $found
}

proc gsb_pin_value {pin property} {
  set value [get_property $pin $property]
  if {![string is double -strict $value] || abs($value) > 1e6} {
    return ""
  }
  return $value
}

# Output side: a flop or macro, optionally through one buffer or inverter
# (most ASAP7 flops have only an inverted output)
proc gsb_output_class {driver prefix} {
  if {[string first $prefix [get_full_name $driver]] != 0} {
    return feedthrough
  }
  set cell [get_cells -of_objects $driver]
  set kind [gsb_cell_kind $cell]
  if {$kind ne "buffer"} {
    return $kind
  }
  foreach input [get_pins -of_objects $cell -filter "direction == input"] {
    foreach source [sta::net_driver_pins [get_nets -of_objects $input]] {
      if {[gsb_cell_kind [get_cells -of_objects $source]] ne "register"} {
        return logic
      }
    }
  }
  return register
}

# Input side: clock and reset pins are skipped, data must reach a flop or
# macro directly or through one buffer or inverter
proc gsb_input_class {loads prefix} {
  set class ""
  foreach load $loads {
    set cell [get_cells -of_objects $load]
    set kind [gsb_cell_kind $cell]
    set pin_name [get_property $load lib_pin_name]
    if {$kind eq "register" && [regexp {^(CLK|clk)$} $pin_name]} {
      set kind clock
    } elseif {$kind eq "register" && [regexp {^(RESETN|SETN)$} $pin_name]} {
      set kind reset
    } elseif {$kind eq "buffer"} {
      set kind register
      foreach output [get_pins -of_objects $cell -filter "direction == output"] {
        foreach next [gsb_leaf_pins [get_nets -of_objects $output] input $prefix] {
          if {[gsb_cell_kind [get_cells -of_objects $next]] ne "register"} {
            set kind logic
          }
        }
      }
    }
    if {$kind eq "logic" || $class eq ""} {
      set class $kind
    } elseif {$class ne "logic" && $class ne $kind} {
      set class register
    }
  }
  return $class
}

# ----------------------------------------------------------------------------
# Pins of every unit instance
# ----------------------------------------------------------------------------
set report [open $out_dir/boundary.txt w]
puts $report "Unit pins between units of $top, ASAP7 RVT SS corner, ideal clocks, no wire load."
puts $report "Arrival is the latest arrival at an output, required the latest arrival an input"
puts $report "accepts, both from the launching clock edge in ps. Logic counts the bits driven"
puts $report "by logic (outputs) or passing through logic before the first flop (inputs)."
puts $report ""
puts $report [format "%-22s %-18s %-24s %-3s %5s %5s %9s %9s %9s" \
  instance unit pin dir bits logic arrival required slack]

set boundary_worst ""
set boundary_worst_pin ""
set logic_total 0
foreach unit [lsort -command {apply {{a b} {string compare [get_full_name $a] [get_full_name $b]}}} $units] {
  set instance [get_full_name $unit]
  set prefix "$instance/"
  array unset bus
  foreach pin [get_pins -of_objects $unit] {
    set outer [get_nets -quiet -of_objects $pin]
    if {$outer eq "" || [llength [get_ports -quiet -of_objects $outer]] > 0} {
      continue
    }
    set others 0
    foreach other [get_pins -quiet -of_objects $outer] {
      if {$other ne $pin} {
        incr others
      }
    }
    if {$others == 0} {
      continue
    }
    set name [get_full_name $pin]
    set inner [get_nets -quiet $name]
    if {$inner eq ""} {
      continue
    }
    set direction [get_property $pin direction]
    set arrival ""
    set required ""
    set slack ""
    if {$direction eq "output"} {
      set drivers [sta::net_driver_pins $inner]
      if {[llength $drivers] == 0} {
        continue
      }
      set driver [lindex $drivers 0]
      set class [gsb_output_class $driver $prefix]
      if {$class eq "constant"} {
        continue
      }
      set arrival [gsb_pin_value $driver arrival_max_rise]
      set fall [gsb_pin_value $driver arrival_max_fall]
      if {$fall ne "" && ($arrival eq "" || $fall > $arrival)} {
        set arrival $fall
      }
      set slack [gsb_pin_value $driver slack_max]
    } else {
      set drivers [sta::net_driver_pins $outer]
      if {[llength $drivers] == 0 || [gsb_cell_kind [get_cells -of_objects [lindex $drivers 0]]] eq "constant"} {
        continue
      }
      set loads [gsb_leaf_pins $inner input $prefix]
      set class [gsb_input_class $loads $prefix]
      if {$class eq "" || $class eq "clock" || $class eq "reset"} {
        continue
      }
      foreach load $loads {
        foreach edge {rise fall} {
          set load_slack [gsb_pin_value $load slack_max_$edge]
          set load_arrival [gsb_pin_value $load arrival_max_$edge]
          if {$load_slack eq "" || $load_arrival eq ""} {
            continue
          }
          if {$slack eq "" || $load_slack < $slack} {
            set slack $load_slack
          }
          if {$required eq "" || $load_arrival + $load_slack < $required} {
            set required [expr {$load_arrival + $load_slack}]
          }
        }
      }
    }

    set base [regsub {\[[0-9]+\]$} [string range $name [string length $prefix] end] ""]
    set key "$direction $base"
    if {![info exists bus($key)]} {
      set bus($key) [list 0 0 "" "" ""]
    }
    lassign $bus($key) bits logic worst_arrival worst_required worst_slack
    incr bits
    if {$class eq "logic" || $class eq "feedthrough"} {
      incr logic
    }
    if {$arrival ne "" && ($worst_arrival eq "" || $arrival > $worst_arrival)} {
      set worst_arrival $arrival
    }
    if {$required ne "" && ($worst_required eq "" || $required < $worst_required)} {
      set worst_required $required
    }
    if {$slack ne "" && ($worst_slack eq "" || $slack < $worst_slack)} {
      set worst_slack $slack
    }
    if {$slack ne "" && ($boundary_worst eq "" || $slack < $boundary_worst)} {
      set boundary_worst $slack
      set boundary_worst_pin $name
    }
    set bus($key) [list $bits $logic $worst_arrival $worst_required $worst_slack]
  }

  foreach key [lsort [array names bus]] {
    lassign $key direction base
    lassign $bus($key) bits logic worst_arrival worst_required worst_slack
    if {$logic > 0} {
      incr logic_total
    }
    set columns {}
    foreach value [list $worst_arrival $worst_required $worst_slack] {
      lappend columns [expr {$value eq "" ? "-" : [format "%.0f" $value]}]
    }
    puts $report [format "%-22s %-18s %-24s %-3s %5d %5d %9s %9s %9s" \
      $instance [get_property $unit ref_name] $base [expr {$direction eq "input" ? "in" : "out"}] \
      $bits $logic {*}$columns]
  }
}

# ----------------------------------------------------------------------------
# Crossings between clock domains
# ----------------------------------------------------------------------------
# Taken from the crossing pass of sta.tcl, which runs before this file
puts $report ""
puts $report "Clock-domain crossings not launched by a flop, reaching a synchronizer through"
puts $report "logic, or neither a synchronizer input nor an asynchronous FIFO read"
puts $report "(launch, capture, slack, path, reason):"
if {[llength $crossing_flagged] == 0} {
  puts $report "none"
} else {
  foreach line $crossing_flagged {
    puts $report $line
  }
}
close $report

# ----------------------------------------------------------------------------
# Worst slack inside units and between units
# ----------------------------------------------------------------------------
proc gsb_unit_of {pin} {
  return [lindex [split [get_full_name $pin] /] 0]
}

set inside_worst ""
set inside_path ""
foreach path_end [find_timing_paths -path_delay max -group_path_count 500 -endpoint_path_count 1 \
  -sort_by_slack] {
  set points [get_property $path_end points]
  set first [gsb_unit_of [get_property [lindex $points 0] pin]]
  set inside 1
  foreach point $points {
    set pin [get_property $point pin]
    if {[get_property $pin is_port] || [gsb_unit_of $pin] ne $first ||
        [llength [split [get_full_name $pin] /]] < 3} {
      set inside 0
      break
    }
  }
  if {$inside} {
    set inside_worst [get_property $path_end slack]
    set inside_path "[get_full_name [get_property $path_end startpoint]] -> [get_full_name [get_property $path_end endpoint]]"
    break
  }
}

set summary [open $out_dir/timing_summary.txt a]
if {$inside_worst eq ""} {
  puts $summary "inside_wns none: no path inside a unit among the 500 worst endpoints of each group"
} else {
  puts $summary "inside_wns [format %.1f $inside_worst] $inside_path"
}
if {$boundary_worst eq ""} {
  puts $summary "boundary_wns none: no timed pin between units"
} else {
  puts $summary "boundary_wns [format %.1f $boundary_worst] $boundary_worst_pin"
}
puts $summary "boundary_buses_with_logic $logic_total"
close $summary
