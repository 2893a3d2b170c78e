// Peak rail current at the boot voltage with DVFS off

`include "lim_common.svh"

class slow_rail_boot extends slow_test_base;
  localparam int unsigned Window = 400;
  localparam int unsigned BootCode = LimBootVcodeReset;
  localparam int unsigned ThrottleLevel = 3;
  localparam int unsigned Windows = 120;

  // Domain 0 draws 8 W, 26.7 A at the boot code and 6.3 A at code 255, against 15.6 A.
  // Domain 1 draws 4 W, 13.3 A at the boot code, 0.6 of its 22.2 A limit.
  real load_w[2];
  longint unsigned peak_limit[2];

  lim_thr_watch thr;
  lim_true_current tc[2];
  lim_peak_rule rule[2];
  longint unsigned requests = 0;
  longint unsigned other_codes = 0;

  function new(kpc_env env);
    super.new(env, "slow_rail_boot");
    load_w = '{2.0, 1.0};
    peak_limit = '{1000, 1422};
    thr = new(env);
    foreach (tc[d]) begin
      tc[d] = new(env, d);
      rule[d] = new(env, this, tc[d], thr, Window, peak_limit[d]);
    end
  endfunction

  // Count regulator requests and acknowledged codes other than the reset value
  task automatic watch_dvfs();
    virtual kpc_pwr_probe_if p = kpc_ref_pkg::probe;
    forever begin
      @(posedge env.vif.clk);
      if (env.in_reset()) continue;
      foreach (env.vif.vr_req[d]) begin
        if (env.vif.vr_req[d].req) requests++;
        if (p.dom_state[d].vcode != 8'd255) other_codes++;
      end
    end
  endtask

  virtual task run();
    real amps_boot, amps_top;
    if (kpc_ref_pkg::probe == null) begin
      error("power-path probe not bound, compile with dv/ref/kpc_ref.f");
      return;
    end

    // Every rail comes up at the lowest code of the reset V/F table, with its clock at ratio 0
    foreach (env.vr[d]) begin
      env.vr[d].code_now = BootCode;
      env.vr[d].code_target = BootCode;
      env.cg[d].ratio_now = 0;
      env.cg[d].ratio_new = 0;
    end
    foreach (env.core[c]) begin
      env.core[c].p_leak = 0.0;
      env.core[c].set_direct(0.0, Window);
    end
    progress($sformatf("reset with every rail at code %0d (%0.3f V), DVFS stays off, BOOT_VCODE at its reset value",
                       BootCode, 0.005 * BootCode));
    start();
    fork
      thr.run();
      tc[0].run();
      tc[1].run();
      rule[0].run();
      rule[1].run();
      watch_dvfs();
    join_none

    // Event 0 carries each core's power, throttle to level 3
    wr(weight_addr(0), 1024);
    for (int e = 1; e < int'(NumEventsFixed); e++) wr(weight_addr(e), 0);
    wr(RegWeightShift, 10);
    wr(RegIdleThr, 0);
    wr(RegDispatchLevels, (ThrottleLevel << 8) | 15);
    foreach (peak_limit[d]) wr(dom_addr(d, DomPeakLimit), peak_limit[d]);

    // Load above the limit at the boot code on domain 0, below it on domain 1
    foreach (load_w[d]) begin
      amps_boot = 4.0 * load_w[d] / (0.005 * BootCode);
      amps_top = 4.0 * load_w[d] / (0.005 * 255);
      progress($sformatf("domain %0d: %0.1f W, %0.1f A at code %0d and %0.1f A at code 255, peak limit %0.2f A", d,
                         4.0 * load_w[d], amps_boot, BootCode, amps_top, real'(peak_limit[d]) / 64.0));
      for (int c = 4 * d; c < 4 * d + 4; c++) env.core[c].set_direct(load_w[d], Window);
    end
    foreach (rule[d]) rule[d].on = 1'b1;
    for (int i = 0; i < Windows; i += 20) begin
      env.wait_cycles(20 * Window);
      progress($sformatf("%0d windows: domain 0 %0d above the limit, %0d back to back, %0d throttle rises; domain 1 %0d throttle rises",
                         rule[0].windows, rule[0].over, rule[0].doubles, thr.rises[0], thr.rises[1]));
    end
    env.wait_cycles(2 * Window);
    foreach (rule[d]) rule[d].on = 1'b0;

    check(rule[0].over >= 10, $sformatf("domain 0 above its limit in only %0d windows, load too weak", rule[0].over));
    check(rule[0].first_over_end != 0 && rule[0].first_latency >= 0,
          "no throttle after the first window above the limit on domain 0");
    check(!thr.ever(1), $sformatf("domain 1 throttled %0d times below its limit at the boot code", thr.rises[1]));
    check(requests == 0, $sformatf("%0d domain-cycles with a regulator request while DVFS is off", requests));
    check(other_codes == 0, $sformatf("%0d domain-cycles with STATE.VCODE other than 255 while DVFS is off", other_codes));
    foreach (rule[d]) progress(rule[d].summary());
  endtask
endclass
