// Sensor events and PROCHOT while a raise waits on a silent regulator

class cov_therm_raise extends slow_test_base;
  function new(kpc_env env);
    super.new(env, "cov_therm_raise");
  endfunction

  // Wait until a domain runs at the ratio, with a bound
  task automatic wait_ratio(int unsigned d, int unsigned ratio, int unsigned bound, string what);
    longint unsigned t0 = env.vif.cycle;
    while (!(env.cg[d].ratio_now == int'(ratio) && !env.cg[d].in_transition) && env.vif.cycle - t0 <= bound)
      env.wait_cycles(1);
    check(env.cg[d].ratio_now == int'(ratio), $sformatf("%s: domain %0d at ratio %0d %0d cycles later, expected %0d",
                                                        what, d, env.cg[d].ratio_now, bound, ratio));
    progress($sformatf("%s: domain %0d at ratio %0d after %0d cycles", what, d, env.cg[d].ratio_now,
                       env.vif.cycle - t0));
  endtask

  virtual task run();
    int unsigned target[MaxDomains];
    longint unsigned t0;
    longint unsigned t_step;
    progress("reset, 200-cycle windows, 1-window buckets, default stuck rule of 16 buckets and 2 W");
    start();
    wr(RegPeriodWindows, 20);
    wr(RegWindowCycles, 200);
    wr(RegBucketWindows, 1);
    env.evt_window = 200;
    set_weights(null, 1600, 10);

    // Drive core 16 by direct power, 0.5 W gives an estimate of 800
    env.core[16].set_direct(0.5, env.evt_window);
    enable_dvfs();
    foreach (target[d]) target[d] = KpcDefaultCfg.BootRatio;
    wait_settled(target, 20000, "every domain at the boot ratio");
    while (env.reg_ref.win != 200) env.wait_cycles(200);

    // Bring domain 0 down to the warn ceiling
    progress("domain 0 under thermal warn");
    for (int s = 0; s < 4; s++) env.therm[s].force_code = 3200;
    wait_ratio(0, 16, 3000, "warn on domain 0");
    env.wait_cycles(500);

    // Raise domain 0 again against a silent regulator
    progress("warn released, domain 0 raises against a silent regulator");
    env.vr[0].silent = 1'b1;
    for (int s = 0; s < 4; s++) env.therm[s].force_code = -1;
    t0 = env.vif.cycle;
    while (!env.vif.vr_req[0].req && env.vif.cycle - t0 < 3000) env.wait_cycles(1);
    check(env.vif.vr_req[0].req, "domain 0 raised no voltage request after its warn went");

    // Sensor events of other domains while the raise is open
    progress("warn, trip, out-of-range and frozen sensors while the raise is open");
    env.therm[4].force_code = 3200;
    env.therm[8].force_code = 3700;
    env.therm[12].force_code = 0;
    env.therm[16].force_code = env.therm[16].code + 1;

    // Step core 16 once sensor 16 has been screened at its frozen code
    env.wait_cycles(2 * KpcDefaultCfg.NumSensors + 2);
    progress("core 16 steps from 0.5 W to 3 W, an estimate step from 800 to 4800 against the stuck delta of 2048");
    env.core[16].set_direct(3.0, env.evt_window);
    t_step = env.vif.cycle;
    wait_ratio(1, 16, 3000, "warn on sensor 4");
    wait_ratio(2, 8, 3000, "trip on sensor 8");
    wait_ratio(3, 8, 3000, "out-of-range code on sensor 12");
    wait_ratio(4, 8, 6000, "frozen sensor 16 under moving power");

    // Reject a stuck fault before 15 of the 16 buckets after the step
    check(env.vif.cycle - t_step >= 15 * 200,
          $sformatf("domain 4 at the floor %0d cycles after the power step, before 15 buckets of 200 cycles",
                    env.vif.cycle - t_step));
    check(env.vif.vr_req[0].req && env.cg[0].ratio_now == 16,
          "domain 0 left its open raise while the regulator is silent");

    // PROCHOT while the voltage request of domain 0 is open
    progress("PROCHOT with the raise of domain 0 still open");
    env.platform.set_prochot(1'b1, 900);
    for (int d = 0; d < MaxDomains; d++) wait_ratio(d, 8, 400, "PROCHOT");
    check(env.vif.vr_req[0].req, "the voltage request of domain 0 closed against a silent regulator");

    // Release everything
    progress("PROCHOT, regulator and sensors released");
    env.platform.set_prochot(1'b0, 300);
    env.vr[0].silent = 1'b0;
    foreach (env.therm[s]) env.therm[s].force_code = -1;
    env.core[16].set_direct(0.5, env.evt_window);
    wait_settled(target, 40000, "every domain back at the boot ratio");
  endtask
endclass
