# ============================================================================
# cts_io.tcl
# Port delays moved to the built register clock
# ============================================================================

# Port budgets count from the register clock. Once the tree is built, every
# port delay is moved from the ideal virtual clock to the clock at the
# register whose WC latency is nearest the midpoint of the shortest and
# longest, so each corner uses its own latency. The flow has no step between
# the tree and its timing repair, so the repair procedure is wrapped.
# The flow clears SDC_FILE from the environment of this stage and sources
# this file inside a procedure, so the budgets are read at global level.
uplevel #0 [list source [file join [file dirname [info script]] port_budgets.tcl]]

proc macl_latency_midpoint {scene} {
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

proc macl_reference_pin {} {
  set target [macl_latency_midpoint WC]
  sta::redirect_string_begin
  report_worst_slack -max
  sta::redirect_string_end

  set best ""
  set best_latency 0.0
  foreach pin [all_registers -clock_pins] {
    foreach vertex [$pin vertices] {
      set path [sta::vertex_worst_arrival_path_rf $vertex rise max]
      if {$path eq "NULL"} {
        continue
      }
      set latency [sta::format_time [$path arrival] 3]
      if {$best eq "" || abs($latency - $target) < abs($best_latency - $target)} {
        set best $pin
        set best_latency $latency
      }
    }
  }
  if {$best eq ""} {
    error "no register clock pin with a clock arrival"
  }
  puts [format "port delays refer to %s, WC latency %.1f ps, midpoint %.1f ps" \
    [get_full_name $best] $best_latency $target]
  return $best
}

proc macl_move_port_delays {} {
  set pin [macl_reference_pin]
  unset_input_delay -clock io_clock [delete_from_list [all_inputs] [get_ports clk_i]]
  unset_output_delay -clock io_clock [all_outputs]
  macl_port_delays -clock core_clock -reference_pin $pin
}

rename repair_timing_helper macl_flow_repair_timing_helper

# Hold repair with its margin on every inter-unit port of the update engine
# needs more buffers than the default cap of 20 % of the instances.
proc repair_timing_helper {args} {
  macl_move_port_delays
  macl_flow_repair_timing_helper {*}$args -max_buffer_percent 50
}
