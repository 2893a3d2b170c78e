// Peak-current flags every cycle

`include "ind_common.svh"
`include "ind_lim_model.svh"
`include "ind_ramp_model.svh"

class ind_lim_peak extends ind_test_base;
  ind_lim_model lim;
  ind_ramp_model ramp;
  int unsigned windows = 40;  // windows per phase
  real full_cur[MaxDomains];
  real sum_full = 0.0;
  real max_full = 0.0;
  int unsigned cur_reads = 0;
  bit drive_plat = 1'b0;
  int unsigned plat_lo = 0, plat_hi = 65535;
  int unsigned plat_changes = 0;

  function new(kpc_env env);
    super.new(env, "ind_lim_peak");
    lim = new(env.reg_ref);
    lim.cap = cap;
    env.add_ref_model(lim);
    ramp = new(cap);
    env.add_ref_model(ramp);
  endfunction

  // Move the platform current limit at random cycles between the edges
  task automatic platform_limits();
    forever begin
      env.wait_cycles($urandom_range(37, 700));
      if (!drive_plat) continue;
      env.platform.set_limits('1, cur_t'($urandom_range(plat_lo, plat_hi)));
      plat_changes++;
    end
  endtask

  // Compare CURRENT of one domain with the model's window current
  task automatic check_current(int unsigned d);
    logic [31:0] v;
    longint unsigned k;
    longint unsigned want;
    bit known;
    rd(dom_addr(d, DomCurrent), v);
    k = env.axi.last_read.hs_cycle + 1;
    env.flush();
    want = lim.cur_seen(d, k, known);
    check(v[15:0] == want, $sformatf("domain %0d CURRENT %0d sampled in cycle %0d, model %0d%s", d, v[15:0], k,
                                     want, known ? "" : " (no window yet)"));
    cur_reads++;
  endtask

  task automatic run_windows(int unsigned n, string what);
    for (int unsigned i = 0; i < n; i += 4) begin
      wr(dom_addr($urandom_range(0, MaxDomains - 1), DomSustLimit), ($urandom_range(0, 7) == 0) ? 16'hFFFF : $urandom_range(0, 3000));
      env.wait_cycles(4 * 400 - $urandom_range(0, 300));
      check_current($urandom_range(0, MaxDomains - 1));
    end
    env.flush();
    progress($sformatf("%s: %0d evaluations, rail set %0d clear %0d, socket set %0d, released %0d at %0d window closes, %0d errors",
                       what, lim.evals, lim.rail_sets, lim.rail_clears, lim.sock_sets, lim.sock_clears, lim.closes,
                       lim.errors));
  endtask

  virtual task run();
    int unsigned target[MaxDomains];
    void'($value$plusargs("WINDOWS=%d", windows));
    progress("reset, weights 1024 with shift 10, throttle level 3, 400-cycle windows and 10-window periods");
    ind_start();
    wr(RegIdleThr, 0);
    set_weights(null, 1024, 10);
    wr(RegDispatchLevels, (3 << 8) | 15);

    // Periods of 10 windows, so that the ceiling steps of phase 4 reach the sequencer
    short_timebase(400, 10);

    // Low limits at the boot codes, before DVFS runs, with BOOT_VCODE at its reset value on
    // domains 0 and 1 and moved on the others, 0 included
    progress("phase 0: low rail and platform limits before DVFS runs, BOOT_VCODE 60, 60, 0, 255 and random");
    foreach (env.core[c]) env.core[c].set_activity(0.9);
    wr(dom_addr(2, LimBootVcodeOffset), 0);
    wr(dom_addr(3, LimBootVcodeOffset), 255);
    for (int d = 4; d < MaxDomains; d++) wr(dom_addr(d, LimBootVcodeOffset), $urandom_range(1, 254));
    for (int d = 0; d < MaxDomains; d++) wr(dom_addr(d, DomPeakLimit), 10);
    env.platform.set_limits('1, 20);
    run_windows(windows / 4, "phase 0");
    env.platform.set_limits('1, '1);
    enable_dvfs();
    foreach (target[d]) target[d] = KpcDefaultCfg.BootRatio;
    wait_settled(target, 20000, "every domain at the boot ratio");
    fork
      platform_limits();
    join_none

    // Current of each domain at full activity, from the event rates
    foreach (full_cur[d]) begin
      real p = 0.0;
      for (int c = 4 * d; c < 4 * d + 4; c++)
        foreach (env.core[c].evt_rate[e]) p += env.core[c].evt_rate[e] * real'(KpcDefaultCfg.BootRatio) / 4.0 * 400.0;
      full_cur[d] = 25.0 * p / (2.0 * real'(seq.vc[d]));
      sum_full += full_cur[d];
      if (full_cur[d] > max_full) max_full = full_cur[d];
    end
    foreach (env.core[c]) begin
      env.core[c].random_steps = 1'b1;
      env.core[c].step_min = 150;
      env.core[c].step_max = 1500;
    end

    // Rail limits near the load, default hysteresis
    progress("phase 1: rail limits at 0.3 to 0.8 of the full-activity current");
    foreach (full_cur[d]) wr(dom_addr(d, DomPeakLimit), int'(full_cur[d] * (0.3 + 0.5 * real'($urandom_range(0, 100)) / 100.0)));
    run_windows(windows, "phase 1");

    // Hysteresis from none to wider than the limits
    progress("phase 2: peak hysteresis 0, 200 and above the limits");
    wr(RegPeakHyst, 0);
    run_windows(windows / 2, "hysteresis 0");
    wr(RegPeakHyst, 200);
    run_windows(windows / 2, "hysteresis 200");
    wr(RegPeakHyst, 16'hFFFF);
    run_windows(windows / 4, "hysteresis 65535");
    wr(RegPeakHyst, 64);

    // Platform limit moving through the rail and socket range
    progress("phase 3: rail limits off, platform current limit moving between edges");
    foreach (full_cur[d]) wr(dom_addr(d, DomPeakLimit), 16'hFFFF);
    plat_lo = int'(0.3 * max_full);
    plat_hi = int'(0.8 * sum_full);
    drive_plat = 1'b1;
    run_windows(2 * windows, "platform limit");

    // Voltage codes move with the ceiling ratio, the regulators slew slowly so that many
    // records fall inside the voltage handshakes
    progress("phase 4: rail limits and platform limit with the ceiling ratio moving, regulators at 12 cycles per code");
    foreach (env.vr[d]) env.vr[d].slew_cycles = 12;
    foreach (full_cur[d]) wr(dom_addr(d, DomPeakLimit), int'(full_cur[d] * (0.4 + 0.4 * real'($urandom_range(0, 100)) / 100.0)));
    plat_lo = int'(0.4 * sum_full);
    plat_hi = int'(0.9 * sum_full);
    for (int k = 0; k < 4; k++) begin
      wr(RegRatioLimits, 32'h0000_0008 | ($urandom_range(12, 28) << 8));
      run_windows(windows / 2, $sformatf("ceiling step %0d", k));
    end
    drive_plat = 1'b0;
    env.platform.set_limits('1, '1);
    env.wait_cycles(400);
    env.flush();

    check(lim.rail_sets >= 50 && lim.rail_clears >= 50,
          $sformatf("rail rule exercised too little: %0d sets, %0d clears", lim.rail_sets, lim.rail_clears));
    check(lim.sock_sets >= 20 && lim.sock_clears >= 20,
          $sformatf("socket rule exercised too little: %0d sets, %0d releases at a window close", lim.sock_sets,
                    lim.sock_clears));
    check(lim.close_holds >= 20, $sformatf("socket flag held over the release limit at only %0d window closes",
                                           lim.close_holds));
    check(lim.lim_pwr_changes >= 40, $sformatf("sustained limit power changed only %0d times", lim.lim_pwr_changes));
    check(ramp.throttled >= 2000, $sformatf("dispatch pins checked in %0d throttled core-cycles",
                                                          ramp.throttled));
    check(lim.rail_holds >= 20, $sformatf("only %0d rail evaluations inside the hysteresis band", lim.rail_holds));
    check(lim.boot_evals >= 100 && lim.lowered_evals >= 20, $sformatf(
          "check code exercised too little: %0d evaluations at the boot code, %0d at a requested code below the acknowledged one",
          lim.boot_evals, lim.lowered_evals));
    progress($sformatf("%0d platform limit changes, %0d CURRENT reads", plat_changes, cur_reads));
    span_report();
  endtask
endclass
