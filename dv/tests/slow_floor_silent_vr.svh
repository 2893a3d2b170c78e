// Floor request during an upward step with a silent regulator

class slow_floor_silent_vr extends slow_test_base;
  int unsigned lock = 150;
  int unsigned hs_timeout = 600;
  // Cycles of the four-phase release and relaunch around two lock times
  int unsigned hs_slack = 8;
  int unsigned prochot_detect = 7;  // filter, synchronizer and launch
  int unsigned sensor_detect = 36;  // screening round, flag and launch
  int unsigned worst[string];

  function new(kpc_env env);
    super.new(env, "slow_floor_silent_vr");
  endfunction

  // Wait until every listed domain runs at its floor ratio and check the bound
  task automatic expect_floor(bit [MaxDomains-1:0] doms, longint unsigned t_req, int unsigned bound,
                              string what);
    bit [MaxDomains-1:0] done = '0;
    int unsigned dt_max = 0;
    while (done != doms) begin
      @(posedge env.vif.clk);
      foreach (env.cg[d]) begin
        if (doms[d] && !done[d] && env.cg[d].ratio_now == int'(seq.floor_ratio[d]) && !env.cg[d].in_transition) begin
          int unsigned dt = int'(env.vif.cycle - t_req);
          done[d] = 1'b1;
          if (dt > dt_max) dt_max = dt;
          check(dt <= bound, $sformatf(
                "%s: domain %0d reached floor ratio %0d %0d cycles after the request, bound %0d",
                what,
                d,
                seq.floor_ratio[d],
                dt,
                bound
                ));
        end
      end
      if (env.vif.cycle - t_req > bound + 2000) begin
        error($sformatf(
              "%s: floor not reached in %0d cycles (domains done %b of %b)",
              what,
              bound + 2000,
              done,
              doms
              ));
        return;
      end
    end
    worst[what] = dt_max;
    progress($sformatf("%s: floor reached after at most %0d cycles (bound %0d)", what, dt_max, bound
             ));
  endtask

  // Wait until the listed domains have a voltage request open
  task automatic wait_vreq(bit [MaxDomains-1:0] doms, output longint unsigned t_v,
                           input int unsigned timeout = 50000);
    longint unsigned t0 = env.vif.cycle;
    forever begin
      bit all = 1'b1;
      @(posedge env.vif.clk);
      foreach (env.vr[d]) if (doms[d] && !env.vif.vr_req[d].req) all = 1'b0;
      if (all) break;
      if (env.vif.cycle - t0 > timeout) begin
        error($sformatf("no voltage request on domains %b within %0d cycles", doms, timeout));
        break;
      end
    end
    t_v = env.vif.cycle;
  endtask

  task automatic check_timeout_flags(bit [MaxDomains-1:0] doms, bit expect_flag, string what);
    logic [31:0] v;
    foreach (env.vr[d]) begin
      if (!doms[d]) continue;
      rd(dom_addr(d, DomFlags), v);
      check(
          v[SlowFlagTimeout] == expect_flag, $sformatf(
          "%s: domain %0d FLAGS.TIMEOUT %0b, expected %0b", what, d, v[SlowFlagTimeout], expect_flag
          ));
    end
  endtask

  task automatic set_all_ratios(int unsigned ratio, string what);
    int unsigned target[MaxDomains];
    foreach (target[d]) target[d] = ratio;
    wait_settled(target, 30000, what);
  endtask

  virtual task run();
    longint unsigned t_v, t_p;
    logic [31:0] v;
    int unsigned bound;

    progress("reset, short timebase, timeout and lock times");
    start();
    short_timebase(200, 20);
    wr(RegHsTimeout, hs_timeout);
    foreach (env.cg[d]) env.cg[d].lock_cycles = lock;
    foreach (env.vr[d]) env.vr[d].slew_cycles = 2;
    enable_dvfs();

    // PROCHOT with every regulator silent during a raise
    progress("case A: PROCHOT during a raise to 40 with every regulator silent");
    foreach (env.vr[d]) env.vr[d].silent = 1'b1;
    wr(RegRatioLimits, (40 << 8) | 8);
    wait_vreq('1, t_v);
    progress($sformatf("voltage raises open at cycle %0d", t_v));
    env.wait_cycles(20);
    t_p = env.vif.cycle;
    env.platform.set_prochot(1'b1, 300);
    bound = prochot_detect + 2 * lock + hs_slack;
    expect_floor('1, t_p, bound, "PROCHOT, silent regulators");
    foreach (env.vr[d])
      check(env.vif.vr_req[d].req, $sformatf(
            "case A: domain %0d voltage request dropped without an acknowledge", d));
    while (env.vif.cycle < t_v + hs_timeout / 2) env.wait_cycles(1);
    check_timeout_flags('1, 1'b0, "case A before the timeout");
    rd(RegIrqStatus, v);
    check(!v[IrqTimeout], "case A: IRQ_STATUS.TIMEOUT set before the timeout");
    while (env.vif.cycle < t_v + hs_timeout + 20) env.wait_cycles(1);
    check_timeout_flags('1, 1'b1, "case A after the timeout");
    rd(RegIrqStatus, v);
    check(v[IrqTimeout], "case A: IRQ_STATUS.TIMEOUT not set after the timeout");
    foreach (env.vr[d])
      check(env.vif.vr_req[d].req, $sformatf(
            "case A: domain %0d voltage request dropped after the timeout", d));

    progress("case A: regulators answer again, PROCHOT still active");
    foreach (env.vr[d]) env.vr[d].silent = 1'b0;
    set_all_ratios(8, "case A: at the floor with the rail lowered");
    check_timeout_flags('1, 1'b0, "case A after the handshakes closed");
    wr(RegIrqStatus, 1 << IrqTimeout);
    rd(RegIrqStatus, v);
    check(!v[IrqTimeout], "case A: IRQ_STATUS.TIMEOUT not cleared by W1C");
    env.platform.set_prochot(1'b0, 300);
    set_all_ratios(40, "case A: back at the PI request after PROCHOT");

    // Trip on one domain with its regulator silent
    progress("case B: trip on domain 2 during a raise to 50, regulator of domain 2 silent");
    env.vr[2].silent = 1'b1;
    wr(RegRatioLimits, (50 << 8) | 8);
    wait_vreq(8'b0000_0100, t_v);
    env.wait_cycles(30);
    t_p = env.vif.cycle;
    env.therm[9].force_code = 3700;
    bound = sensor_detect + 2 * lock + hs_slack;
    expect_floor(8'b0000_0100, t_p, bound, "trip on domain 2, silent regulator");
    check(env.vif.vr_req[2].req, "case B: domain 2 voltage request dropped without an acknowledge");
    env.wait_cycles(hs_timeout);
    check_timeout_flags(8'b0000_0100, 1'b1, "case B after the timeout");
    env.vr[2].silent = 1'b0;
    env.therm[9].force_code = -1;
    set_all_ratios(50, "case B: every domain at the PI request 50");

    // Floor while a clock raise is in flight
    progress("case C: PROCHOT while the clock raise of domain 5 is in flight");
    wr(RegRatioLimits, (60 << 8) | 8);
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.cg_req[5].req && env.vif.cg_req[5].ratio == 60) break;
    end
    env.wait_cycles(10);
    t_p = env.vif.cycle;
    env.platform.set_prochot(1'b1, 300);
    bound = prochot_detect + 2 * lock + hs_slack;
    expect_floor('1, t_p, bound, "PROCHOT during a clock raise");
    env.platform.set_prochot(1'b0, 300);
    set_all_ratios(60, "case C: every domain at the PI request 60");
    env.flush();
    check(seq.floor_beside >= 9, $sformatf(
          "only %0d floor clock launches beside an open voltage handshake", seq.floor_beside));
  endtask
endclass
