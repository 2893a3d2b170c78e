// Droop threshold extremes and enable

`include "ind_droop_model.svh"

class ind_droop_edge extends kpc_droop_base;
  ind_droop_model dm;
  ind_release_check rc;

  function new(kpc_env env);
    super.new(env, "ind_droop_edge");
    dm = new(env.reg_ref);
    env.add_ref_model(dm);
    env.cov.release_model = dm;
    rc = new(env.reg_ref);
    env.add_ref_model(rc);
  endfunction

  // Stretch of a core on the pins now
  function int unsigned stretch_of(int unsigned c);
    return env.vif.core_out[c].stretch;
  endfunction

  virtual task run();
    logic [31:0] thr_hi;
    setup_droop(0, 1'b0);
    foreach (env.det[c]) env.det[c].bubble_pct = 0;
    progress("release stagger off: the cores of a domain step together");
    wr(RegReleaseStagger, 0);
    for (int d = 0; d < MaxDomains; d++) begin
      wr(dom_addr(d, DomPropCeil), 0);
      wr(dom_addr(d, DomHoldTime), 20);
    end

    // Enter threshold of level 1 at 24 + 40 = 64: requested at every count
    progress("domain 1: level 1 enter threshold 64, every core at count 63");
    thr_hi = {2'b0, 6'd2, 2'b0, 6'd4, 2'b0, 6'd8, 2'b0, 6'd40};
    wr(dom_addr(1, DomDroopThr), thr_hi);
    force_cores(4, 7, 63);
    env.wait_cycles(10);
    for (int c = 4; c < 8; c++)
      check(stretch_of(c) == 1, $sformatf("core %0d stretch %0d with an enter threshold of 64, expected 1", c,
                                          stretch_of(c)));
    env.wait_cycles(200);
    for (int c = 4; c < 8; c++)
      check(stretch_of(c) == 1, $sformatf("core %0d left level 1 with an enter threshold of 64", c));

    // Leave threshold of 64 or more: the level once entered is never left while enabled
    progress("domain 1: enter threshold 44, leave threshold 44 + 20 = 64, counts at 63");
    wr(dom_addr(1, DomDroopThr), {2'b0, 6'd20, 2'b0, 6'd2, 2'b0, 6'd4, 2'b0, 6'd20});
    env.wait_cycles(300);
    for (int c = 4; c < 8; c++)
      check(stretch_of(c) == 1, $sformatf("core %0d stretch %0d at count 63 with a leave threshold of 64, expected 1",
                                          c, stretch_of(c)));

    // Clearing droop_en drops the requests and the levels release on the hold timer
    progress("droop_en cleared during droops on domains 1 and 3");
    force_cores(12, 15, count_for_level(3));
    env.wait_cycles(10);
    for (int c = 12; c < 16; c++) check(stretch_of(c) == 3, $sformatf("core %0d not at level 3", c));
    wr(RegCtrl, 32'h0);
    env.wait_cycles(25);
    for (int c = 12; c < 16; c++)
      check(stretch_of(c) == 2, $sformatf("core %0d stretch %0d 25 cycles after droop_en fell, hold 20, expected 2", c,
                                          stretch_of(c)));
    env.wait_cycles(60);
    for (int c = 4; c < 16; c++)
      check(stretch_of(c) == 0, $sformatf("core %0d stretch %0d with droop_en clear", c, stretch_of(c)));

    // A later enable starts from the enter thresholds
    progress("droop_en set again with the counts inside the hysteresis band");
    wr(dom_addr(1, DomDroopThr), droop_thr_value());
    force_cores(4, 7, base_count + thr[0] + 1);
    force_cores(12, 15, -1);
    env.wait_cycles(20);
    wr(RegCtrl, 32'h1);
    env.wait_cycles(20);
    for (int c = 4; c < 8; c++)
      check(stretch_of(c) == 0, $sformatf("core %0d stretch %0d inside the band after a fresh enable", c,
                                          stretch_of(c)));

    // Clearing droop_en with the stagger on: one step per 64 cycles, position 0 first after reset
    progress("droop_en cleared during a droop on domain 2, release stagger 64");
    wr(RegReleaseStagger, 64);
    force_cores(8, 11, count_for_level(3));
    env.wait_cycles(10);
    for (int c = 8; c < 12; c++) check(stretch_of(c) == 3, $sformatf("core %0d not at level 3", c));
    wr(RegCtrl, 32'h0);
    env.wait_cycles(25);
    check(stretch_of(8) == 2, $sformatf("core 8 stretch %0d 25 cycles after droop_en fell, expected 2",
                                        stretch_of(8)));
    for (int c = 9; c < 12; c++)
      check(stretch_of(c) == 3, $sformatf("core %0d stretch %0d 25 cycles after droop_en fell, waiting for the slot, expected 3",
                                          c, stretch_of(c)));
    env.wait_cycles(69);
    check(stretch_of(8) == 2 && stretch_of(9) == 2 && stretch_of(10) == 3 && stretch_of(11) == 3,
          $sformatf("stretch %0d %0d %0d %0d 94 cycles after droop_en fell, expected 2 2 3 3", stretch_of(8),
                    stretch_of(9), stretch_of(10), stretch_of(11)));

    // Twelve steps 64 cycles apart, core 11 last
    env.wait_cycles(715 - 94);
    check(stretch_of(8) == 0 && stretch_of(9) == 0 && stretch_of(10) == 0 && stretch_of(11) == 1,
          $sformatf("stretch %0d %0d %0d %0d 715 cycles after droop_en fell, expected 0 0 0 1", stretch_of(8),
                    stretch_of(9), stretch_of(10), stretch_of(11)));
    env.wait_cycles(24);
    for (int c = 8; c < 12; c++)
      check(stretch_of(c) == 0, $sformatf("core %0d stretch %0d 739 cycles after droop_en fell, expected 0", c,
                                          stretch_of(c)));
    force_cores(8, 11, -1);
    wr(RegCtrl, 32'h1);

    // Standing limit at level 0 in throttle mode
    progress("throttle action with droop_disp[0] of 9");
    force_cores(4, 7, -1);
    wr(RegDroopDisp, 32'h36A9);
    wr(RegMode, 32'h110);
    while (env.vif.cycle < first_boundary + 40) env.wait_cycles(50);
    env.wait_cycles(10);
    foreach (env.vif.core_out[c])
      check(env.vif.core_out[c].dispatch == 9 && env.vif.core_out[c].stretch == 0,
            $sformatf("core %0d dispatch %0d stretch %0d at level 0 in throttle mode, expected 9 and 0", c,
                      env.vif.core_out[c].dispatch, env.vif.core_out[c].stretch));
    force_cores(20, 20, count_for_level(2));
    env.wait_cycles(10);
    check(env.vif.core_out[20].dispatch == 6, $sformatf("core 20 dispatch %0d at level 2, expected 6",
                                                         env.vif.core_out[20].dispatch));
    force_cores(20, 20, -1);
    wr(RegDroopDisp, 32'h36AF);
    env.wait_cycles(60);
    check_activity(4, 3);
    env.flush();
    progress($sformatf("release: %0d steps in the model, %0d waits for the slot, %0d steps at the pins, %0d spacing checks",
                       dm.release_steps, dm.wait_starts, rc.steps, rc.spacing_checks));
    check(dm.wait_starts >= 3 && rc.spacing_checks >= 11, "the staggered release was not reached");
  endtask
endclass
