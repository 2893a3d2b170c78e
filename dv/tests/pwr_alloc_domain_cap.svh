// Shared domain under a cap keeps each tenant's guarantee

`include "pwr_common.svh"

class pwr_alloc_domain_cap extends pwr_test_base;
  function new(kpc_env env);
    super.new(env, "pwr_alloc_domain_cap");
  endfunction

  function void expect_core(int unsigned c, real watts, string what);
    real seen = real'(last_core_budget[c]) / 1024.0;
    check(seen >= watts - 0.05 && seen <= watts + 0.05, $sformatf(
          "%s: core %0d budget %0.3f W, expected %0.3f W", what, c, seen, watts));
  endfunction

  function void expect_pair(int unsigned c, real watts, string what);
    real seen = real'(last_core_budget[c] + last_core_budget[c+1]) / 1024.0;
    check(seen >= watts - 0.05 && seen <= watts + 0.05, $sformatf(
          "%s: cores %0d and %0d budgets sum to %0.3f W, expected %0.3f W", what, c, c + 1, seen, watts));
  endfunction

  virtual task run();
    progress("reset and configure");
    pwr_start();
    pwr_timebase(200, 20);
    program_weights();
    pwr_wr(RegSocketLimit, 100 * 1024);
    pwr_wr(RegMode, 32'h0000_0300);
    foreach (env.core[c]) begin
      int unsigned part = (c < 2) ? 0 : ((c < 4) ? 1 : 2);
      env.core[c].set_activity(1.0);
      if (part != 0) pwr_wr(core_map_addr(c), part);
    end
    // Partition 0 holds a 12 W guarantee on two cores, partition 1 wants 30 W on the same rail
    set_part(0, 12.0, 12.0);
    set_part(1, 30.0, 0.0);
    set_part(2, 0.0, 0.0);
    pwr_wr(dom_addr(0, DomCapMax), 20 * 1024);
    set_ctrl(1'b1, 1'b0);

    for (int policy = 0; policy < 3; policy += 2) begin
      pwr_wr(RegMode, (policy == 0) ? 32'h0000_0300 : 32'h0000_0302);
      pwr_wr(dom_addr(0, DomCapMax), 20 * 1024);
      wait_alloc();
      wait_alloc();
      progress($sformatf(
               "policy %0d, domain cap 20 W: core budgets %0d %0d %0d %0d",
               policy,
               last_core_budget[0],
               last_core_budget[1],
               last_core_budget[2],
               last_core_budget[3]
               ));
      // The guaranteed 12 W stay whole and the surplus is cut to what the cap leaves
      expect_pair(0, 12.0, "cap 20 W");
      expect_core(2, 4.0, "cap 20 W");
      expect_core(3, 4.0, "cap 20 W");
      check(p.dom_oversub[0] == 1'b0, "domain 0 oversubscribed with its guarantees inside the cap");

      // Guarantees alone above the cap
      pwr_wr(dom_addr(0, DomCapMax), 10 * 1024);
      wait_alloc();
      wait_alloc();
      progress($sformatf(
               "policy %0d, domain cap 10 W: core budgets %0d %0d %0d %0d",
               policy,
               last_core_budget[0],
               last_core_budget[1],
               last_core_budget[2],
               last_core_budget[3]
               ));
      expect_core(0, 5.0, "cap 10 W");
      expect_core(1, 5.0, "cap 10 W");
      expect_core(2, 0.0, "cap 10 W");
      expect_core(3, 0.0, "cap 10 W");
      check(p.dom_oversub[0] == 1'b1, "domain 0 not flagged with guarantees above its cap");
    end
    pwr_summary();
  endtask
endclass
