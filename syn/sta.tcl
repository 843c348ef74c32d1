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

# ----------------------------------------------------------------------------
# Path shape
# ----------------------------------------------------------------------------
# Cells between the start and end pins, and the largest fanout on the path.
# ABC buffers only the nets it maps, so a register that drives macro pins
# directly keeps its full fanout until placement. A top-level port has no
# net of its own in the network, so its net is found by name.
proc path_shape {path_end} {
  set levels 0
  set fanout 0
  foreach point [get_property $path_end points] {
    set pin  [get_property $point pin]
    set port [$pin is_top_level_port]
    if {[get_property $pin direction] ne "output" && !$port} {
      continue
    }
    if {[$pin is_driver]} {
      if {$port} {
        set net [get_nets -quiet [get_full_name $pin]]
      } else {
        set net [get_nets -quiet -of_objects $pin]
      }
      if {[llength $net]} {
        set loads [llength [get_pins -quiet -of_objects $net -filter "direction==input"]]
        set fanout [expr {max($fanout, $loads)}]
      }
    }
    if {!$port} {
      incr levels
    }
  }
  if {![[get_property $path_end startpoint] is_top_level_port]} {
    incr levels -1
  }
  return [list $levels $fanout]
}

# ----------------------------------------------------------------------------
# Worst setup path per stage
# ----------------------------------------------------------------------------
# Register and macro data pins go to the first row whose pattern matches the
# instance name. Pins that no row claims are reported as Other, which keeps a
# renamed register in the table. A unit that synthesis flattens is joined to
# its parent by a dot instead of a slash, hence the ? after each unit name.
set stages {
  {Inputs to K0}        {u_frontend?k0_*}
  {K0 to K1}            {u_frontend?k1_* u_frontend?sport_k1_o* u_frontend?dport_k1_o*}
  {K1 to K2}            {u_frontend?k2_*}
  {K2 to K3}            {u_frontend?*_k3_o* u_update_engine?*_k3_*}
  {K3 to T0}            {g_bank*u_stride_bank?addr_q* g_bank*u_stride_bank??en_q*
                         g_bank*u_stride_bank?wmask_q* g_bank*u_stride_bank?g_table*wbit_q*
                         u_update_engine?u_override?cand_t0_q*}
  {T0 to T1}            {g_bank*u_stride_bank?*u_macro/*}
  {T1 to R1}            {g_bank*u_match_reduce?g_slice*}
  {R1 to R2}            {g_bank*u_match_reduce?module_vec_q* g_bank*u_match_reduce?search_q*
                         g_bank*u_match_reduce?tap_*}
  {R2 to P4}            {g_bank*u_match_reduce?g_module*}
  {P4 to G}             {u_resolver?*_g_q*}
  {G to A1}             {u_resolver?*_a1_q* u_resolver?u_action_ram?*}
  {A1 to A2}            {u_resolver?*_a2_*}
  {A2 to O}             {u_resolver?u_result_fifo?*}
  {Context delay lines} {*_delay*}
  {Key front end}       {u_frontend?*}
  {Update engine}       {u_update_engine?*}
  {Register block}      {u_csr?*}
  {Range bank}          {u_range_bank?*}
  {Reset synchronizer}  {u_reset_sync?*}
}

# A wrapper script for another top names its own stages
if {[info exists top_stages]} {
  set stages $top_stages
}

set labels {}
foreach {label patterns} $stages {
  lappend labels $label
  set endpoints($label) {}
}
lappend labels Other
set endpoints(Other) {}

foreach pin [all_registers -data_pins] {
  if {[get_name $pin] in {RESETN SETN}} {
    continue
  }
  set name [get_full_name $pin]
  set row  Other
  foreach {label patterns} $stages {
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        set row $label
        break
      }
    }
    if {$row ne "Other"} {
      break
    }
  }
  lappend endpoints($row) $pin
}
lappend labels Outputs
set endpoints(Outputs) [all_outputs]

set table [open $reports/timing_stages.rpt w]
puts $table [format "%-20s %9s %6s %9s  %s" stage slack cells endpoints "startpoint -> endpoint"]
foreach label $labels {
  set count [llength $endpoints($label)]
  if {$count == 0} {
    if {$label ne "Other"} {
      puts $table [format "%-20s %9s %6s %9d  no endpoints" $label - - 0]
    }
    continue
  }
  set worst {}
  foreach path_end [find_timing_paths -to $endpoints($label) -path_delay max -scenes WC \
                      -group_path_count 1 -endpoint_path_count 1] {
    if {$worst eq "" || [get_property $path_end slack] < [get_property $worst slack]} {
      set worst $path_end
    }
  }
  if {$worst eq ""} {
    puts $table [format "%-20s %9s %6s %9d  no constrained path" $label - - $count]
    continue
  }
  puts $table [format "%-20s %9.1f %6d %9d  %s -> %s" $label [get_property $worst slack] \
    [lindex [path_shape $worst] 0] $count [get_full_name [get_property $worst startpoint]] \
    [get_full_name [get_property $worst endpoint]]]
}
close $table

# ----------------------------------------------------------------------------
# Worst endpoints
# ----------------------------------------------------------------------------
set table [open $reports/timing_levels.rpt w]
puts $table [format "%9s %6s %6s %9s  %s" slack levels fanout arrival "startpoint -> endpoint"]
foreach path_end [find_timing_paths -path_delay max -scenes WC -group_path_count $path_limit \
                    -endpoint_path_count 1 -sort_by_slack] {
  lassign [path_shape $path_end] levels fanout
  puts $table [format "%9.1f %6d %6d %9.1f  %s -> %s" \
    [get_property $path_end slack] $levels $fanout \
    [get_property [lindex [get_property $path_end points] end] arrival] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}
close $table

foreach file {synth_summary timing_wns timing_stages} {
  puts [string trim [read [set channel [open $reports/$file.rpt]]]]
  close $channel
}
