# ============================================================================
# sal_ingress_macros.tcl: sample RAM macro placement for the ingress layout
# ============================================================================

# Two rows of four, pins facing a 10 um channel on their left. The macro
# placer packs them against the die edge with only their halos between them,
# which leaves the clock buffers of their pins no legal site.
set sal_macro_x {12 31 50 69}
set sal_macro_y {8 54}

for {set row 0} {$row < 8} {incr row} {
  set x [lindex $sal_macro_x [expr {$row % 4}]]
  set y [lindex $sal_macro_y [expr {$row / 4}]]
  place_macro -macro_name "u_sample_ram.g_row\\\[$row\\\].g_column\\\[0\\\].g_128x64.u_macro" \
    -location [list $x $y] -orientation R0
}
