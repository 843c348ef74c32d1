// ============================================================================
// dispatch.svh
// Test names to test tasks
// ============================================================================

task automatic run_test(string name);
  bit known;

  case (name)
    "random_full":        test_random_full();
    "structured_counter": test_structured(KIND_COUNTER);
    "structured_ascii":   test_structured(KIND_ASCII);
    "structured_prefix":  test_structured(KIND_PREFIX);
    "lanes":              test_lanes();
    "edges":              test_edges();
    "suffix":             test_suffix();
    "near_miss":          test_near_miss();
    "every_offset":       test_every_offset();
    "boundary":           test_boundary();
    "short_packets":      test_short_packets();
    "framing":            test_framing();
    "oversize":           test_oversize();
    "idle_gaps":          test_idle_gaps();
    "backpressure":       test_backpressure();
    "disable_reload":     test_disable_reload();
    "busy_traffic":       test_busy_traffic();
    "busy_idle":          test_busy_idle();
    "readback":           test_readback();
    "register_errors":    test_register_errors();
    "reset_traffic":      test_reset_traffic();
    "reset_first_cycle":  test_reset_first_cycle();
    "random_init":        test_random_init();
    "irq_counters":       test_irq_counters();
    "latency":            test_latency();
    "throughput":         test_throughput();
    "records":            test_records();
    "slack_burst":        test_slack_burst();
    "count_saturation":   test_count_saturation();
    "garbage_tables":     test_garbage_tables();
    "partial_sets":       test_partial_sets();
    "stopped_rise":       test_stopped_rise();
    "split_write":        test_split_write();
    "framing_clear":      test_framing_clear();
    "tbl_cmd_unused":     test_tbl_cmd_unused();
    "soak":               test_soak(0);
    "soak_reset":         test_soak(1);
    "readback_hold":      test_readback_hold();
    "readback_reset":     test_readback_reset();
    "event_layout":       test_event_layout();
    "keep_lanes":         test_keep_lanes();
    "count_zero":         test_count_zero();
    "exact_slack":        test_exact_slack();
    "busy_stopping":      test_busy_stopping();
    "counters_held":      test_counters_held();
    "decode_scan":        test_decode_scan();
    "axi_reset":          test_axi_reset();
    "stopped_window":     test_stopped_window();
    "long_packet":        test_long_packet();
    default: begin
      run_probe_test(name, known);
      if (!known) fail($sformatf("unknown test %s", name));
    end
  endcase
endtask
