# =============================================================================
# pnr_check.tcl : routing, DRC and corner slack of a finished layout
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set summary $::env(REPORTS_DIR)/pnr_check.txt
set failures {}
set lines {}

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
set routed [design_is_routed]
lappend lines [format "%-24s %s" "all nets routed" [expr {$routed ? "yes" : "no"}]]
if {!$routed} {
  lappend failures "unrouted nets"
}

# The router writes one "violation type" line per marker of its last pass
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_report]} {
  error "no router DRC report $drc_report"
}
set markers 0
set handle [open $drc_report]
while {[gets $handle line] >= 0} {
  if {[string match "violation type:*" [string trim $line]]} {
    incr markers
  }
}
close $handle
lappend lines [format "%-24s %d" "router DRC markers" $markers]
if {$markers > 0} {
  lappend failures "$markers router DRC markers"
}

# Every shape and instance pin of each supply joins its grid
foreach net {VDD VSS} {
  set joined [check_power_grid -net $net -error_file $::env(REPORTS_DIR)/pnr_grid_$net.rpt]
  lappend lines [format "%-24s %s" "$net grid connected" [expr {$joined ? "yes" : "no"}]]
  if {!$joined} {
    lappend failures "$net grid not connected"
  }
}

# -----------------------------------------------------------------------------
# Slack per corner with extracted parasitics
# -----------------------------------------------------------------------------
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "no extracted parasitics $spef"
}
set_propagated_clock [all_clocks]
read_spef $spef

proc worst_slack {corner kind} {
  set paths [find_timing_paths -path_delay $kind -corner $corner -group_path_count 1]
  if {[llength $paths] == 0} {
    error "no $kind timing paths at corner $corner"
  }
  return [get_property [lindex $paths 0] slack]
}

foreach corner $::env(CORNERS) {
  foreach {kind name} {max setup min hold} {
    set slack [worst_slack $corner $kind]
    set count [llength [find_timing_paths -path_delay $kind -corner $corner \
                          -slack_max -0.0 -group_path_count 100000 -endpoint_path_count 1]]
    lappend lines [format "%-24s %8.3f ns  %d failing endpoints" "$corner $name slack" \
                     $slack $count]
    if {$slack < 0.0} {
      lappend failures "$corner $name slack $slack ns"
    }
  }
  report_checks -corner $corner -path_delay max -format full_clock_expanded \
    -fields {slew cap fanout} -digits 3 > $::env(REPORTS_DIR)/pnr_setup_$corner.rpt
  report_checks -corner $corner -path_delay min -format full_clock_expanded \
    -fields {slew cap fanout} -digits 3 > $::env(REPORTS_DIR)/pnr_hold_$corner.rpt
}

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
set block [ord::get_db_block]
set die   [$block getDieArea]
set dbu   [$block getDbUnitsPerMicron]
set cells 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isFiller]} {
    incr cells
  }
}
lappend lines [format "%-24s %d" "cells (no fill)" $cells]
lappend lines [format "%-24s %.1f x %.1f um" "die" \
                 [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
lappend lines [format "%-24s %s" "result" \
                 [expr {[llength $failures] == 0 ? "PASS" : "FAIL: [join $failures {, }]"}]]

set handle [open $summary w]
puts $handle "$::env(DESIGN_NAME)"
foreach line $lines {
  puts $handle $line
}
close $handle
puts [join $lines "\n"]
