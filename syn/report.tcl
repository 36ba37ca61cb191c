# ============================================================================
# report.tcl: pre-placement timing and area summary
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set corner       WC
set path_count   10
set fanout_limit 64
set detail_file  $::env(REPORTS_DIR)/synth_worst_paths.rpt

proc require {condition message} {
  if { ![uplevel 1 [list expr $condition]] } {
    error "report.tcl: $message"
  }
}

# Instance path of the unit that holds a pin, taken from the u_ and g_
# prefixes of instance and generate block names
proc unit_of {pin_name} {
  set slash [string last / $pin_name]
  if { $slash < 0 } {
    return "(port)"
  }
  set path {}
  foreach level [split [string range $pin_name 0 [expr {$slash - 1}]] .] {
    if { ![regexp {^[ug]_} $level] } {
      break
    }
    lappend path $level
  }
  if { [llength $path] == 0 } {
    return "(top)"
  }
  return [join $path .]
}

# Worst setup path to each of the worst endpoints, as {slack start end pins}.
# Path ends are freed by the next timing command, so they are read at once.
proc worst_paths {corner count} {
  set rows {}
  foreach path_end [find_timing_paths -path_delay max -corner $corner -sort_by_slack \
      -group_path_count $count -endpoint_path_count 1] {
    set pins {}
    foreach point [get_property $path_end points] {
      lappend pins [get_property $point pin]
    }
    lappend rows [list [get_property $path_end slack] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]] $pins]
  }
  return [lsort -real -index 0 $rows]
}

# Largest number of loads on a net driven along a path, and that net
proc path_fanout {pins} {
  global fanout_cache
  set worst {0 {}}
  foreach pin $pins {
    if { [get_property $pin direction] ne "output" } {
      continue
    }
    set net_object [get_nets -of_objects $pin]
    if { $net_object in {"" NULL} } {
      continue
    }
    set net [get_full_name $net_object]
    if { ![info exists fanout_cache($net)] } {
      set fanout_cache($net) [llength [get_pins -of_objects $net_object -filter "direction == input"]]
    }
    if { $fanout_cache($net) > [lindex $worst 0] } {
      set worst [list $fanout_cache($net) $net]
    }
  }
  return $worst
}

proc print_paths {rows} {
  puts [format "  %10s  %6s  %-26s  %-26s  %s" Slack Fanout "Start unit" "End unit" \
    "Startpoint -> Endpoint"]
  foreach row $rows {
    lassign $row slack start end pins
    puts [format "  %10.1f  %6d  %-26s  %-26s  %s -> %s" $slack \
      [lindex [path_fanout $pins] 0] [unit_of $start] [unit_of $end] $start $end]
  }
}

# Resets stay unbuffered until placement, so their recovery and removal
# checks are left out and only data pins are timed.
sta::set_recovery_removal_checks_enabled 0

# ============================================================================
# Setup timing
# ============================================================================
set time_unit [sta::unit_scale_abbrev_suffix time]

set worst_slack [sta::worst_slack -max -corner $corner]
require {abs($worst_slack) < 1e20} "no constrained setup path at corner $corner"

set tns [sta::total_negative_slack -max -corner $corner]
require {[string is double -strict $tns]} "no total negative slack at corner $corner"

set failing_pins [dict create]
foreach path_end [find_timing_paths -path_delay max -corner $corner -slack_max 0 \
    -group_path_count 1000000 -endpoint_path_count 1] {
  if { [get_property $path_end slack] < 0 } {
    dict set failing_pins [get_full_name [get_property $path_end endpoint]] 1
  }
}
set failing_count [dict size $failing_pins]
require {($failing_count > 0) == ($worst_slack < 0)} \
  "failing endpoint count $failing_count disagrees with worst slack $worst_slack"

set worst_rows [lrange [worst_paths $corner $path_count] 0 [expr {$path_count - 1}]]
require {[llength $worst_rows] > 0} "no setup paths found at corner $corner"

report_checks -path_delay max -corner $corner -group_path_count $path_count \
  -endpoint_path_count 1 -sort_by_slack -fields {fanout cap slew} -digits 1 > $detail_file
require {[file size $detail_file] > 0} "detailed path report $detail_file is empty"

