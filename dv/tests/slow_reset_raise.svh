// Block reset in the middle of a raise, then the first enable

class slow_reset_raise extends slow_test_base;
  int unsigned lock = 60;

  function new(kpc_env env);
    super.new(env, "slow_reset_raise");
  endfunction

  task automatic set_all_ratios(int unsigned ratio, string what);
    int unsigned target[MaxDomains];
    foreach (target[d]) target[d] = ratio;
    wait_settled(target, 50000, what);
  endtask

  // Drop requests differently per domain at the reset
  function void random_drop();
    foreach (env.vr[d]) begin
      env.vr[d].finish_dropped = $urandom_range(0, 1);
      env.cg[d].finish_dropped = $urandom_range(0, 1);
    end
  endfunction

  // Reset, check the idle sequencer, then enable and check the resynchronization
  task automatic reset_and_resync(string what);
    logic [31:0] v;
    longint unsigned t0;
    int unsigned launches;
    random_drop();
    env.reset_dut($urandom_range(2, 12), 1'b1);
    env.wait_release();
    progress($sformatf(
             "%s: reset released, rails %0d/%0d/%0d/%0d ratios %0d/%0d/%0d/%0d (domains 0 to 3)",
             what,
             env.vr[0].code_now,
             env.vr[1].code_now,
             env.vr[2].code_now,
             env.vr[3].code_now,
             env.cg[0].ratio_now,
             env.cg[1].ratio_now,
             env.cg[2].ratio_now,
             env.cg[3].ratio_now
             ));
    rd_check(RegCtrl, 0, {what, ": CTRL after reset"});
    rd(RegStatus, v);
    check(!v[StatusDvfsActive], {what, ": STATUS.DVFS_ACTIVE high after reset"});
    for (int d = 0; d < MaxDomains; d++) begin
      rd(dom_addr(d, DomThermRatio), v);
      check(v[13:0] == 14'h0810, $sformatf(
            "%s: domain %0d THERM_RATIO 0x%0h after reset", what, d, v));
    end

    // Nothing launches while DVFS is off
    env.flush();
    launches = seq.v_launches + seq.c_launches;
    env.wait_cycles(600);
    env.flush();
    check(seq.v_launches + seq.c_launches == launches, {
          what, ": handshake launched before the enable"});

    t0 = env.vif.cycle;
    enable_dvfs();
    check(seq.resyncs >= 1, {what, ": reset not seen by the checker"});
  endtask

  virtual task run();
    int unsigned r;
    longint unsigned t_v;
    int unsigned launches;

    progress("reset, short timebase, ratio 40");
    start();
    short_timebase(200, 20);
    foreach (env.cg[d]) env.cg[d].lock_cycles = lock;
    foreach (env.vr[d]) env.vr[d].slew_cycles = 3;
    wr(RegRatioLimits, (40 << 8) | 8);
    enable_dvfs();
    set_all_ratios(40, "running at ratio 40");

    // Reset while the voltage of a raise to 50 slews
    progress("case 1: reset while the voltage of a raise to 50 slews");
    wr(RegRatioLimits, (50 << 8) | 8);
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.vr_req[0].req && env.vif.vr_req[0].code == vcode_t'(seq.need(50))) break;
    end
    env.wait_cycles($urandom_range(10, 80));
    progress(
        $sformatf(
        "resetting with domain 0 rail at %0d on the way to %0d", env.vr[0].code_now, seq.need(50)));
    reset_and_resync("case 1");
    set_all_ratios(KpcDefaultCfg.BootRatio, "case 1: at the boot ratio after the first enable");

    // Reset while the clock of a raise to 45 locks, floor request held
    progress(
        "case 2: reset while the clock of a floor-forced raise to 45 locks, PROCHOT held across the reset");
    for (int d = 0; d < MaxDomains; d++) wr(dom_addr(d, DomThermRatio), (45 << 8) | 16);
    env.platform.set_prochot(1'b1, 500);
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.cg_req[0].req && env.vif.cg_req[0].ratio == 45) break;
    end
    env.wait_cycles($urandom_range(2, lock - 10));
    progress(
        $sformatf(
        "resetting with domain 0 clock locking %0d to %0d", env.cg[0].ratio_now, env.cg[0].ratio_new
        ));
    reset_and_resync("case 2");
    set_all_ratios(8, "case 2: at the floor ratio under PROCHOT after the first enable");
    env.platform.set_prochot(1'b0, 700);
    set_all_ratios(KpcDefaultCfg.BootRatio, "case 2: at the boot ratio after PROCHOT");

    // Disable and enable keep the committed state
    progress("case 3: disable and enable keep the operating point");
    disable_dvfs();
    env.flush();
    launches = seq.v_launches + seq.c_launches;
    wr(RegCtrl, 1 << CtrlDvfsEn);
    env.wait_cycles(2000);
    env.flush();
    check(seq.v_launches + seq.c_launches == launches, $sformatf(
          "case 3: %0d handshakes launched after a re-enable at the same operating point",
          seq.v_launches + seq.c_launches - launches
          ));
    foreach (seq.phase[d])
      check(seq.phase[d] == slow_seq_check::PhRun, $sformatf(
            "case 3: domain %0d resynchronized again", d));
    check(env.vf_mon.checked_cycles > 10000, $sformatf(
          "invariant monitor checked only %0d cycles", env.vf_mon.checked_cycles));
    progress($sformatf("invariant monitor: %0d cycles checked", env.vf_mon.checked_cycles));
  endtask
endclass
