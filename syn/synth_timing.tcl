# ============================================================================
# synth_timing.tcl : post-synthesis timing at every corner, by unit
# ============================================================================
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Resets are not buffered until placement, so only data pins are timed here.
# The reset net reaches tens of thousands of reset gates, and its slew is
# kept out of the data paths as well.
set_false_path -from [get_ports rst_n]
set_disable_timing [get_pins -of_objects [get_nets rst_n] -filter "direction == input"]

# High-fanout nets are buffered as the flow does before placement. The kept
# reset gates leave the reset and clear nets to this step, because ABC does
# not see their loads.
source $::env(PLATFORM_DIR)/setRC.tcl
repair_design -pre_placement

set group_limit    10
set endpoint_limit 200000
set closest_limit  1000
set report_lines   {}

proc out {line} {
  global report_lines
  puts $line
  lappend report_lines $line
}

# First hierarchy level of a pin: the unit instance it sits in
proc unit_of_name {name} {
  if {[regexp {^\\?([^./]+)[./]} $name -> unit]} {
    return $unit
  }
  return ""
}

# Cells that Yosys renamed (_1234_) are placed by the nets they drive
proc unit_of {pin} {
  if {[$pin is_top_level_port]} {
    return "(port)"
  }
  set instance [$pin instance]
  set unit [unit_of_name [get_full_name $instance]]
  if {$unit ne ""} {
    return $unit
  }
  foreach instance_pin [get_pins -of_objects $instance] {
    if {[get_property $instance_pin direction] ne "output"} {
      continue
    }
    foreach net [get_nets -quiet -of_objects $instance_pin] {
      set unit [unit_of_name [get_full_name $net]]
      if {$unit ne ""} {
        return $unit
      }
    }
  }
  if {[regexp {^_[0-9]+_$} [get_full_name $instance]]} {
    return "(unnamed)"
  }
  return "(top)"
}

# Cells between the launching and the capturing element
proc path_depth {path_end} {
  set depth 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {![$pin is_top_level_port] && [get_property $pin direction] eq "output"} {
      incr depth
    }
  }
  if {![[get_property $path_end startpoint] is_top_level_port]} {
    incr depth -1
  }
  return $depth
}

proc path_delay {path_end} {
  set points [get_property $path_end points]
  set first [get_property [lindex $points 0] arrival]
  set last [get_property [lindex $points end] arrival]
  return [expr {$last - $first}]
}

# ============================================================================
# Cells and area
# ============================================================================
set block       [ord::get_db_block]
set dbu         [$block getDbUnitsPerMicron]
set std_count   0
set std_area    0.0
set macro_count 0
set macro_area  0.0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr std_count
    set std_area [expr {$std_area + $area}]
  }
}

out ""
out "Synthesized $::env(DESIGN_NAME) at [format %.0f [get_property [get_clocks clk] period]] ps"
out ""
out [format "%-16s %10s %14s" "Cells" "Count" "Area (um2)"]
out [format "%-16s %10d %14.1f" "standard cells" $std_count $std_area]
out [format "%-16s %10d %14.1f" "RAM macros" $macro_count $macro_area]
out [format "%-16s %10d %14.1f" "total" [expr {$std_count + $macro_count}] [expr {$std_area + $macro_area}]]

# ============================================================================
# Slack per corner
# ============================================================================
out ""
out [format "%-8s %12s %14s %12s" "Corner" "WNS (ps)" "TNS (ps)" "Hold (ps)"]
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  set wns [expr {1e12 * [sta::worst_slack_scene $scene max]}]
  set tns [expr {1e12 * [sta::total_negative_slack_scene_cmd $scene max]}]
  set whs [expr {1e12 * [sta::worst_slack_scene $scene min]}]
  out [format "%-8s %12.1f %14.1f %12.1f" $corner $wns $tns $whs]
}

