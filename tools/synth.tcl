# gatesyn script: gatesyn tools/synth.tcl TOP FILELIST SDC OUT_DIR THREADS [DEFINE..]
# Reports go to standard output and messages to standard error. The summary
# that the report check reads is written to OUT_DIR/summary.rpt.

lassign $argv top filelist sdc out_dir threads
set defines [lrange $argv 5 end]

if {![info exists env(FLOW_HOME)]} {
  error "FLOW_HOME is not set, so the ASAP7 platform cannot be found"
}
set platform $env(FLOW_HOME)/platforms/asap7

# LIBRARIES
# Slow corner, regular Vt. The cell libraries come first because the first
# library sets the time unit (ps), and the macros follow.
set lib_dir $platform/lib/NLDM
set macros {fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46}
set libs [list \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib]
foreach macro $macros {
  lappend libs $lib_dir/$macro.lib
}
set lefs [list \
  $platform/lef/asap7_tech_1x_201209.lef \
  $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef]
foreach macro $macros {
  lappend lefs $platform/lef/$macro.lef
}
foreach file [concat $libs $lefs] {
  if {![file exists $file]} {
    error "missing platform file $file"
  }
}

set_thread_count $threads
read_liberty $libs
read_lef $lefs

# Cells that the platform keeps out of its own flow: the smallest drive
# strengths, scan flops and clock gates.
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# SOURCES
set sources {}
set list_file [open $filelist r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend sources $line
}
close $list_file

set rtl_options [list -top $top]
foreach define $defines {
  lappend rtl_options -define $define
}
read_rtl {*}$rtl_options $sources

# A register keeps its polarity, so that equivalence checks map one to one.
set_design_rules -same_polarity

read_sdc $sdc

# The timing that make synth checks (report_checks) takes the netlist as
# written, with wires by fan-out, while synthesis steers by its estimate of
# the layout, which counts on layout to rebuild the buffer trees of wide nets
# and so leaves weak drivers on them. Synthesis therefore builds those trees
# itself (hand_over 0, pin_trees 4) and aims at 80 % of the period. This
# tightens what synthesis builds for, and the check still times the full
# period of the SDC.
set_layout_estimate -figures {aim 0.80 hand_over 0 pin_trees 4}

# The inner stages guide the equivalence check of the routed netlist, and
# leave the netlist as it is.
synthesize -stages $out_dir/stages

# NETLIST
file mkdir $out_dir
write_netlist $out_dir/$top.v

# The fate of every register bit, so that constant and removed bits can be traced
write_register_record -declared $out_dir/registers.tsv

# REPORTS
puts "== RESULTS"
report_results
puts "== WORST PATHS"
report_checks -path_count 20 -as_given
puts "== WORST ENDPOINTS"
report_checks -format end -path_count 200 -as_given
puts "== AREA"
report_design_area
report_cell_usage -flat

# SUMMARY
# Startpoint of an endpoint's worst path: the start in its fan-in whose
# output has the least slack.
proc path_start {end_pin} {
  set best_name ""
  set best_slack 1e30
  foreach start [get_fanin -to $end_pin -startpoints_only] {
    set outputs [list $start]
    if {![get_property $start is_port]} {
      set outputs [get_pins -of_objects [$start instance] -filter "direction == output"]
    }
    foreach pin $outputs {
      set slack [get_property $pin slack_max]
      if {$slack < $best_slack} {
        set best_slack $slack
        set best_name [get_full_name $start]
      }
    }
  }
  return $best_name
}

set endpoints [concat [all_registers -data_pins] [all_outputs]]
foreach cell [get_cells *] {
  if {[get_property $cell is_macro]} {
    foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
      lappend endpoints $pin
    }
  }
}
set timed {}
set failing 0
foreach pin $endpoints {
  set slack [get_property $pin slack_max]
  if {$slack < 1e29} {
    lappend timed [list [get_full_name $pin] $slack $pin]
    if {$slack < 0} {
      incr failing
    }
  }
}
set timed [lsort -real -index 1 $timed]

set cell_count 0
set cell_area 0.0
set macro_count 0
set macro_area 0.0
foreach cell [get_cells *] {
  incr cell_count
  set area [get_property $cell area]
  set cell_area [expr {$cell_area + $area}]
  if {[get_property $cell is_macro]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  }
}
# The macros count among the registers, so they are taken out here.
set flop_count 0
foreach cell [all_registers -cells -edge_triggered] {
  if {![get_property $cell is_macro]} {
    incr flop_count
  }
}

set summary [open $out_dir/summary.rpt w]
puts $summary "\[timing\]"
puts $summary [format "period_ps %.1f" [get_property [get_clocks clk] period]]
puts $summary [format "worst_setup_slack_ps %.1f" [worst_slack -max -as_given]]
puts $summary [format "total_negative_slack_ps %.1f" [total_negative_slack -max -as_given]]
puts $summary "timed_endpoints [llength $timed]"
puts $summary "failing_endpoints $failing"
puts $summary "\[area\]"
puts $summary "cells $cell_count"
puts $summary [format "cell_area_um2 %.1f" $cell_area]
puts $summary [format "macro_area_um2 %.1f" $macro_area]
puts $summary "flops $flop_count"
puts $summary "macros $macro_count"
puts $summary "\[paths\]"
foreach entry [lrange $timed 0 19] {
  lassign $entry name slack pin
  puts $summary [format "%.1f %s %s" $slack [path_start $pin] $name]
}
close $summary
