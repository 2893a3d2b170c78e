// DVFS under random request storms

class slow_dvfs_storm extends slow_test_base;
  int unsigned rounds = 200;
  int unsigned toggles = 0, quick_toggles = 0, tables = 0, peak_holds = 0, held_raises = 0;
  int unsigned prochot_toggles = 0, therm_changes = 0, ceil_changes = 0, plant_changes = 0;

  function new(kpc_env env);
    super.new(env, "slow_dvfs_storm");
  endfunction

  // Draw new regulator and clock-generator timing for one domain
  function void random_plant(int unsigned d);
    env.vr[d].slew_cycles = $urandom_range(1, 6);
    env.vr[d].ack_delay = $urandom_range(1, 6);
    env.vr[d].release_delay = $urandom_range(1, 5);
    env.cg[d].lock_cycles = $urandom_range(5, 300);
    env.cg[d].release_delay = $urandom_range(1, 5);
    plant_changes++;
  endfunction

  // Set the sensor codes of one domain to cool, warn or trip
  function void random_sensor(int unsigned s);
    int unsigned pick = $urandom_range(0, 9);
    if (pick < 6) env.therm[s].force_code = -1;
    else if (pick < 8) env.therm[s].force_code = 3200;  // above warn 0xC00
    else env.therm[s].force_code = 3700;  // above trip 0xE00
    therm_changes++;
  endfunction

  // Disable, maybe load a new table and guardband, enable again
  task automatic toggle_dvfs();
    // Sometimes enable again before the open handshakes have finished
    if ($urandom_range(0, 2) == 0) begin
      wr(RegCtrl, 0);
      wr(RegCtrl, 1 << CtrlDvfsEn);
      quick_toggles++;
      toggles++;
      return;
    end
    disable_dvfs();
    // A new table in two of three toggles, lower or higher than the one in force
    if ($urandom_range(0, 2) != 0) begin
      int unsigned base = $urandom_range(30, 56);
      int unsigned slope = $urandom_range(2, 3);
      for (int r = 0; r < NumRatios; r++) wr(vf_addr(r), base + slope * r);
      wr(RegVfGuard, $urandom_range(0, 10));
      tables++;
    end else if ($urandom_range(0, 1)) begin
      wr(RegVfGuard, $urandom_range(0, 10));
    end
    env.wait_cycles($urandom_range(1, 300));
    wr(RegCtrl, 1 << CtrlDvfsEn);
    toggles++;
  endtask

  // Hold one domain peak-throttled; no raise may start meanwhile
  task automatic peak_hold(int unsigned hold);
    int unsigned d = $urandom_range(0, 7);
    int unsigned r0;
    longint unsigned t_rel;
    wr(dom_addr(d, DomPeakLimit), 1);
    // A record of every core arrives within one event window of the write
    seq.hold_from[d] = env.vif.cycle + env.evt_window + 150;
    seq.hold_to[d]   = 64'hFFFF_FFFF_FFFF_FFFF;
    env.wait_cycles(env.evt_window + 150);

    // Force a raise to 60 through the floor and PROCHOT, which the hold must block
    wr(dom_addr(d, DomThermRatio), (60 << 8) | 16);
    env.platform.set_prochot(1'b1, 200);
    r0 = env.cg[d].ratio_now;
    env.wait_cycles(hold + 200);
    check(env.cg[d].ratio_now <= int'(r0), $sformatf(
          "domain %0d raised from %0d to %0d under a peak hold", d, r0, env.cg[d].ratio_now));
    seq.hold_to[d] = env.vif.cycle;
    wr(dom_addr(d, DomPeakLimit), 16'hFFFF);
    t_rel = env.vif.cycle;
    if (r0 < 60) held_raises++;

    // The hold ends with the period after the flag clears, then the raise goes ahead
    while (env.cg[d].ratio_now != 60 && env.vif.cycle - t_rel < 11000) env.wait_cycles(10);
    check(env.cg[d].ratio_now == 60, $sformatf(
          "domain %0d not at the forced ratio 60 %0d cycles after the peak hold ended (ratio %0d)",
          d,
          env.vif.cycle - t_rel,
          env.cg[d].ratio_now
          ));
    env.platform.set_prochot(1'b0, 200);
    wr(dom_addr(d, DomThermRatio), (8 << 8) | 16);
    peak_holds++;
  endtask

  virtual task run();
    int unsigned final_ratio[MaxDomains];
    int unsigned ceil;
    progress("reset and short timebase");
    start();
    short_timebase(200, 20);
    foreach (env.vr[d]) random_plant(d);
    set_weights(null, 1024, 10);
    wr(RegDispatchLevels, (4 << 8) | 15);
    progress("enable DVFS");
    enable_dvfs();

    for (int unsigned i = 0; i < rounds; i++) begin
      int unsigned pick = $urandom_range(0, 13);
      int unsigned hold = $urandom_range(100, 1500);
      // Pick the disturbance of this round
      if (pick < 3) begin
        ceil = $urandom_range(8, 63);
        wr(RegRatioLimits, (ceil << 8) | 8);
        ceil_changes++;
      end else if (pick < 5) begin
        int unsigned d = $urandom_range(0, 7);
        int unsigned tc = $urandom_range(8, 40);
        int unsigned tf = $urandom_range(4, 30);
        wr(dom_addr(d, DomThermRatio), (tf << 8) | tc);
        for (int s = 4 * d; s < 4 * d + 4; s++) random_sensor(s);
      end else if (pick < 7) begin
        bit on = ($urandom_range(0, 2) == 0);
        env.platform.set_prochot(on, $urandom_range(0, 2400));
        prochot_toggles++;
      end else if (pick < 8) begin
        // Catch a voltage handshake in flight and force the floor beside it
        for (int n = 0; n < 3000; n++) begin
          @(posedge env.vif.clk);
          if (|{env.vif.vr_req[0].req, env.vif.vr_req[3].req, env.vif.vr_req[6].req}) break;
        end
        env.platform.set_prochot(1'b1, $urandom_range(0, 2400));
        prochot_toggles++;
      end else if (pick < 9) begin
        fork
          env.platform.glitch_prochot($urandom_range(1000, 9000));
        join_none
        prochot_toggles++;
      end else if (pick < 11) begin
        random_plant($urandom_range(0, 7));
      end else if (pick < 12) begin
        toggle_dvfs();
      end else if (peak_holds < 6 && env.reg_ref.win * env.reg_ref.per <= 4000) begin
        peak_hold(hold);
      end else begin
        random_plant($urandom_range(0, 7));
      end
      env.wait_cycles(hold);
      if (i % 20 == 19)
        progress($sformatf(
                 "round %0d of %0d, %0d voltage and %0d clock launches so far",
                 i + 1,
                 rounds,
                 seq.v_launches,
                 seq.c_launches
                 ));
    end

    // Quiet down and check convergence to the PI request
    progress("storm over, releasing every limit");
    env.platform.set_prochot(1'b0);
    foreach (env.therm[s]) env.therm[s].force_code = -1;
    ceil = $urandom_range(24, 48);
    wr(RegRatioLimits, (ceil << 8) | 8);
    wait_periods(2);
    foreach (final_ratio[d]) final_ratio[d] = ceil;
    wait_settled(final_ratio, 20000, $sformatf("every domain at the PI request %0d", ceil));
    for (int d = 0; d < MaxDomains; d++)
      rd_check(dom_addr(d, DomReqRatio), ceil, $sformatf("domain %0d REQ_RATIO", d),
               32'h3F);
    env.flush();
    check(seq.raises > 20 && seq.lowers > 20 && seq.c_launches > 40, $sformatf(
          "storm too weak: %0d raises, %0d lowers, %0d clock launches",
          seq.raises,
          seq.lowers,
          seq.c_launches
          ));
    check(held_raises >= 3, $sformatf("only %0d raises were held by a peak throttle", held_raises));
    check(env.vf_mon.checked_cycles > 100000, $sformatf(
          "invariant monitor checked only %0d cycles", env.vf_mon.checked_cycles));
    check(env.vf_mon.switches >= 3, $sformatf(
          "invariant monitor switched its table %0d times for %0d new tables", env.vf_mon.switches, tables));
    progress($sformatf(
             "%0d ceiling writes, %0d thermal changes, %0d PROCHOT events, %0d plant changes, %0d floor launches beside a voltage handshake",
             ceil_changes,
             therm_changes,
             prochot_toggles,
             plant_changes,
             seq.floor_beside
             ));
    progress($sformatf(
             "%0d DVFS disable and enable pairs (%0d without waiting for idle), %0d with a new table, %0d peak holds blocking %0d raises (%0d launches checked under a hold)",
             toggles,
             quick_toggles,
             tables,
             peak_holds,
             held_raises,
             seq.held_launch_checks
             ));
    progress($sformatf(
             "invariant monitor: %0d cycles checked, %0d table switches, slowest %0d cycles after its enable",
             env.vf_mon.checked_cycles,
             env.vf_mon.switches,
             env.vf_mon.worst_switch
             ));
  endtask
endclass
