# ============================================================================
# crossings.tcl : slack and structure of the clock-domain crossings
# ============================================================================
# Sourced by sta.tcl with the design linked and timed. The caller sets
# crossing_file to the report path and reads crossing_clocks,
# crossing_worst, crossing_worst_path and crossing_flagged afterwards.

proc gsb_crossing_kind {pin} {
  if {[get_property $pin is_port]} {
    return port
  }
  set ref [get_property [get_cells -of_objects $pin] ref_name]
  if {[regexp {^(DFF|SDF|ASYNC_DFF|fake)} $ref]} {
    return flop
  }
  if {[get_property [get_lib_cells -of_objects [get_cells -of_objects $pin]] is_buffer] ||
      [get_property [get_lib_cells -of_objects [get_cells -of_objects $pin]] is_inverter]} {
    return buffer
  }
  return $ref
}

# Logic cells between the launching flop and the endpoint, with buffers,
# inverters and the launching flop itself left out
proc gsb_crossing_logic {path_end} {
  set cells {}
  set points [get_property $path_end points]
  foreach point [lrange $points 1 end-1] {
    set pin [get_property $point pin]
    if {[get_property $pin is_port] || [get_property $pin is_hierarchical]} {
      continue
    }
    set kind [gsb_crossing_kind $pin]
    if {$kind ne "buffer" && $kind ne "flop"} {
      set name [get_full_name [get_cells -of_objects $pin]]
      if {[lsearch -exact $cells $name] < 0} {
        lappend cells $name
      }
    }
  }
  return $cells
}

# ----------------------------------------------------------------------------
# Every ordered pair of clocks
# ----------------------------------------------------------------------------
# A crossing ends either at the first stage of a gsb_sync instance (every
# synchronizer instance is named *_sync), which must be fed by a flop of the
# other domain through buffers alone, or it starts at the storage of a
# gsb_async_fifo and may pass through the read multiplexer. Any other
# crossing, and any crossing not launched by a flop, is listed as flagged.
set crossing_worst      ""
set crossing_worst_path ""
set crossing_flagged    {}
set crossing_clocks     {}
foreach clock [all_clocks] {
  lappend crossing_clocks [get_name $clock]
}
set crossing_clocks [lsort $crossing_clocks]
set crossing_worst_ends {}

set crossing_report [open $crossing_file w]
puts $crossing_report "Paths between clock domains, each timed against a maximum delay of one period of"
puts $crossing_report "the faster clock on the data path alone, worst path to each endpoint, in ps."
puts $crossing_report ""
puts $crossing_report [format "%-12s %-12s %9s %9s %9s %9s %9s" \
  launch capture endpoints sync fifo_read flagged worst]

# One search per launching clock, split by capturing clock afterwards,
# because each search walks every endpoint of the design.
foreach launch $crossing_clocks {
  set others [lsearch -all -inline -not -exact $crossing_clocks $launch]
  if {[llength $others] == 0} {
    continue
  }
  array unset by_capture
  foreach path_end [find_timing_paths -path_delay max -from [get_clocks $launch] \
    -to [get_clocks $others] -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack] {
    lappend by_capture([get_name [get_property $path_end endpoint_clock]]) $path_end
  }

  foreach capture [lsort [array names by_capture]] {
    set path_ends $by_capture($capture)
    set sync_count 0
    set read_count 0
    set flag_count 0
    foreach path_end $path_ends {
      set start [get_property $path_end startpoint]
      set end [get_property $path_end endpoint]
      set start_name [get_full_name $start]
      set end_name [get_full_name $end]
      set start_kind [gsb_crossing_kind $start]
      set reason ""
      if {$start_kind ne "flop"} {
        set reason "launched by $start_kind"
      } elseif {[regexp {_sync[./]stage_q} $end_name]} {
        set logic [gsb_crossing_logic $path_end]
        if {[llength $logic] > 0} {
          set reason "logic before the synchronizer: [join $logic { }]"
        } else {
          incr sync_count
        }
      } elseif {[regexp {storage_q} $start_name]} {
        incr read_count
      } else {
        set reason "neither a synchronizer nor a FIFO read"
      }
      if {$reason ne ""} {
        incr flag_count
        lappend crossing_flagged [format "%-12s %-12s %9.1f %s -> %s: %s" $launch $capture \
          [get_property $path_end slack] $start_name $end_name $reason]
      }
    }

    set worst [lindex $path_ends 0]
    set slack [get_property $worst slack]
    if {$crossing_worst eq "" || $slack < $crossing_worst} {
      set crossing_worst $slack
      set crossing_worst_path "[get_full_name [get_property $worst startpoint]] -> [get_full_name [get_property $worst endpoint]]"
      set crossing_worst_ends [list $launch [get_property $worst endpoint]]
    }
    puts $crossing_report [format "%-12s %-12s %9d %9d %9d %9d %9.1f" $launch $capture \
      [llength $path_ends] $sync_count $read_count $flag_count $slack]
  }
}

puts $crossing_report ""
if {[llength $crossing_flagged] == 0} {
  puts $crossing_report "Flagged crossings: none"
} else {
  puts $crossing_report "Flagged crossings:"
  foreach line $crossing_flagged {
    puts $crossing_report $line
  }
}

# Worst crossing path in full
if {$crossing_worst ne ""} {
  puts $crossing_report ""
  close $crossing_report
  lassign $crossing_worst_ends launch endpoint
  report_checks -path_delay max -from [get_clocks $launch] -to $endpoint \
    -fields {fanout} -digits 1 >> $crossing_file
} else {
  close $crossing_report
}
