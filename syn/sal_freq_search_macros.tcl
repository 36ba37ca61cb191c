# ============================================================================
# sal_freq_search_macros.tcl: capture and work RAM placement
# ============================================================================

# Two rows of five, with channels of about 14 um between columns for the
# macros' clock buffers and clear of the die edge where the unit's pins sit.
set sal_macro_x {14 36 58 80 102}
set sal_macro_y {14 66}

set sal_macros {}
for {set row 0} {$row < 8} {incr row} {
  lappend sal_macros "u_capture_ram.g_row\\\[$row\\\].g_column\\\[0\\\].g_128x64.u_macro"
}
for {set bank 0} {$bank < 2} {incr bank} {
  lappend sal_macros "g_bank\\\[$bank\\\].u_work_ram.g_row\\\[0\\\].g_column\\\[0\\\].g_128x64.u_macro"
}

for {set index 0} {$index < 10} {incr index} {
  set x [lindex $sal_macro_x [expr {$index % 5}]]
  set y [lindex $sal_macro_y [expr {$index / 5}]]
  place_macro -macro_name [lindex $sal_macros $index] -location [list $x $y] -orientation R0
}
