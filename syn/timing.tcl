# =============================================================================
# timing.tcl : post-synthesis timing, area and macros per unit
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set unit_order  {regs fe ts fft pilot acq loop est eq meas fmt lock}
set required    $unit_order
set scenes      $::env(CORNERS)
set reports     $::env(REPORTS_DIR)
set path_limit  10
set all_paths   1000000

# -----------------------------------------------------------------------------
# Unit of an instance or pin
# -----------------------------------------------------------------------------
# Units are the kept modules u_<unit>. Ports and the glue of cpd_top count as
# the top.
proc unit_of {name} {
  if {[regexp {^u_([a-z0-9_]+)/} $name -> unit]} {
    return $unit
  }
  return top
}

# -----------------------------------------------------------------------------
# Slack as synthesized
# -----------------------------------------------------------------------------
proc worst_setup {scene} {
  set paths [find_timing_paths -path_delay max -scenes $scene -group_path_count 1]
  if {[llength $paths] == 0} {
    error "no timing paths at corner $scene"
  }
  return [get_property [lindex $paths 0] slack]
}

foreach scene $scenes {
  set unbuffered($scene) [worst_setup $scene]
}

# -----------------------------------------------------------------------------
# Cells, area and macros
# -----------------------------------------------------------------------------
# Counted on the netlist as synthesized, before any repair
set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]

# Units in the order of the datapath, then any unit not listed there
foreach inst [$block getInsts] {
  set found([unit_of [$inst getName]]) 1
}
set units {}
foreach unit $unit_order {
  if {[info exists found($unit)]} {
    lappend units $unit
  }
}
foreach unit [lsort [array names found]] {
  if {$unit ne "top" && [lsearch -exact $units $unit] < 0} {
    lappend units $unit
  }
}
foreach unit $required {
  if {[lsearch -exact $units $unit] < 0} {
    error "unit $unit has no cells after synthesis"
  }
}

foreach unit [concat $units top] {
  set cells($unit)   0
  set buffers($unit) 0
  set area($unit)    0.0
  set macros($unit)  0
}

foreach inst [$block getInsts] {
  set unit   [unit_of [$inst getName]]
  set master [$inst getMaster]
  set size   [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros($unit)
    set macro_types([$master getName]) 1
  } else {
    incr cells($unit)
    if {[string match sg13g2_buf_* [$master getName]]} {
      incr buffers($unit)
    }
  }
  set area($unit) [expr {$area($unit) + $size}]
}

# -----------------------------------------------------------------------------
# Fanout repair
# -----------------------------------------------------------------------------
# The netlist has unbuffered nets with over a thousand loads, which dominate the
# slack until the flow buffers them after floorplan. They are buffered here
# without placement. Removing the mapper's buffer chains first was tried and
# left nets of several hundred loads unrepaired, so the chains are kept.
repair_design

# -----------------------------------------------------------------------------
# Worst slack per unit and corner
# -----------------------------------------------------------------------------
# Each path counts for the unit of its endpoint.
foreach scene $scenes {
  foreach check {max min} {
    foreach unit [concat $units top] {
      set worst($scene,$check,$unit)    ""
      set violations($scene,$check,$unit) 0
    }
    set ends [find_timing_paths -path_delay $check -scenes $scene \
      -group_path_count $all_paths -endpoint_path_count 1 \
      -unique_paths_to_endpoint]
    if {[llength $ends] == 0} {
      error "no timing paths at corner $scene"
    }
    foreach path_end $ends {
      set pin   [get_full_name [get_property $path_end endpoint]]
      set slack [get_property $path_end slack]
      set unit  [unit_of $pin]
      set key   $scene,$check,$unit
      if {$slack < 0} {
        incr violations($key)
      }
      if {$worst($key) eq "" || $slack < $worst($key)} {
        set worst($key) $slack
        set worst_start($key) [get_full_name [get_property $path_end startpoint]]
        set worst_end($key)   $pin
      }
    }
  }
}

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
# Worst paths overall, then the worst setup path of each unit
foreach scene $scenes {
  set file $reports/synth_paths_$scene.rpt
  report_checks -path_delay max -scenes $scene -group_path_count $path_limit \
    -endpoint_path_count 1 -fields {slew cap fanout} -digits 3 > $file
  report_checks -path_delay min -scenes $scene -group_path_count $path_limit \
    -endpoint_path_count 1 -digits 3 >> $file
  foreach unit [concat $units top] {
    if {$worst($scene,max,$unit) ne ""} {
      report_checks -path_delay max -scenes $scene -to $worst_end($scene,max,$unit) \
        -fields {slew cap fanout} -digits 3 >> $file
    }
  }
}

proc format_slack {value} {
  if {$value eq ""} {
    return "-"
  }
  return [format %.3f $value]
}

set summary [open $reports/synth_summary.txt w]

puts $summary "Post-synthesis timing of cpd_top, clock clk [get_property [get_clocks clk] period] ns"
puts $summary "Worst setup slack as synthesized, before fanout repair:"
foreach scene $scenes {
  puts $summary [format "  %-6s %9.3f ns" $scene $unbuffered($scene)]
}
puts $summary ""
puts $summary "Cells and area as synthesized, slack after fanout repair:"
set header [format "%-6s %8s %8s %12s %6s" unit cells buffers "area um2" macros]
foreach scene $scenes {
  append header [format " %12s %8s %12s" "setup $scene" failing "hold $scene"]
}
puts $summary $header

set total_cells   0
set total_buffers 0
set total_area   0.0
set total_macros 0
foreach unit [concat $units top] {
  set line [format "%-6s %8d %8d %12.0f %6d" $unit $cells($unit) $buffers($unit) \
    $area($unit) $macros($unit)]
  foreach scene $scenes {
    append line [format " %12s %8d %12s" [format_slack $worst($scene,max,$unit)] \
      $violations($scene,max,$unit) [format_slack $worst($scene,min,$unit)]]
  }
  puts $summary $line
  incr total_cells   $cells($unit)
  incr total_buffers $buffers($unit)
  incr total_macros $macros($unit)
  set total_area [expr {$total_area + $area($unit)}]
}
puts $summary [format "%-6s %8d %8d %12.0f %6d" total $total_cells $total_buffers \
  $total_area $total_macros]
puts $summary ""
puts $summary "Macros: [lsort [array names macro_types]]"

foreach scene $scenes {
  puts $summary ""
  puts $summary "Worst setup path of each unit at corner $scene"
  puts $summary [format "%-6s %9s  %-60s %s" unit slack startpoint endpoint]
  foreach unit [concat $units top] {
    set key $scene,max,$unit
    if {$worst($key) ne ""} {
      puts $summary [format "%-6s %9.3f  %-60s %s" $unit $worst($key) \
        $worst_start($key) $worst_end($key)]
    }
  }
}

foreach scene $scenes {
  puts $summary ""
  puts $summary "Worst $path_limit setup paths at corner $scene"
  puts $summary [format "%9s  %-60s %s" slack startpoint endpoint]
  set paths [find_timing_paths -path_delay max -scenes $scene \
    -group_path_count $path_limit -endpoint_path_count 1 -sort_by_slack]
  foreach path_end [lrange $paths 0 [expr {$path_limit - 1}]] {
    set start [get_full_name [get_property $path_end startpoint]]
    set end   [get_full_name [get_property $path_end endpoint]]
    puts $summary [format "%9.3f  %-60s %s" [get_property $path_end slack] $start $end]
  }
}
close $summary
