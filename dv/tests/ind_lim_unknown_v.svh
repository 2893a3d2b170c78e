// Peak throttle at the boot voltage code, before the first voltage acknowledge

`include "ind_common.svh"
`include "ind_lim_model.svh"

class ind_lim_unknown_v extends ind_test_base;
  ind_lim_model lim;
  int unsigned acks = 0;
  int unsigned other_codes = 0;
  int unsigned raised[MaxDomains];
  int unsigned raised_again[MaxDomains];

  function new(kpc_env env);
    super.new(env, "ind_lim_unknown_v");
    lim = new(env.reg_ref);
    lim.cap = cap;
    env.add_ref_model(lim);
  endfunction

  // Run with DVFS off and count throttled cycles per domain
  task automatic run_phase(int unsigned n);
    virtual kpc_pwr_probe_if p = kpc_ref_pkg::probe;
    bit fell[MaxDomains];
    foreach (raised[d]) begin
      raised[d] = 0;
      raised_again[d] = 0;
      fell[d] = 1'b0;
    end
    for (int k = 0; k < n; k++) begin
      @(posedge env.vif.clk);
      foreach (env.vif.vr_rsp[d]) if (env.vif.vr_rsp[d].ack) acks++;
      foreach (p.dom_state[d]) begin
        if (p.dom_state[d].vcode != 8'd255) other_codes++;
        if (p.seq_peak_thr[d]) raised[d]++;
        if (p.seq_peak_thr[d] && fell[d]) raised_again[d]++;
        if (!p.seq_peak_thr[d]) fell[d] = 1'b1;
      end
    end
    env.flush();
  endtask

  virtual task run();
    int unsigned e0, s0;
    progress("reset, weights 1024, throttle level 15, PEAK_LIMIT 10 on domains 0 to 3 and 65535 on 4 to 7, DVFS off");
    ind_start();
    for (int e = 0; e < NumEventsFixed; e++) wr(weight_addr(e), 1024);
    wr(RegWeightShift, 10);
    wr(RegIdleThr, 0);
    // A throttle that leaves dispatch at 15 keeps the load steady under the flag
    wr(RegDispatchLevels, (15 << 8) | 15);
    for (int d = 0; d < 4; d++) wr(dom_addr(d, DomPeakLimit), 10);
    env.set_activity(0, MaxCores - 1, 0.9);

    // The state code stays 255 with no acknowledge, and the checks take BOOT_VCODE at its reset value
    run_phase(4000);
    for (int d = 0; d < 4; d++)
    check(raised[d] > 0, $sformatf("no peak throttle on domain %0d with a limit of 10 at the boot code", d));
    for (int d = 4; d < 8; d++)
    check(raised[d] == 0, $sformatf("peak throttle on domain %0d with a limit of 65535 in %0d cycles", d, raised[d]));
    check(lim.rail_sets > 0 && lim.boot_evals >= 100, $sformatf("rail rule at the boot code: %0d evaluations, %0d sets",
                                                                 lim.boot_evals, lim.rail_sets));
    progress($sformatf("%0d evaluations at boot code %0d, %0d sets, domain 0 throttled in %0d of 4,000 cycles",
                       lim.boot_evals, LimBootVcodeReset, lim.rail_sets, raised[0]));

    // Each domain's limit is its load current at code 140, so the load is 1.4 times
    // the limit at boot code 100 and 0.7 times it at 200
    progress("BOOT_VCODE 100 on even and 200 on odd domains, each limit at the domain's load current at code 140");
    for (int d = 0; d < 8; d++) begin
      real p = 0.0;
      for (int c = 4 * d; c < 4 * d + 4; c++)
      foreach (env.core[c].evt_rate[e]) p += env.core[c].evt_rate[e] * 0.9 * real'(KpcDefaultCfg.BootRatio) / 4.0 * 400.0;
      wr(dom_addr(d, DomPeakLimit), int'(25.0 * p / (2.0 * 140.0)));
    end
    for (int d = 0; d < 8; d++) wr(dom_addr(d, LimBootVcodeOffset), (d % 2 == 0) ? 100 : 200);
    e0 = lim.rail_sets;
    s0 = lim.rail_clears;
    run_phase(4000);
    for (int d = 0; d < 8; d++) begin
      if (d % 2 == 0)
        check(raised[d] > 3000, $sformatf("domain %0d at boot code 100 throttled in only %0d of 4,000 cycles", d,
                                          raised[d]));
      else
        check(raised[d] < 400, $sformatf("domain %0d at boot code 200 throttled in %0d of 4,000 cycles", d, raised[d]));
    end
    progress($sformatf("%0d sets and %0d clears at boot codes 100 and 200", lim.rail_sets - e0, lim.rail_clears - s0));

    // Code 0 stands for no voltage, so the first record at code 0 clears the throttled rail of domain 0
    progress("BOOT_VCODE 0 on domains 0 and 1: domain 0 is released at its first record at code 0");
    check(kpc_ref_pkg::probe.seq_peak_thr[0] === 1'b1, "domain 0 not throttled before BOOT_VCODE 0");
    e0 = lim.vzero_clears;
    wr(dom_addr(0, LimBootVcodeOffset), 0);
    wr(dom_addr(1, LimBootVcodeOffset), 0);
    run_phase(2000);
    check(raised[0] < 2000 && raised_again[0] == 0 && raised[1] == 0, $sformatf(
          "boot code 0: domain 0 throttled in %0d of 2,000 cycles (%0d after a release) and domain 1 in %0d, expected released for good and never throttled",
          raised[0], raised_again[0], raised[1]));
    check(lim.vzero_evals > 0, "no evaluation at code 0");
    check(lim.vzero_clears > e0, "no set rail flag cleared by an evaluation at code 0");
    progress($sformatf("boot code 0: domain 0 throttled for %0d cycles of the phase, %0d set flags cleared at code 0",
                       raised[0], lim.vzero_clears - e0));

    check(acks == 0, $sformatf("%0d regulator acknowledges with DVFS off", acks));
    check(other_codes == 0, $sformatf("%0d domain-cycles with a state code other than 255", other_codes));
    progress($sformatf("%0d evaluations at the boot code, %0d at code 0", lim.boot_evals, lim.vzero_evals));

    // Acknowledged codes once DVFS runs, then a block reset in mid-traffic makes every rail unknown again
    progress("DVFS on until every domain runs, then a block reset in mid-traffic");
    enable_dvfs();
    run_phase(2000);
    foreach (lim.volt.known[d])
    check(lim.volt.known[d], $sformatf("domain %0d has taken no voltage acknowledge after the DVFS enable", d));
    e0 = lim.boot_evals;
    env.reset_dut(3, 1'b1);
    env.wait_release();
    for (int e = 0; e < NumEventsFixed; e++) wr(weight_addr(e), 1024);
    wr(RegWeightShift, 10);
    wr(RegIdleThr, 0);
    wr(RegDispatchLevels, (15 << 8) | 15);
    for (int d = 0; d < 4; d++) wr(dom_addr(d, DomPeakLimit), 10);
    acks = 0;
    other_codes = 0;
    run_phase(4000);
    for (int d = 0; d < 4; d++)
    check(raised[d] > 0, $sformatf("no peak throttle on domain %0d after the reset, limit 10 at the boot code", d));
    for (int d = 4; d < 8; d++)
    check(raised[d] == 0, $sformatf("peak throttle on domain %0d after the reset in %0d cycles", d, raised[d]));
    check(lim.boot_evals > e0 + 100, $sformatf("only %0d evaluations at the boot code after the reset",
                                               lim.boot_evals - e0));
    check(acks == 0 && other_codes == 0, $sformatf(
          "after the reset with DVFS off: %0d acknowledges, %0d domain-cycles with a state code other than 255", acks,
          other_codes));
    progress($sformatf("%0d evaluations at the boot code after the reset, %0d resets seen by the model", lim.boot_evals - e0,
                       env.resets));
    span_report();
  endtask
endclass