# ============================================================================
# Worst setup paths by unit
# ============================================================================
# Failing endpoints at the slow corner are grouped by the units holding
# their start and end points, and each group is shown by its worst path.
# Where nothing fails, the worst endpoints stand in for them.
set slow_corner [lindex $::env(CORNERS) 0]
set path_ends [find_timing_paths -path_delay max -scenes $slow_corner \
  -group_path_count $endpoint_limit -endpoint_path_count 1 -slack_max 0 -sort_by_slack]
if {[llength $path_ends] > 0} {
  set title "Failing endpoints at $slow_corner: [llength $path_ends]"
} else {
  set path_ends [find_timing_paths -path_delay max -scenes $slow_corner \
    -group_path_count $closest_limit -endpoint_path_count 1 -sort_by_slack]
  set title "No failing endpoint at $slow_corner, worst [llength $path_ends] shown"
}

set groups {}
foreach path_end $path_ends {
  set key "[unit_of [get_property $path_end startpoint]] [unit_of [get_property $path_end endpoint]]"
  if {![dict exists $groups $key]} {
    dict set groups $key [list $path_end 0 0.0]
  }
  lassign [dict get $groups $key] worst count tns
  dict set groups $key [list $worst [incr count] [expr {$tns + min(0.0, [get_property $path_end slack])}]]
}

out ""
out "$title, in [dict size $groups] unit pairs"
out ""
out [format "%-14s %-14s %9s %10s %12s %6s %10s" \
  "From" "To" "Endpoints" "WNS (ps)" "TNS (ps)" "Depth" "Delay (ps)"]
set shown 0
set details {}
foreach key [dict keys $groups] {
  if {$shown == $group_limit} {
    break
  }
  lassign [dict get $groups $key] path_end count tns
  lassign $key from to
  out [format "%-14s %-14s %9d %10.1f %12.1f %6d %10.1f" $from $to $count \
    [get_property $path_end slack] $tns [path_depth $path_end] [path_delay $path_end]]
  lappend details "  $from to $to"
  lappend details "    [get_full_name [get_property $path_end startpoint]]"
  lappend details "    [get_full_name [get_property $path_end endpoint]]"
  incr shown
}
if {$shown > 0} {
  out ""
  out "Worst path of each pair"
  foreach line $details {
    out $line
  }
}

# Worst register-to-register path of each corner
# Port paths carry the input and output budgets and can hide these.
out ""
out "Worst register-to-register path"
out ""
out [format "%-8s %12s %6s %10s" "Corner" "Slack (ps)" "Depth" "Delay (ps)"]
# A path end is read before the next search, which frees it.
set reg_details {}
foreach corner $::env(CORNERS) {
  set reg_ends [find_timing_paths -path_delay max -scenes $corner \
    -from [all_registers -clock_pins] -to [all_registers -data_pins] \
    -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $reg_ends] == 0} {
    out [format "%-8s %12s" $corner "none"]
    continue
  }
  set path_end [lindex $reg_ends 0]
  out [format "%-8s %12.1f %6d %10.1f" $corner [get_property $path_end slack] \
    [path_depth $path_end] [path_delay $path_end]]
  if {$reg_details eq {}} {
    lappend reg_details "  [get_full_name [get_property $path_end startpoint]]"
    lappend reg_details "  [get_full_name [get_property $path_end endpoint]]"
  }
}
foreach line $reg_details {
  out $line
}

set report [open $::env(REPORTS_DIR)/synth_timing.txt w]
puts $report [join $report_lines "\n"]
close $report

# Full reports of the worst paths beside the summary
report_checks -path_delay max -scenes $slow_corner -group_path_count $group_limit \
  -endpoint_path_count 1 -fields {fanout} -format full > $::env(REPORTS_DIR)/synth_paths.txt
report_checks -path_delay max -scenes $slow_corner \
  -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 1 -endpoint_path_count 1 -fields {fanout} -format full \
  > $::env(REPORTS_DIR)/synth_reg_paths.txt
