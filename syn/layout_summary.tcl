# Summary of the routed design for check_layout.py, written next to the
# flow's own reports. Every figure is one line of name and value.

proc summary_time {value} {
  return [format "%.1f" [expr {$value}]]
}

proc summary_paths {out corner delay count} {
  set ends [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
    -group_path_count $count -endpoint_path_count 1]
  foreach end $ends {
    set slack [get_property $end slack]
    set start [get_full_name [get_property $end startpoint]]
    set stop [get_full_name [get_property $end endpoint]]
    puts $out "$corner $delay [summary_time $slack] $start $stop"
  }
}

set block [ord::get_db_block]
set out [open $::env(REPORTS_DIR)/6_layout_summary.rpt w]

# TIMING
puts $out "\[timing\]"
puts $out "period_ps [summary_time [get_property [lindex [all_clocks] 0] period]]"
foreach corner {WC BC} {
  set name [string tolower $corner]
  puts $out "setup_slack_${name}_ps [summary_time [worst_slack -max -scene $corner]]"
  puts $out "setup_tns_${name}_ps [summary_time [total_negative_slack -max -scene $corner]]"
  puts $out "hold_slack_${name}_ps [summary_time [worst_slack -min -scene $corner]]"
  puts $out "hold_tns_${name}_ps [summary_time [total_negative_slack -min -scene $corner]]"
}
puts $out "setup_failing_endpoints [sta::endpoint_violation_count max]"
puts $out "hold_failing_endpoints [sta::endpoint_violation_count min]"

# AREA
# Physical-only cells (fillers, taps, end caps) are left out of the counts.
set physical_only [find_physical_only_masters]
set cell_count 0
set cell_area 0.0
set macro_count 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  set area [expr {[$master getWidth] * [$master getHeight]}]
  incr cell_count
  set cell_area [expr {$cell_area + $area}]
  if {[$master isBlock]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  }
}
set dbu [expr {double([$block getDbUnitsPerMicron])}]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
set cell_area [expr {$cell_area / ($dbu * $dbu)}]
set macro_area [expr {$macro_area / ($dbu * $dbu)}]
puts $out "\[area\]"
puts $out "cells $cell_count"
puts $out [format "cell_area_um2 %.1f" $cell_area]
puts $out "macros $macro_count"
puts $out [format "macro_area_um2 %.1f" $macro_area]
puts $out [format "core_area_um2 %.1f" $core_area]
puts $out [format "utilization_pct %.1f" [expr {100.0 * $cell_area / $core_area}]]

# POWER
# Vectorless, at the default activity of the inputs.
puts $out "\[power\]"
foreach corner {WC BC} {
  set power [sta::design_power [sta::find_scene $corner]]
  puts $out [format "total_%s_w %.6g" [string tolower $corner] [lindex $power 3]]
}

# ROUTING
# A net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set drc_count 0
set drc_file [open $::env(REPORTS_DIR)/5_route_drc.rpt r]
while {[gets $drc_file line] >= 0} {
  if {[string match "violation type:*" [string trim $line]]} {
    incr drc_count
  }
}
close $drc_file
puts $out "\[routing\]"
puts $out "unrouted_nets $unrouted"
puts $out "drc_violations $drc_count"

# PATHS
puts $out "\[paths\]"
summary_paths $out WC max 10
summary_paths $out BC min 5
close $out
