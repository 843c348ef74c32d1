# ============================================================================
# signoff.tcl
# Routed timing, routing and port checks per corner
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "no extracted parasitics in $spef"
}
read_spef $spef
set_propagated_clock [all_clocks]

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# ----------------------------------------------------------------------------
# Timing per corner
# ----------------------------------------------------------------------------
puts $report "== timing"
foreach corner {WC BC} {
  foreach {check path_delay} {setup max hold min} {
    set violators [llength [find_timing_paths -path_delay $path_delay -scenes $corner \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max -1e-6]]
    puts $report [format "%-5s %-2s worst %.1f tns %.1f violators %d" $check $corner \
      [sta::worst_slack -scene $corner -$path_delay] \
      [sta::total_negative_slack -scene $corner -$path_delay] $violators]
  }
}

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
# A signal net with two or more terminals and no wire is unrouted.
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "== routing"
puts $report "nets $nets unrouted $unrouted"

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# The constraints as the timer holds them are written out and read back in a
# child interpreter that records only the port delays.
set sdc_file $::env(OBJECTS_DIR)/6_signoff.sdc
write_sdc $sdc_file

# A delay without -reference_pin was never moved onto the built clock tree.
array set port_delay {}
array set port_unreferenced {}
proc record_delay {value args} {
  set limits {min max}
  if {"-min" in $args} {
    set limits min
  } elseif {"-max" in $args} {
    set limits max
  }
  foreach port [lindex $args end] {
    foreach limit $limits {
      set ::port_delay($limit,$port) $value
    }
    if {"-reference_pin" ni $args} {
      set ::port_unreferenced($port) 1
    }
  }
}

set reader [interp create -safe]
$reader alias set_input_delay record_delay
$reader alias set_output_delay record_delay
$reader eval {
  proc get_ports {names} {return $names}
  proc unknown {args} {}
}
$reader eval [read [set channel [open $sdc_file]]]
close $channel
interp delete $reader

puts $report "== ports"
set clock_port [get_full_name [get_ports clk_i]]
foreach direction {input output} {
  set ports [expr {$direction eq "input" ? [all_inputs] : [all_outputs]}]
  set bits 0
  set missing 0
  set unreferenced 0
  array set values {min {} max {}}
  foreach object $ports {
    set port [get_full_name $object]
    if {$port eq $clock_port} {
      continue
    }
    incr bits
    if {[info exists port_unreferenced($port)]} {
      incr unreferenced
    }
    foreach limit {min max} {
      if {[info exists port_delay($limit,$port)]} {
        lappend values($limit) $port_delay($limit,$port)
      } else {
        incr missing
      }
    }
  }
  set line "$direction bits $bits missing $missing unreferenced $unreferenced"
  foreach limit {min max} {
    set sorted [lsort -real $values($limit)]
    if {[llength $sorted] == 0} {
      set sorted {nan}
    }
    append line [format " %s %.1f %.1f" $limit [lindex $sorted 0] [lindex $sorted end]]
  }
  puts $report $line
  array unset values
}

close $report
puts [string trim [read [set channel [open $::env(REPORTS_DIR)/6_signoff.rpt]]]]
close $channel
