# ============================================================================
# gsb_corr_bank_macros.tcl : RAM tile columns of the correlator bank
# ============================================================================

# Every tile has its pins on one vertical edge at the M4 pitch. Two columns,
# the left half's tiles mirrored on the left die edge and the right half's on
# the right, keep every pin edge facing the logic between them. The macro
# placer packed the tiles with pin edges facing other tiles across 4 um.
set tile_pitch 49.14
set tile_y0    4.32
set left_x     4.32
set right_x    152.604

for {set sub 0} {$sub < 4} {incr sub} {
  for {set col 0} {$col < 2} {incr col} {
    set slot [expr {2 * $sub + $col}]
    set y [expr {$tile_y0 + $slot * $tile_pitch}]
    foreach half {0 1} x [list $left_x $right_x] orient {MY R0} {
      set name "g_half\\\[$half\\\].g_sub\\\[$sub\\\].u_ram/g_row\\\[0\\\].g_col\\\[$col\\\].g_short.u_tile"
      place_macro -macro_name $name -location [list $x $y] -orientation $orient
    }
  }
}
