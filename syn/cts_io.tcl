# ============================================================================
# cts_io.tcl
# Virtual clock latency from the built clock tree
# ============================================================================

# Port budgets count from the register clock. Once the tree is built, the
# virtual clock takes the midpoint of the shortest and longest register clock
# latency of each corner, setup at WC and hold at BC, before the flow repairs
# timing. The flow has no step between the tree and that repair, so the
# repair procedure is wrapped.
proc macl_register_latency {scene} {
  sta::redirect_string_begin
  report_clock_latency -clocks core_clock -scenes $scene
  set text [sta::redirect_string_end]
  foreach line [split $text "\n"] {
    if {[regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $line -> low high]} {
      return [expr {($low + $high) / 2.0}]
    }
  }
  error "no register clock latency for $scene in:\n$text"
}

proc macl_set_io_latency {} {
  foreach {scene limit} {WC max BC min} {
    set latency [macl_register_latency $scene]
    puts [format "io_clock source latency -%s %.1f ps (%s)" $limit $latency $scene]
    set_clock_latency -source -$limit $latency [get_clocks io_clock]
  }
}

rename repair_timing_helper macl_flow_repair_timing_helper

proc repair_timing_helper {args} {
  macl_set_io_latency
  macl_flow_repair_timing_helper {*}$args
}
