# ============================================================================
# pnr_report.tcl: routed timing, DRC and routing check
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

set summary_file $::env(REPORTS_DIR)/pnr_summary.txt
set failures {}

proc fail {message} {
  global failures
  lappend failures $message
}

proc require_file {path} {
  if { ![file exists $path] } {
    error "pnr_report.tcl: missing $path"
  }
  return $path
}

# ============================================================================
# Design and parasitics
# ============================================================================
require_file $::env(RESULTS_DIR)/6_final.odb
require_file $::env(RESULTS_DIR)/6_final.sdc
load_design 6_final.odb 6_final.sdc
read_spef [require_file $::env(RESULTS_DIR)/6_final.spef]
set_propagated_clock [all_clocks]

set block [ord::get_db_block]

# ============================================================================
# Timing per corner
# ============================================================================
set rows {}
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  foreach {check slack} [list setup $setup hold $hold] {
    if { ![string is double -strict $slack] || abs($slack) > 1e29 } {
      error "pnr_report.tcl: no $check slack at corner $corner"
    }
    if { $slack < 0 } {
      fail "$check slack [format %.1f $slack] ps at corner $corner"
    }
  }
  lappend rows [list $corner $setup $hold]
}

# ============================================================================
# Routing
# ============================================================================
# The router's own count, from its metrics
set route_metrics [require_file $::env(LOG_DIR)/5_2_route.json]
set channel [open $route_metrics r]
set metrics_text [read $channel]
close $channel
if { ![regexp {"detailedroute__route__drc_errors":\s*([0-9]+)} $metrics_text -> drc_count] } {
  error "pnr_report.tcl: no DRC count in $route_metrics"
}
if { $drc_count > 0 } {
  fail "$drc_count router DRC violations"
}

# A signal net with two or more terminals and no wire is unrouted
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set terminals [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $terminals < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
if { $signal_nets == 0 } {
  error "pnr_report.tcl: no signal nets in the routed design"
}
if { $unrouted > 0 } {
  fail "$unrouted unrouted nets"
}

# ============================================================================
# Cells and area
# ============================================================================
# Fill, tap and end cells are left out of the count
set cells 0
set cell_area 0.0
set units [$block getDbUnitsPerMicron]
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if { [$master isFiller] || [$master getType] in {CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST} } {
    continue
  }
  incr cells
  set cell_area [expr { $cell_area + double([$master getWidth]) * [$master getHeight] / $units / $units }]
}
set die [$block getDieArea]
set die_area [expr { double([$die dx]) * [$die dy] / $units / $units }]
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / $units / $units }]
if { $cells == 0 } {
  error "pnr_report.tcl: no cells in the routed design"
}

# ============================================================================
# Summary
# ============================================================================
set lines {}
lappend lines "Layout of $::env(DESIGN_NAME)"
lappend lines [format "  %-8s  %12s  %12s" Corner "Setup (ps)" "Hold (ps)"]
foreach row $rows {
  lassign $row corner setup hold
  lappend lines [format "  %-8s  %12.1f  %12.1f" $corner $setup $hold]
}
lappend lines [format "  %-22s  %d" "Router DRC violations" $drc_count]
lappend lines [format "  %-22s  %d of %d" "Unrouted nets" $unrouted $signal_nets]
lappend lines [format "  %-22s  %d" "Cells" $cells]
lappend lines [format "  %-22s  %.1f um2" "Cell area" $cell_area]
lappend lines [format "  %-22s  %.1f um2" "Die area" $die_area]
lappend lines [format "  %-22s  %.1f %%" "Utilization" [expr { 100.0 * $cell_area / $core_area }]]
if { [llength $failures] == 0 } {
  lappend lines "PASS"
} else {
  foreach failure $failures {
    lappend lines "  FAIL $failure"
  }
  lappend lines "FAIL"
}

set channel [open $summary_file w]
puts $channel [join $lines \n]
close $channel
puts [join $lines \n]

if { [llength $failures] > 0 } {
  error "pnr_report.tcl: $::env(DESIGN_NAME) misses its layout targets"
}
