# ============================================================================
# signoff.tcl  Routed-layout checks at both corners
# ============================================================================
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

set summary_file $::env(PNR_SUMMARY)
set failures {}

proc fail {reason} {
  global failures
  lappend failures $reason
}

# ============================================================================
# Parasitics
# ============================================================================
# The finish step extracts the routed wires. Without its file the timing
# would rest on estimates, so the check fails.
set spef_file [file join $::env(RESULTS_DIR) 6_final.spef]
if {![file exists $spef_file]} {
  puts stderr "signoff: $spef_file is missing"
  exit 1
}
read_spef $spef_file

# ============================================================================
# Routed nets
# ============================================================================
set block [ord::get_db_block]
set signal_nets 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
if {$signal_nets == 0} {
  fail "no signal net found"
}
if {[llength $unrouted] > 0} {
  fail "[llength $unrouted] unrouted nets"
}

# ============================================================================
# Router DRC
# ============================================================================
# The detailed router writes one "violation type" entry per violation and
# its count as a metric. Both are read, and they must agree.
set drc_file    [file join $::env(REPORTS_DIR) 5_route_drc.rpt]
set metric_file [file join $::env(LOG_DIR) 5_2_route.json]
foreach file [list $drc_file $metric_file] {
  if {![file exists $file]} {
    puts stderr "signoff: $file is missing"
    exit 1
  }
}

set drc_count 0
set channel [open $drc_file r]
foreach line [split [read $channel] "\n"] {
  if {[regexp {^\s*violation type:} $line]} {
    incr drc_count
  }
}
close $channel

set channel [open $metric_file r]
set metrics [read $channel]
close $channel
if {![regexp {"detailedroute__route__drc_errors"\s*:\s*(\d+)} $metrics -> drc_metric]} {
  puts stderr "signoff: no DRC count in $metric_file"
  exit 1
}
if {$drc_metric != $drc_count} {
  fail "router DRC count $drc_metric, but $drc_count entries in its report"
}
if {$drc_count > 0 || $drc_metric > 0} {
  fail "[expr {max($drc_count, $drc_metric)}] router DRC violations"
}

# ============================================================================
# Reset timing
# ============================================================================
# Floorplan and placement leave the reset input untimed (config.mk). From
# the clock tree on it must carry its input delay again.
set reset_ports [get_ports -quiet i_rst_n]
if {[llength $reset_ports] > 0} {
  set reset_paths [find_timing_paths -from $reset_ports -path_delay max]
  if {[llength $reset_paths] == 0} {
    fail "no timed path from i_rst_n"
  }
}

# ============================================================================
# Timing per corner
# ============================================================================
set timing_rows {}
set failing_corners {}
foreach corner $::env(CORNERS) {
  set setup_ws  [worst_slack -corner $corner -max]
  set hold_ws   [worst_slack -corner $corner -min]
  set setup_tns [total_negative_slack -corner $corner -max]
  set hold_tns  [total_negative_slack -corner $corner -min]
  lappend timing_rows [list $corner $setup_ws $setup_tns $hold_ws $hold_tns]
  if {$setup_ws < 0} {
    fail "setup slack [format %.1f $setup_ws] ps at $corner"
    lappend failing_corners $corner
  }
  if {$hold_ws < 0} {
    fail "hold slack [format %.1f $hold_ws] ps at $corner"
    lappend failing_corners $corner
  }
}

# Failing paths
# The worst endpoints and the worst path of each failing corner go beside
# the summary, for the designers.
set paths_file [file join [file dirname $summary_file] paths.rpt]
set channel [open $paths_file w]
close $channel
foreach corner [lsort -unique $failing_corners] {
  foreach delay {max min} {
    report_checks -corner $corner -path_delay $delay -group_path_count 20 \
      -format end -slack_max 0 >> $paths_file
    report_checks -corner $corner -path_delay $delay -fields {fanout cap slew} \
      -digits 1 -slack_max 0 >> $paths_file
  }
}

# ============================================================================
# Summary
# ============================================================================
# Fill, tap and end cells are left out of the cell area.
set cells 0
set cell_area 0.0
set macros 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  set area [expr {[ord::dbu_to_microns [$master getWidth]] * \
                  [ord::dbu_to_microns [$master getHeight]]}]
  if {[string match BLOCK* $type]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {$type eq "CORE"} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set die [$block getDieArea]
set die_w [expr {[ord::dbu_to_microns [$die dx]]}]
set die_h [expr {[ord::dbu_to_microns [$die dy]]}]
set core [$block getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
set utilization [expr {100.0 * ($cell_area + $macro_area) / $core_area}]
set wall_s [expr {[clock seconds] - $::env(PNR_START)}]

set channel [open $summary_file w]
puts $channel [format "%-26s %s" design $::env(DESIGN_NAME)]
puts $channel [format "%-26s %d" "logic cells" $cells]
puts $channel [format "%-26s %d" macros $macros]
puts $channel [format "%-26s %.1f x %.1f" "die um" $die_w $die_h]
puts $channel [format "%-26s %.0f" "cell area um2" $cell_area]
puts $channel [format "%-26s %.0f" "macro area um2" $macro_area]
puts $channel [format "%-26s %.1f" "utilization %" $utilization]
puts $channel [format "%-26s %d" "signal nets" $signal_nets]
puts $channel [format "%-26s %d" "unrouted nets" [llength $unrouted]]
puts $channel [format "%-26s %d" "router DRC violations" $drc_count]
puts $channel [format "%-26s %d" "wall time s" $wall_s]
puts $channel ""
puts $channel [format "%-6s %12s %14s %12s %14s" corner setup_ws_ps setup_tns_ps hold_ws_ps hold_tns_ps]
foreach row $timing_rows {
  lassign $row corner setup_ws setup_tns hold_ws hold_tns
  puts $channel [format "%-6s %12.1f %14.1f %12.1f %14.1f" $corner $setup_ws $setup_tns $hold_ws $hold_tns]
}
puts $channel ""
puts $channel "result [expr {[llength $failures] ? "FAIL" : "PASS"}]"
foreach reason $failures {
  puts $channel "  $reason"
}
foreach name [lrange $unrouted 0 19] {
  puts $channel "  unrouted $name"
}
close $channel

set channel [open $summary_file r]
puts [read $channel]
close $channel

if {[llength $failures] > 0} {
  exit 1
}
exit 0
