// ============================================================================
// macl_env.svh
// Top-level testbench environment
// ============================================================================

  class macl_env;
    virtual macl_tb_if  vif;
    macl_rng            rng;
    macl_timeline       tl;
    macl_ruleset        rs;
    macl_rule_gen       rgen;
    macl_key_gen        kgen;
    macl_rule_compiler  comp;
    macl_scoreboard     sb;
    macl_key_driver     drv;
    macl_result_monitor mon;
    macl_axi_master     axi;

    function new(virtual macl_tb_if vif, bit [63:0] seed, int unsigned rules_per_module);
      this.vif = vif;
      rng = new(seed);
      tl = new(rules_per_module);
      rs = new(rules_per_module);
      rgen = new(rng.fork_child());
      kgen = new(rng.fork_child(), rs, rgen);
      comp = new(rules_per_module);
      sb = new(tl);
      drv = new(vif, kgen, sb, rng.fork_child());
      mon = new(vif, sb, rng.fork_child());
      axi = new(vif, rng.fork_child(), tl, rs);
    endfunction

    task start();
      fork
        drv.run();
        mon.run();
      join_none
    endtask

    function int errors();
      return sb.errors + mon.errors + axi.errors;
    endfunction
  endclass
