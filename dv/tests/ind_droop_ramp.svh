// Dispatch ramp under droop and throttle

`include "ind_common.svh"
`include "ind_lim_model.svh"
`include "ind_ramp_model.svh"

class ind_droop_ramp extends kpc_droop_base;
  ind_capture cap;
  ind_lim_model lim;
  ind_ramp_model ramp;
  ind_droop_model dm;
  ind_release_check rc;
  slow_seq_check seq;
  int unsigned forced = 0;
  real full_cur[MaxDomains];

  function new(kpc_env env);
    super.new(env, "ind_droop_ramp");
    cap = new(env);
    seq = new();
    env.add_ref_model(seq);
    lim = new(env.reg_ref);
    lim.cap = cap;
    env.add_ref_model(lim);
    dm = new(env.reg_ref);
    env.add_ref_model(dm);
    env.cov.release_model = dm;
    rc = new(env.reg_ref);
    env.add_ref_model(rc);
    ramp = new(cap, null);
    ramp.idroop = dm;
    env.add_ref_model(ramp);
  endfunction

  // Short forced droops on random cores
  task automatic droop_bursts(longint unsigned end_cycle);
    while (env.vif.cycle < end_cycle) begin
      int unsigned c = $urandom_range(0, MaxCores - 1);
      force_cores(c, c, count_for_level($urandom_range(0, 3)));
      forced++;
      env.wait_cycles($urandom_range(2, 120));
      force_cores(c, c, -1);
      env.wait_cycles($urandom_range(20, 400));
    end
  endtask

  // Ramp, throttle and droop settings for one round
  task automatic new_settings(int unsigned k);
    int unsigned intervals[7] = '{0, 1, 2, 3, 7, 40, 200};
    int unsigned ri = intervals[$urandom_range(0, 6)];
    int unsigned tl = $urandom_range(0, 15);
    int unsigned wake = $urandom_range(1, 15);
    int unsigned idle_thr[4] = '{0, 32'h80, 32'h200, 32'h800};
    int unsigned staggers[5] = '{0, 1, 5, 60, 300};
    int unsigned it = idle_thr[$urandom_range(0, 3)];
    int unsigned si = staggers[$urandom_range(0, 4)];
    int unsigned holds[MaxDomains];
    int unsigned release_stagger;
    logic [31:0] disp = {16'h0, 4'($urandom_range(0, 6)), 4'($urandom_range(3, 10)), 4'($urandom_range(8, 15)),
                         4'(($urandom_range(0, 3) == 0) ? $urandom_range(9, 14) : 15)};
    wr(RegRampInterval, ri);
    wr(RegDispatchLevels, (tl << 8) | wake);
    wr(RegIdleThr, it);
    wr(RegStaggerInterval, si);
    wr(RegDroopDisp, disp);
    wr(RegMode, 32'h100 | ((k % 3) << 4));
    foreach (holds[d]) holds[d] = $urandom_range(0, 60);
    release_stagger = ind_droop_model::random_stagger(holds[$urandom_range(0, MaxDomains - 1)]);
    wr(RegReleaseStagger, release_stagger);
    for (int d = 0; d < MaxDomains; d++) begin
      wr(dom_addr(d, DomHoldTime), holds[d]);
      wr(dom_addr(d, DomPropCeil), $urandom_range(0, 3));
      wr(dom_addr(d, DomPeakLimit), int'(full_cur[d] * (0.05 + 0.4 * real'($urandom_range(0, 100)) / 100.0)));
    end
    progress($sformatf("round %0d: ramp interval %0d, throttle level %0d, wake level %0d, idle threshold %0d, stagger %0d, release stagger %0d, droop limits 0x%04h, action %0d from the next boundary",
                       k, ri, tl, wake, it, si, release_stagger, disp[15:0], k % 3));
  endtask

  virtual task run();
    int unsigned rounds = 8;
    longint unsigned t0 = env.vif.cycle;
    void'($value$plusargs("ROUNDS=%d", rounds));
    fork
      cap.run();
    join_none
    setup_droop(0, 1'b0);
    env.droop.exact_from = 64'hFFFF_FFFF_FFFF_FFFF;
    foreach (env.det[c]) env.det[c].bubble_pct = 0;
    wr(RegRampInterval, 100);
    wr(RegStaggerInterval, 100);
    for (int e = 0; e < NumEventsFixed; e++) wr(weight_addr(e), 1024);
    wr(RegWeightShift, 10);

    // Voltage codes for the rail check, then every pin back at 15
    progress("DVFS on, waiting for the resynchronization and the first boundary");
    wr(RegCtrl, 32'h5);
    while (env.vif.cycle < first_boundary + 10) env.wait_cycles(100);
    foreach (full_cur[d]) begin
      real p = 0.0;
      for (int c = 4 * d; c < 4 * d + 4; c++)
        foreach (env.core[c].evt_rate[e]) p += env.core[c].evt_rate[e] * real'(KpcDefaultCfg.BootRatio) / 4.0 * 200.0;
      full_cur[d] = 25.0 * p / (2.0 * real'(seq.need(KpcDefaultCfg.BootRatio)));
    end
    env.wait_cycles(300);

    foreach (env.core[c]) begin
      env.core[c].random_steps = 1'b1;
      env.core[c].step_min = 100;
      env.core[c].step_max = 1200;
    end
    for (int k = 0; k < int'(rounds); k++) begin
      new_settings(k);
      droop_bursts(env.vif.cycle + 4000);
      env.flush();
      progress($sformatf("round %0d: %0d ramp steps, %0d drops, %0d throttled and %0d droop-limited core-cycles, %0d wake grants, %0d errors",
                         k, ramp.steps_up, ramp.drops, ramp.throttled, ramp.droop_limited, ramp.grants, ramp.errors));
    end
    foreach (env.core[c]) env.core[c].random_steps = 1'b0;
    force_cores(0, MaxCores - 1, -1);
    env.wait_cycles(500);
    env.flush();

    check(ramp.steps_up >= 300 && ramp.drops >= 100, $sformatf("ramp rules exercised too little: %0d steps up, %0d drops",
                                                              ramp.steps_up, ramp.drops));
    check(ramp.throttled >= 2000, $sformatf("only %0d throttled core-cycles", ramp.throttled));
    check(ramp.grants >= 30 && ramp.blocked >= 100, $sformatf("wake stagger exercised too little: %0d grants, %0d blocked core-cycles",
                                                          ramp.grants, ramp.blocked));
    check(ramp.droop_limited >= 500, $sformatf("only %0d droop-limited core-cycles", ramp.droop_limited));
    progress($sformatf("release: %0d steps in the model, %0d waits for the slot, slot grants at positions 0 to 3: %0d %0d %0d %0d, %0d steps at the pins",
                       dm.release_steps, dm.wait_starts, dm.grants_at[0], dm.grants_at[1], dm.grants_at[2],
                       dm.grants_at[3], rc.steps));
    check(dm.cycles > 0 && dm.release_steps >= 10, $sformatf("droop model ran %0d cycles with %0d release steps",
                                                             dm.cycles, dm.release_steps));
    progress($sformatf("%0d forced droops, simulated span %0d cycles", forced, env.vif.cycle - t0));
  endtask
endclass
