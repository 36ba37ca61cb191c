# ============================================================================
# sal_context_macros.tcl: context RAM macro placement for the context layout
# ============================================================================

# Three rows of five, pins facing a channel of about 15 um on their left, and
# clear of the die edge where the unit's pins sit. The macro placer packs
# macros against the die edge with only their halos between them, which left
# the clock buffers of the ingress macros no legal site.
set sal_macro_x {10 34 58 82 106}
set sal_macro_y {10 51 92}

for {set column 0} {$column < 15} {incr column} {
  set x [lindex $sal_macro_x [expr {$column % 5}]]
  set y [lindex $sal_macro_y [expr {$column / 5}]]
  place_macro -macro_name "u_context_ram.g_row\\\[0\\\].g_column\\\[$column\\\].g_64x64.u_macro" \
    -location [list $x $y] -orientation R0
}
