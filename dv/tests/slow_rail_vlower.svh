// Peak rail current while DVFS lowers the voltage

`include "lim_common.svh"

class slow_rail_vlower extends slow_test_base;
  localparam int unsigned Window = 200;
  localparam int unsigned RatioHigh = 46;  // code 200 with the reset table and guardband
  localparam int unsigned RatioLow = 20;  // code 122
  localparam int unsigned SlewCycles = 40;  // regulator cycles per code step
  localparam int unsigned ThrottleLevel = 3;
  localparam longint unsigned PeakLimit = 1280;  // 20 A
  localparam real CoreW = 4.0;  // 16 W per domain, 16 A at 1 V and 26.2 A at 0.61 V
  localparam int unsigned RecordDelay = 140;  // latest record after its core strobe

  lim_thr_watch thr;
  lim_true_current tc;
  lim_peak_rule rule;

  // Lowering handshake of domain 0
  bit armed = 1'b0;
  longint unsigned req_cycle = 0;
  longint unsigned ack_cycle = 0;
  int unsigned req_code = 0;
  longint unsigned over_in_slew = 0;

  function new(kpc_env env);
    super.new(env, "slow_rail_vlower");
    thr = new(env);
    tc = new(env, 0);
    rule = new(env, this, tc, thr, Window, PeakLimit);
  endfunction

  // Catch the voltage request of domain 0 and its acknowledge
  task automatic watch_request();
    bit last = 1'b0;
    forever begin
      @(posedge env.vif.clk);
      if (armed && env.vif.vr_req[0].req && !last && req_cycle == 0 && int'(env.vif.vr_req[0].code) < int'(env.vr[0].code_now)) begin
        req_cycle = env.vif.cycle;
        req_code = env.vif.vr_req[0].code;
      end
      if (req_cycle != 0 && ack_cycle == 0 && env.vif.vr_req[0].req && env.vif.vr_rsp[0].ack) ack_cycle = env.vif.cycle;
      last = env.vif.vr_req[0].req;
    end
  endtask

  virtual task run();
    int unsigned target[MaxDomains];
    longint unsigned at, w_before;
    if (kpc_ref_pkg::probe == null) begin
      error("power-path probe not bound, compile with dv/ref/kpc_ref.f");
      return;
    end
    foreach (env.core[c]) begin
      env.core[c].p_leak = 0.0;
      env.core[c].set_direct(0.0, Window);
    end
    progress("reset, 200-cycle windows, 20-window periods, capping off so that the PI loops publish the ceiling");
    start();
    fork
      thr.run();
      tc.run();
      rule.run();
      watch_request();
    join_none
    short_timebase(Window, 20);
    wr(weight_addr(0), 1024);
    for (int e = 1; e < int'(NumEventsFixed); e++) wr(weight_addr(e), 0);
    wr(RegWeightShift, 10);
    wr(RegIdleThr, 0);
    wr(RegDispatchLevels, (ThrottleLevel << 8) | 15);

    // Every domain up to the high ratio with no load
    wr(RegRatioLimits, (RatioHigh << 8) | 8);
    enable_dvfs();
    foreach (target[d]) target[d] = RatioHigh;
    wait_settled(target, 40000, $sformatf("every domain at ratio %0d", RatioHigh));
    progress($sformatf("domain 0 at ratio %0d, code %0d", seq.r[0], seq.vc[0]));

    // Load at 0.8 of the peak limit at the high code
    wr(dom_addr(0, DomPeakLimit), PeakLimit);
    for (int c = 0; c < 4; c++) env.core[c].set_direct(CoreW, Window);
    progress($sformatf("domain 0 draws %0.1f W: %0.1f A at code %0d and %0.1f A at code %0d, peak limit %0.1f A",
                       4.0 * CoreW, 4.0 * CoreW / (0.005 * seq.need(RatioHigh)), seq.need(RatioHigh),
                       4.0 * CoreW / (0.005 * seq.need(RatioLow)), seq.need(RatioLow), real'(PeakLimit) / 64.0));
    env.wait_cycles(2 * Window);
    rule.on = 1'b1;
    env.wait_cycles(10 * Window);
    check(rule.over == 0 && !thr.ever(0), $sformatf(
          "domain 0 at 0.8 of its limit: %0d windows above it, %0d throttle rises", rule.over, thr.rises[0]));

    // The ceiling falls, the sequencer lowers the clock and then the voltage while the regulator slews slowly
    env.vr[0].slew_cycles = SlewCycles;
    progress($sformatf("ceiling %0d -> %0d, regulator of domain 0 slews %0d cycles per code", RatioHigh, RatioLow,
                       SlewCycles));
    w_before = rule.over;
    armed = 1'b1;
    wr(RegRatioLimits, (RatioLow << 8) | 8);
    while (ack_cycle == 0 && env.vif.cycle < 200000) begin
      env.wait_cycles(Window);
      if (req_cycle != 0 && (env.vif.cycle - req_cycle) % (5 * Window) < Window)
        progress($sformatf("lowering to code %0d: rail at code %0d, %0d windows above the limit, throttle rises %0d",
                           req_code, env.vr[0].code_now, rule.over - w_before, thr.rises[0]));
    end
    check(req_cycle != 0 && ack_cycle != 0, "domain 0 voltage lowering did not complete");
    over_in_slew = rule.over - w_before;
    progress($sformatf("request for code %0d in cycle %0d, acknowledge in cycle %0d, %0d windows above the limit meanwhile",
                       req_code, req_cycle, ack_cycle, over_in_slew));

    // From the request on the check uses the requested code, so the first record after it throttles
    at = thr.first_in(0, req_cycle, req_cycle + Window + RecordDelay + 4);
    check(at != 0, $sformatf(
          "domain 0 not throttled by cycle %0d, one window and one record delay after the request for code %0d opened in cycle %0d",
          req_cycle + Window + RecordDelay + 4, req_code, req_cycle));
    if (at != 0) progress($sformatf("first throttle %0d cycles after the request opened", at - req_cycle));

    // Settled at the low code
    for (int i = 0; i < 6; i++) begin
      env.wait_cycles(10 * Window);
      progress($sformatf("after the lowering: %0d windows, %0d above the limit, %0d back to back, %0d throttle rises",
                         rule.windows, rule.over, rule.doubles, thr.rises[0]));
    end
    rule.on = 1'b0;
    check(rule.over >= 5, $sformatf("domain 0 above its limit in only %0d windows, load too weak", rule.over));
    progress(rule.summary());
  endtask
endclass
