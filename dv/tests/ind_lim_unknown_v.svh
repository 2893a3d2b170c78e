// Peak throttle before any rail voltage

class ind_lim_unknown_v extends kpc_test_base;
  int unsigned raised_cycles = 0;
  int unsigned acks = 0;
  longint unsigned first_raise = 0;

  function new(kpc_env env);
    super.new(env, "ind_lim_unknown_v");
  endfunction

  virtual task run();
    progress("reset, weights 1024, rail limits of 10 and a platform current limit of 20, DVFS off");
    start();
    for (int e = 0; e < NumEventsFixed; e++) wr(weight_addr(e), 1024);
    wr(RegWeightShift, 10);
    wr(RegIdleThr, 0);
    for (int d = 0; d < MaxDomains; d++) wr(dom_addr(d, DomPeakLimit), 10);
    env.platform.set_limits('1, 20);
    env.set_activity(0, MaxCores - 1, 0.9);

    // Watch the throttle at the sequencer input for 10 windows with no regulator acknowledge
    for (int n = 0; n < 4000; n++) begin
      @(posedge env.vif.clk);
      foreach (env.vif.vr_rsp[d]) if (env.vif.vr_rsp[d].ack) acks++;
      if (kpc_ref_pkg::probe.seq_peak_thr != '0) begin
        if (raised_cycles == 0) first_raise = env.vif.cycle;
        raised_cycles++;
      end
    end
    check(acks == 0, $sformatf("%0d regulator acknowledges with DVFS off", acks));
    check(raised_cycles == 0, $sformatf(
          "peak throttle raised in %0d of 4,000 cycles from cycle %0d, before the sequencer reported any voltage",
          raised_cycles, first_raise));
    progress($sformatf("peak throttle high in %0d cycles with no voltage reported", raised_cycles));
  endtask
endclass
