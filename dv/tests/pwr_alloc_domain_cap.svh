// Shared domain under a cap keeps each tenant's guarantee

`include "pwr_common.svh"
`include "lim_common.svh"

class pwr_alloc_domain_cap extends pwr_test_base;
  // Check code of domain 0 from the regulator pins
  lim_volt_model volt;
  int unsigned   boot_code  = LimBootVcodeReset;
  int unsigned   check_code = 0;
  int unsigned   code_moves = 0;

  function new(kpc_env env);
    super.new(env, "pwr_alloc_domain_cap");
    volt = new();
  endfunction

  // Follow the check code of domain 0 in every cycle
  virtual function void on_cycle(longint unsigned t);
    int unsigned u;
    volt.boot[0] = boot_code;
    u = volt.code(0, env.vif.vr_req[0], p.dom_state[0].vcode);
    volt.take(0, env.vif.vr_req[0], env.vif.vr_rsp[0]);
    if (u != check_code && t > 1) code_moves++;
    check_code = u;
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

  // Sustained limit in 1/64 A that gives at least the power at the domain's voltage code
  static function longint unsigned sust_for(real watts, longint unsigned code);
    return longint'(watts * 1024.0 * 65536.0 / real'(code * 5242)) + 1;
  endfunction

  // Limit power as the current limiter forms it
  static function longint unsigned limit_pwr(longint unsigned amps, longint unsigned code);
    return (amps * code * 5242) >> 16;
  endfunction

  // Let a sustained-limit write reach the caps and then an allocation
  task automatic wait_bucket_alloc();
    repeat (3) wait_alloc();
  endtask

  function void report(int policy, string what);
    progress($sformatf(
             "policy %0d, %s: core budgets %0d %0d %0d %0d, cap %0d, sustained power %0d",
             policy,
             what,
             last_core_budget[0],
             last_core_budget[1],
             last_core_budget[2],
             last_core_budget[3],
             run_in.dom_cap[0],
             run_in.dom_sust_pwr[0]
             ));
  endfunction

  virtual task run();
    progress("reset and configure, one bucket per period");
    pwr_start();
    wr(RegBucketWindows, 20);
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

    // DVFS stays off, so the checks run at BOOT_VCODE, programmed to the code the rail boots at
    boot_code = env.vr[0].code_now;
    pwr_wr(dom_addr(0, DomBootVcode), boot_code);
    set_ctrl(1'b1, 1'b0);
    wait_alloc();
    code_moves = 0;
    progress($sformatf("BOOT_VCODE of domain 0 set to the rail's boot code %0d", boot_code));

    for (int policy = 0; policy < 3; policy += 2) begin
      longint unsigned code;
      longint unsigned sust;
      real cut_w;
      pwr_wr(RegMode, (policy == 0) ? 32'h0000_0300 : 32'h0000_0302);
      pwr_wr(dom_addr(0, DomCapMax), 20 * 1024);
      wait_alloc();
      wait_alloc();
      report(policy, "domain cap 20 W");
      // The guaranteed 12 W stay whole and the surplus is cut to what the cap leaves
      expect_pair(0, 12.0, "cap 20 W");
      expect_core(2, 4.0, "cap 20 W");
      expect_core(3, 4.0, "cap 20 W");
      check(p.dom_oversub[0] == 1'b0, "domain 0 oversubscribed with its guarantees inside the cap");

      // Guarantees above the cap stay whole under the default sustained limit
      pwr_wr(dom_addr(0, DomCapMax), 10 * 1024);
      wait_alloc();
      wait_alloc();
      report(policy, "domain cap 10 W, sustained limit 0xFFFF");
      expect_pair(0, 12.0, "cap 10 W");
      expect_core(2, 0.0, "cap 10 W");
      expect_core(3, 0.0, "cap 10 W");
      check(p.dom_oversub[0] == 1'b0, "domain 0 flagged with guarantees inside its sustained limit");

      // Sustained limit of 10 W at the check code, below the guarantees
      code = check_code;
      sust = sust_for(10.0, code);
      pwr_wr(dom_addr(0, DomSustLimit), 32'(sust));
      wait_bucket_alloc();
      report(policy, $sformatf("domain cap 10 W, sustained limit %0d at code %0d", sust, code));
      check(code == boot_code && code_moves == 0, $sformatf(
            "domain 0 check code %0d moved %0d times with DVFS disabled, expected BOOT_VCODE %0d throughout",
            check_code,
            code_moves,
            boot_code
            ));
      check(run_in.dom_sust_pwr[0] == limit_pwr(sust, code), $sformatf(
            "sustained power %0d read by the allocator, expected %0d", run_in.dom_sust_pwr[0], limit_pwr(sust, code)));
      // Both guarantees cut to a common level under the sustained power, the surplus gets nothing
      cut_w = real'(limit_pwr(sust, code)) / 2048.0;
      expect_core(0, cut_w, "sustained limit 10 W");
      expect_core(1, cut_w, "sustained limit 10 W");
      expect_core(2, 0.0, "sustained limit 10 W");
      expect_core(3, 0.0, "sustained limit 10 W");
      check(p.dom_oversub[0] == 1'b1, "domain 0 not flagged with guarantees above its cap and sustained limit");

      // Restore the default sustained limit
      pwr_wr(dom_addr(0, DomSustLimit), 32'hFFFF);
      wait_bucket_alloc();
    end
    pwr_summary();
  endtask
endclass
