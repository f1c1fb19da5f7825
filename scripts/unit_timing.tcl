# =============================================================================
# unit_timing.tcl : worst setup paths of a standalone module
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set scenes     $::env(CORNERS)
set reports    $::env(REPORTS_DIR)
set path_limit 10

# Paths from ports assume 30% of the period outside the module, so the worst
# path that starts at a register is reported as well.
proc worst_path {scene args} {
  set paths [find_timing_paths -path_delay max -scenes $scene -group_path_count 1 {*}$args]
  if {[llength $paths] == 0} {
    error "no timing paths at corner $scene"
  }
  return [lindex $paths 0]
}

proc register_starts {} {
  return [all_registers -clock_pins]
}

# -----------------------------------------------------------------------------
# Slack as synthesized, then after fanout repair
# -----------------------------------------------------------------------------
foreach scene $scenes {
  set unbuffered($scene) [get_property [worst_path $scene] slack]
}

set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  incr cells
}

repair_design

set summary [open $reports/unit_timing.txt w]
puts $summary [format "%-24s %8s %12s %12s %12s %8s" module cells "setup raw" "setup rep" \
  "from regs" corner]
foreach scene $scenes {
  set path  [worst_path $scene]
  set slack [get_property $path slack]
  set internal [get_property [worst_path $scene -from [register_starts]] slack]
  puts $summary [format "%-24s %8d %12.3f %12.3f %12.3f %8s" $::env(DESIGN_NAME) $cells \
    $unbuffered($scene) $slack $internal $scene]
  set failing($scene) 0
  foreach path_end [find_timing_paths -path_delay max -scenes $scene \
                      -group_path_count 100000 -endpoint_path_count 1] {
    if {[get_property $path_end slack] < 0} {
      incr failing($scene)
    }
  }
}
foreach scene $scenes {
  set path [worst_path $scene]
  puts $summary [format "%-6s failing %6d  worst from %s to %s" $scene $failing($scene) \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
  set path [worst_path $scene -from [register_starts]]
  puts $summary [format "%-6s %14s  from regs %s to %s" $scene "" \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}
close $summary

# -----------------------------------------------------------------------------
# Path reports
# -----------------------------------------------------------------------------
foreach scene $scenes {
  report_checks -path_delay max -scenes $scene -group_path_count $path_limit \
    -endpoint_path_count 1 -fields {slew cap fanout} -digits 3 \
    > $reports/unit_paths_$scene.rpt
  report_checks -path_delay max -scenes $scene -from [register_starts] \
    -group_path_count $path_limit -endpoint_path_count 1 -fields {slew cap fanout} \
    -digits 3 >> $reports/unit_paths_$scene.rpt
}
