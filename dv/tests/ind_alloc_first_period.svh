// First allocation after reset

`ifndef IND_ALLOC_FIRST_PERIOD_SVH
`define IND_ALLOC_FIRST_PERIOD_SVH
`include "pwr_common.svh"
`include "lim_common.svh"

class ind_alloc_first_period extends pwr_test_base;
  localparam int unsigned Domains = 2;
  localparam int unsigned BucketWindows = 60;
  localparam int unsigned AllocsAfterCap = 3;

  // Tenants of two shared domains
  int unsigned dom_of[Domains] = '{0, 5};
  longint guar_lsb[Domains];
  longint cap_lsb[Domains];
  longint sust_reg[MaxDomains];
  longint sust_plan[MaxDomains];
  longint bound_lsb[Domains];
  longint unsigned sust_write_cycle = 0;

  // Check code of every domain from BOOT_VCODE and the regulator pins
  lim_volt_model volt;
  int unsigned boot_code[MaxDomains];
  int unsigned u[MaxDomains];
  longint unsigned rst_release = 0;
  longint unsigned sust_checks = 0;
  int unsigned sust_errors = 0;

  // First caps and allocations
  longint unsigned first_bucket = 0;
  bit bucket_seen = 1'b0;
  int unsigned allocs_before = 0;
  int unsigned allocs_after = 0;
  bit cap_done[MaxDomains];
  int unsigned short_allocs = 0;
  real worst_short_w = 0.0;

  function new(kpc_env env);
    super.new(env, "ind_alloc_first_period");
    volt = new();
    foreach (boot_code[d]) boot_code[d] = LimBootVcodeReset;
  endfunction

  // First cycle after the block reset, the cycle in which the limit-power pipeline reads domain 0
  task automatic reset_watch();
    virtual kpc_pwr_probe_if pr = kpc_ref_pkg::probe;
    bit low = 1'b0;
    forever begin
      @(posedge env.vif.clk);
      if (pr.rst_n !== 1'b1) low = 1'b1;
      else if (low) begin
        rst_release = env.vif.cycle;
        low = 1'b0;
      end
    end
  endtask

  // Limit power at a code
  static function longint unsigned limit_pwr(longint unsigned amps, longint unsigned code);
    return (amps * code * 5242) >> 16;
  endfunction

  // Check whether the first cap is out: the allowance computed from cycle a is stored at the end of
  // cycle a + 36, and the cap is shown two cycles after the next read of the domain
  function bit cap_computed(int unsigned d, longint unsigned t);
    longint unsigned a, t1;
    if (!bucket_seen) return 1'b0;
    a  = first_bucket + 5 + 12 + 37 * d;
    t1 = a + 37;
    while ((t1 - rst_release) % MaxDomains != d) t1++;
    return t >= t1 + 2;
  endfunction

  // Set the limiter inputs of the allocation
  virtual function void on_cycle(longint unsigned t);
    // Check code of this cycle, then the acknowledges it takes
    foreach (u[d]) begin
      volt.boot[d] = boot_code[d];
      u[d] = volt.code(d, env.vif.vr_req[d], p.dom_state[d].vcode);
      volt.take(d, env.vif.vr_req[d], env.vif.vr_rsp[d]);
    end

    // Check the limit power once steady
    if (t > sust_write_cycle + 2 * MaxDomains + 8) begin
      for (int d = 0; d < int'(MaxDomains); d++) begin
        longint unsigned pl = limit_pwr(sust_reg[d], u[d]);
        sust_checks++;
        // Report the first mismatches
        if (p.dom_sust_pwr[d] != pwr_t'(pl)) begin
          sust_errors++;
          if (sust_errors <= 8)
            error($sformatf(
                  "cycle %0d: domain %0d sustained power %0d, expected %0d for SUST_LIMIT %0d at code %0d",
                  t,
                  d,
                  p.dom_sust_pwr[d],
                  pl,
                  sust_reg[d],
                  u[d]
                  ));
          else errors++;
        end
      end
    end
    if (p.tick.bucket && !bucket_seen) begin
      longint unsigned from = t;
      bucket_seen  = 1'b1;
      first_bucket = t;
      while (!cap_computed(0, from)) from ++;
      progress($sformatf("first bucket strobe, first cap of domain 0 visible from cycle %0d", from));
    end
    if (!alloc_running || t != period_cycle + 1) return;
    for (int d = 0; d < int'(MaxDomains); d++) begin
      longint unsigned pl = limit_pwr(sust_reg[d], u[d]);
      cap_done[d] = cap_computed(d, t);
      if (!cap_done[d]) begin
        check(p.dom_cap[d] == pwr_t'(dom_cap_max[d]), $sformatf(
              "cycle %0d: domain %0d cap %0d before its first cap, CAP_MAX is %0d", t, d, p.dom_cap[d], dom_cap_max[d]
              ));
        run_in.dom_cap[d] = dom_cap_max[d];
      end else begin
        check(longint'(p.dom_cap[d]) <= dom_cap_max[d], $sformatf(
              "cycle %0d: domain %0d cap %0d above CAP_MAX %0d", t, d, p.dom_cap[d], dom_cap_max[d]));
        check(p.dom_cap[d] <= p.dom_sust_pwr[d], $sformatf(
              "cycle %0d: domain %0d cap %0d above its sustained limit power %0d", t, d, p.dom_cap[d], p.dom_sust_pwr[d]
              ));
      end
      // Use the limit power from reset on
      run_in.dom_sust_pwr[d] = pl;
    end
  endfunction

  // Check every guarantee
  virtual function void on_alloc(longint unsigned t);
    string when;
    if (cap_done[dom_of[0]] && cap_done[dom_of[Domains-1]]) allocs_after++;
    else allocs_before++;
    when = (allocs_after > 0) ? $sformatf("allocation %0d after the first caps", allocs_after) :
        $sformatf("allocation %0d after reset, before the first caps", allocs_before);
    for (int k = 0; k < int'(Domains); k++) begin
      int unsigned d = dom_of[k];
      int unsigned base = 4 * d;
      longint guaranteed = last_core_budget[base] + last_core_budget[base+1];
      longint greedy = last_core_budget[base+2] + last_core_budget[base+3];
      progress($sformatf(
               "%s: domain %0d guaranteed tenant %0.3f W of %0.3f W, other tenant %0.3f W, cap %0d, oversub %0d",
               when,
               d,
               real'(guaranteed) / 1024.0,
               real'(guar_lsb[k]) / 1024.0,
               real'(greedy) / 1024.0,
               run_in.dom_cap[d],
               p.dom_oversub[d]
               ));
      // Allow the core phase residue of one LSB per core
      if (guaranteed < bound_lsb[k] - 1) begin
        short_allocs++;
        if (real'(bound_lsb[k] - guaranteed) / 1024.0 > worst_short_w)
          worst_short_w = real'(bound_lsb[k] - guaranteed) / 1024.0;
      end
      check(guaranteed >= bound_lsb[k] - 1 && guaranteed <= bound_lsb[k], $sformatf(
            "cycle %0d, %s: domain %0d guaranteed tenant has %0d LSB, expected %0d (guarantee %0d, cap %0d, sustained %0d)",
            t,
            when,
            d,
            guaranteed,
            bound_lsb[k],
            guar_lsb[k],
            run_in.dom_cap[d],
            run_in.dom_sust_pwr[d]
            ));
      check(greedy == 0, $sformatf(
            "cycle %0d, %s: domain %0d other tenant has %0d LSB while the guarantee alone exceeds the cap",
            t,
            when,
            d,
            greedy
            ));
      check(p.dom_oversub[d] == (guar_lsb[k] > bound_lsb[k]), $sformatf(
            "cycle %0d, %s: domain %0d oversubscription flag %0d with a guarantee of %0d and max(C, S) of %0d",
            t,
            when,
            d,
            p.dom_oversub[d],
            guar_lsb[k],
            bound_lsb[k]
            ));
    end
  endfunction

  virtual task run();
    progress("reset; tenants and domain caps written before the first period strobe");
    foreach (sust_reg[d]) begin
      sust_reg[d]  = 16'hFFFF;
      sust_plan[d] = 16'hFFFF;
    end
    if (kpc_ref_pkg::probe != null) begin
      fork
        reset_watch();
      join_none
    end
    pwr_start();
    program_weights();
    foreach (env.core[c]) env.core[c].set_activity(1.0);

    // DVFS stays off, so the checks run at BOOT_VCODE, programmed to the code each rail boots at
    foreach (boot_code[d]) begin
      int unsigned code = env.vr[d].code_now;
      sust_write_cycle = 64'hFFFF_FFFF_FFFF_0000;
      pwr_wr(dom_addr(d, DomBootVcode), code);
      boot_code[d] = code;
      sust_write_cycle = env.vif.cycle;
    end
    progress($sformatf(
             "BOOT_VCODE of every domain set to its rail's boot code, %0d in domain %0d and %0d in domain %0d",
             boot_code[dom_of[0]],
             dom_of[0],
             boot_code[dom_of[Domains-1]],
             dom_of[Domains-1]
             ));

    // Draw guarantees, caps and limits. The limit power at the boot code lies above the guarantee in the
    // first domain and between the cap and the guarantee in the second.
    foreach (guar_lsb[k]) begin
      longint want;
      longint unsigned pl;
      guar_lsb[k] = longint'($urandom_range(10 * 1024, 16 * 1024));
      cap_lsb[k] = guar_lsb[k] - longint'($urandom_range(2 * 1024, 6 * 1024));
      want = (k == 0) ? guar_lsb[k] + longint'($urandom_range(512, 4 * 1024)) :
          cap_lsb[k] + longint'($urandom_range(512, guar_lsb[k] - cap_lsb[k] - 512));
      sust_plan[dom_of[k]] = (want * 65536) / (boot_code[dom_of[k]] * 5242) + 1;
      pl = limit_pwr(sust_plan[dom_of[k]], boot_code[dom_of[k]]);
      bound_lsb[k] = (longint'(pl) < guar_lsb[k]) ? longint'(pl) : guar_lsb[k];
    end

    // Map the tenants
    pwr_wr(RegMode, 32'h0000_0000 | ((2 * Domains + 1) << 8));
    pwr_wr(RegSocketLimit, 150 * 1024);
    foreach (env.core[c]) begin
      int unsigned part = 2 * Domains;
      for (int k = 0; k < int'(Domains); k++) if (c / 4 == int'(dom_of[k])) part = 2 * k + ((c % 4 < 2) ? 0 : 1);
      if (part != 0) pwr_wr(core_map_addr(c), part);
    end
    for (int k = 0; k < int'(Domains); k++) begin
      pwr_wr(part_addr(2 * k, PartDemand), 32'(guar_lsb[k]));
      pwr_wr(part_addr(2 * k, PartGuarantee), 32'(guar_lsb[k]));
      pwr_wr(part_addr(2 * k + 1, PartDemand), 30 * 1024);
      pwr_wr(part_addr(2 * k + 1, PartGuarantee), 0);
      pwr_wr(dom_addr(dom_of[k], DomCapMax), 32'(cap_lsb[k]));
      sust_write_cycle = 64'hFFFF_FFFF_FFFF_0000;
      pwr_wr(dom_addr(dom_of[k], DomSustLimit), 32'(sust_plan[dom_of[k]]));
      sust_reg[dom_of[k]] = sust_plan[dom_of[k]];
      sust_write_cycle = env.vif.cycle;
      progress($sformatf(
               "domain %0d: guarantee %0.3f W, CAP_MAX %0.3f W, SUST_LIMIT %0d (%0.3f W at code %0d)",
               dom_of[k],
               real'(guar_lsb[k]) / 1024.0,
               real'(cap_lsb[k]) / 1024.0,
               sust_reg[dom_of[k]],
               real'(limit_pwr(
                   sust_reg[dom_of[k]], boot_code[dom_of[k]]
               )) / 1024.0,
               boot_code[dom_of[k]]
               ));
    end
    pwr_wr(part_addr(2 * Domains, PartDemand), 0);
    set_ctrl(1'b1, 1'b0);

    // Shorten periods and buckets
    wr(RegBucketWindows, BucketWindows);
    pwr_timebase(200, 20);
    check(env.vif.cycle + 100 < 40000, $sformatf(
          "setup ended in cycle %0d, too late for the first period", env.vif.cycle));
    progress("setup written, waiting for the first allocation");

    while (allocs_after < AllocsAfterCap && env.vif.cycle < 200000) @(posedge env.vif.clk);
    check(allocs_before >= 1, $sformatf("only %0d allocations before the first caps", allocs_before));
    check(allocs_after >= AllocsAfterCap, $sformatf("only %0d allocations after the first caps", allocs_after));
    check(sust_checks > 1000, "sustained power not checked");
    if (sust_errors > 8)
      progress($sformatf("%0d sustained power mismatches in all, the first 8 reported", sust_errors));
    progress($sformatf(
             "%0d allocations before the first caps and %0d after, %0d guaranteed tenants short (worst %0.3f W), %0d sustained power values checked",
             allocs_before,
             allocs_after,
             short_allocs,
             worst_short_w,
             sust_checks
             ));
    pwr_summary();
  endtask
endclass

`endif
