// ============================================================================
// macl_upd_regs_tests.svh
// Register, AXI and reset tests of the update bench
// ============================================================================

  task automatic run_regs_test(string name);
    case (name)
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