# ============================================================================
# Paths clear of high-fanout nets
# ============================================================================
# Placement buffers nets with many loads, so the worst paths through them say
# little about the logic. The search widens until enough paths avoid them.
set clear_rows {}
set buffered_nets [dict create]
set search_count [expr {4 * $path_count}]
while { 1 } {
  set rows [worst_paths $corner $search_count]
  set clear_rows {}
  foreach row $rows {
    lassign [path_fanout [lindex $row 3]] fanout net
    if { $fanout > $fanout_limit } {
      dict set buffered_nets $net $fanout
    } elseif { [llength $clear_rows] < $path_count } {
      lappend clear_rows $row
    }
  }
  if { [llength $clear_rows] == $path_count || [llength $rows] < $search_count } {
    break
  }
  set search_count [expr {4 * $search_count}]
}
require {[llength $clear_rows] > 0} "every setup path crosses a net over $fanout_limit loads"

# ============================================================================
# Worst path into each unit
# ============================================================================
set unit_worst [dict create]
foreach path_end [find_timing_paths -path_delay max -corner $corner \
    -group_path_count 1000000 -endpoint_path_count 1] {
  set end [get_full_name [get_property $path_end endpoint]]
  set unit [lindex [split [unit_of $end] .] 0]
  set slack [get_property $path_end slack]
  if { ![dict exists $unit_worst $unit] || $slack < [lindex [dict get $unit_worst $unit] 0] } {
    dict set unit_worst $unit [list $slack \
      [get_full_name [get_property $path_end startpoint]] $end]
  }
}
require {[dict size $unit_worst] > 0} "no endpoints found at corner $corner"

# ============================================================================
# Cells and area
# ============================================================================
set block [ord::get_db_block]
set cell_count  0
set macro_count 0
foreach instance [$block getInsts] {
  incr cell_count
  if { [[$instance getMaster] isBlock] } {
    incr macro_count
  }
}
require {$cell_count > 0} "netlist has no cells"

set area [rsz::design_area]
require {$area > 0} "netlist has no area"

# ============================================================================
# Inferred memories
# ============================================================================
# Yosys lists the memories it inferred before they are mapped to flops.
set memory_file $::env(RESULTS_DIR)/mem.json
require {[file readable $memory_file]} "$memory_file is missing"
set channel [open $memory_file r]
set memory_json [read $channel]
close $channel
set memories {}
foreach match [regexp -all -inline -indices {"MEMID": "[^"]*"} $memory_json] {
  set cell [string range $memory_json [lindex $match 0] [expr {[lindex $match 1] + 2000}]]
  regexp {"MEMID": "\\*([^"]*)"} $cell -> name
  require {[regexp {"SIZE": "([01]+)"} $cell -> size]} "no size for memory $name"
  require {[regexp {"WIDTH": "([01]+)"} $cell -> width]} "no width for memory $name"
  require {[regexp {"WR_PORTS": "([01]+)"} $cell -> write_ports]} "no ports for memory $name"
  set kind [expr {[scan $write_ports %b] == 0 ? "table" : "array"}]
  lappend memories [format "%5d x %-4d %-5s  %s" [scan $size %b] [scan $width %b] $kind $name]
}

# ============================================================================
# Summary
# ============================================================================
puts ""
puts "Pre-placement timing at corner $corner, ideal clock, data pins only"
puts [format "  %-26s %12.1f %s" "Worst setup slack" $worst_slack $time_unit]
puts [format "  %-26s %12.1f %s" "Total negative slack" $tns $time_unit]
puts [format "  %-26s %12d" "Failing endpoints" $failing_count]
puts [format "  %-26s %12d" "Cells" $cell_count]
puts [format "  %-26s %12d" "Macros" $macro_count]
puts [format "  %-26s %12.1f um^2" "Area" [expr {$area * 1e12}]]
puts [format "  %-26s %12d" "Inferred memories" [llength $memories]]
foreach memory $memories {
  puts "    $memory"
}
puts ""
puts "Worst $path_count setup paths (details in $detail_file)"
print_paths $worst_rows
puts ""
puts "Worst $path_count setup paths with no net over $fanout_limit loads"
print_paths $clear_rows
puts ""
puts "Worst setup path into each unit"
puts [format "  %10s  %-14s  %s" Slack "End unit" "Startpoint -> Endpoint"]
foreach unit [lsort [dict keys $unit_worst]] {
  lassign [dict get $unit_worst $unit] slack start end
  puts [format "  %10.1f  %-14s  %s -> %s" $slack $unit $start $end]
}
puts ""
puts "Nets over $fanout_limit loads on the worst [llength $rows] paths"
if { [dict size $buffered_nets] == 0 } {
  puts "  none"
}
dict for {net fanout} $buffered_nets {
  puts [format "  %6d  %s" $fanout $net]
}
puts ""
