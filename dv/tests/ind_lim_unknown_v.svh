// Peak throttle at the reset voltage code

`include "ind_common.svh"
`include "ind_lim_model.svh"

class ind_lim_unknown_v extends ind_test_base;
  ind_lim_model lim;
  int unsigned acks = 0;
  int unsigned other_codes = 0;
  int unsigned low_raised = 0;
  int unsigned high_raised = 0;

  function new(kpc_env env);
    super.new(env, "ind_lim_unknown_v");
    lim = new(env.reg_ref);
    lim.cap = cap;
    env.add_ref_model(lim);
  endfunction

  virtual task run();
    virtual kpc_pwr_probe_if p;
    progress("reset, weights 1024, PEAK_LIMIT 10 on domains 0 to 3 and 65535 on 4 to 7, DVFS off");
    ind_start();
    p = kpc_ref_pkg::probe;
    for (int e = 0; e < NumEventsFixed; e++) wr(weight_addr(e), 1024);
    wr(RegWeightShift, 10);
    wr(RegIdleThr, 0);
    for (int d = 0; d < 4; d++) wr(dom_addr(d, DomPeakLimit), 10);
    env.set_activity(0, MaxCores - 1, 0.9);

    // Every domain stays at code 255 with no acknowledge, and the rail check evaluates it as 1.275 V
    for (int n = 0; n < 4000; n++) begin
      @(posedge env.vif.clk);
      foreach (env.vif.vr_rsp[d]) if (env.vif.vr_rsp[d].ack) acks++;
      foreach (p.dom_state[d]) if (p.dom_state[d].vcode != 8'd255) other_codes++;
      if (p.seq_peak_thr[3:0] != '0) low_raised++;
      if (p.seq_peak_thr[7:4] != '0) high_raised++;
    end
    env.flush();
    check(acks == 0, $sformatf("%0d regulator acknowledges with DVFS off", acks));
    check(other_codes == 0, $sformatf("%0d domain-cycles with a voltage code other than 255", other_codes));
    check(low_raised > 0, "no peak throttle on the domains with a limit of 10 at code 255");
    check(high_raised == 0, $sformatf("peak throttle on the domains with a limit of 65535 in %0d cycles", high_raised));
    check(lim.rail_sets > 0 && lim.evals >= 100, $sformatf("rail rule at code 255: %0d evaluations, %0d sets",
                                                            lim.evals, lim.rail_sets));
    progress($sformatf("%0d evaluations at code 255, %0d sets, throttle high in %0d of 4,000 cycles on domains 0 to 3",
                       lim.evals, lim.rail_sets, low_raised));
    span_report();
  endtask
endclass
