# ============================================================================
# sta.tcl
# Pre-placement setup and hold of the synthesized netlist
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set reports    $::env(REPORTS_DIR)
set path_limit 2000

# Resets are not buffered before placement, so recovery and removal checks
# are left out and only data pins, macro pins and outputs are timed.
set sta_recovery_removal_checks_enabled 0

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------
set block      [ord::get_db_block]
set dbu        [$block getDbUnitsPerMicron]
set cells      0
set cell_area  0.0
set macro_area 0.0
array set macros {}

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area   [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros([$master getName])
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}

set summary [open $reports/synth_summary.rpt w]
puts $summary [format "%-24s %12d" "standard cells" $cells]
foreach name [lsort [array names macros]] {
  puts $summary [format "%-24s %12d" $name $macros($name)]
}
puts $summary [format "%-24s %12.1f" "cell area (um^2)" $cell_area]
puts $summary [format "%-24s %12.1f" "macro area (um^2)" $macro_area]
close $summary

# ----------------------------------------------------------------------------
# Setup at the slow corner, hold at the fast corner
# ----------------------------------------------------------------------------
set wns [open $reports/timing_wns.rpt w]
foreach {check path_delay corner} {setup max WC hold min BC} {
  set violators [llength [find_timing_paths -path_delay $path_delay -scenes $corner \
    -group_path_count 1000000 -endpoint_path_count 1 -slack_max -1e-6]]
  puts $wns [format "%-5s %-2s worst %9.1f  tns %11.1f  violators %6d" $check $corner \
    [sta::worst_slack -scene $corner -$path_delay] \
    [sta::total_negative_slack -scene $corner -$path_delay] $violators]
}
close $wns

report_checks -path_delay max -scenes WC -group_path_count $path_limit -endpoint_path_count 1 \
  -format end > $reports/timing_endpoints.rpt
report_checks -path_delay max -scenes WC -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $reports/timing_paths.rpt
report_checks -path_delay min -scenes BC -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $reports/timing_hold.rpt

# One line per endpoint: slack, logic levels, largest fanout, arrival,
# startpoint and endpoint. ABC buffers only the nets it maps, so a register
# that drives macro pins directly keeps its full fanout until placement.
set table [open $reports/timing_levels.rpt w]
puts $table [format "%9s %6s %6s %9s  %s" slack levels fanout arrival "startpoint -> endpoint"]
foreach path_end [find_timing_paths -path_delay max -scenes WC -group_path_count $path_limit \
                    -endpoint_path_count 1 -sort_by_slack] {
  set points [get_property $path_end points]
  set levels 0
  set fanout 0
  foreach point $points {
    set pin [get_property $point pin]
    if {[get_property $pin direction] ne "output" && ![$pin is_top_level_port]} {
      continue
    }
    if {[$pin is_driver]} {
      set loads [llength [get_pins -quiet -of_objects [get_nets -quiet -of_objects $pin] -filter "direction==input"]]
      set fanout [expr {max($fanout, $loads)}]
    }
    if {![$pin is_top_level_port]} {
      incr levels
    }
  }
  set start [get_property $path_end startpoint]
  if {![$start is_top_level_port]} {
    incr levels -1
  }
  puts $table [format "%9.1f %6d %6d %9.1f  %s -> %s" \
    [get_property $path_end slack] $levels $fanout \
    [get_property [lindex $points end] arrival] \
    [get_full_name $start] [get_full_name [get_property $path_end endpoint]]]
}
close $table

foreach file {synth_summary timing_wns} {
  puts [string trim [read [set channel [open $reports/$file.rpt]]]]
  close $channel
}
