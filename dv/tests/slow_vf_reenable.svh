// Table minimum raised while DVFS is off, then enabled again

class slow_vf_reenable extends slow_test_base;
  int unsigned slew = 4;
  int unsigned repair_bound;

  function new(kpc_env env);
    super.new(env, "slow_vf_reenable");
  endfunction

  // Follow the rail of one domain after the enable and check the repair
  task automatic check_repair(int unsigned d, int unsigned need_new, int unsigned min_new,
                              string what);
    longint unsigned t0 = env.vif.cycle;
    longint unsigned t_launch = 0, t_rail = 0, t_ack = 0;
    bit clock_before = 1'b0;
    while (env.vif.cycle - t0 < repair_bound + 400) begin
      @(posedge env.vif.clk);
      if (t_launch == 0 && env.vif.vr_req[d].req) begin
        t_launch = env.vif.cycle;
        check(env.vif.vr_req[d].code == vcode_t'(need_new), $sformatf(
              "%s: first voltage request after the enable is %0d, expected need = %0d",
              what,
              env.vif.vr_req[d].code,
              need_new
              ));
      end
      if (t_ack == 0 && env.vif.cg_req[d].req) clock_before = 1'b1;
      if (t_rail == 0 && env.vr[d].code_now >= int'(min_new)) t_rail = env.vif.cycle;
      if (t_ack == 0 && env.vif.vr_req[d].req && env.vif.vr_rsp[d].ack) t_ack = env.vif.cycle;
    end
    check(t_launch != 0 && t_launch - t0 <= 8, $sformatf(
          "%s: repair request %0d cycles after the enable write returned", what, t_launch - t0));
    check(!clock_before, $sformatf(
          "%s: clock request before the repaired code was acknowledged", what));
    check(t_ack != 0 && t_ack - t0 <= repair_bound, $sformatf(
          "%s: repaired code acknowledged %0d cycles after the enable, bound %0d",
          what,
          (t_ack == 0) ? -1 : int'(t_ack - t0),
          repair_bound
          ));
    check(env.vr[d].code_now >= int'(need_new), $sformatf(
          "%s: rail at %0d after the repair, below need %0d", what, env.vr[d].code_now, need_new));
    progress($sformatf(
             "%s: repair launched %0d, rail at the minimum %0d, acknowledged %0d cycles after the enable",
             what,
             t_launch - t0,
             t_rail - t0,
             t_ack - t0
             ));
  endtask

  virtual task run();
    int unsigned target[MaxDomains];
    int unsigned ratio, vcode;
    int unsigned switches0;
    bit f_busy;

    progress("reset, short timebase, table with minimum 140 at ratio 30, guardband 4");
    start();
    short_timebase(200, 20);
    foreach (env.vr[d]) env.vr[d].slew_cycles = slew;
    // need(30) goes from 144 to 154, ten codes, plus ack and launch
    repair_bound = 10 * slew + 20;
    for (int r = 0; r < NumRatios; r++) wr(vf_addr(r), 50 + 3 * r);
    wr(RegVfGuard, 4);
    wr(RegRatioLimits, (30 << 8) | 8);
    enable_dvfs();
    foreach (target[d]) target[d] = 30;
    wait_settled(target, 60000, "every domain at ratio 30, code 144");
    read_state(0, ratio, vcode, f_busy);
    check(ratio == 30 && vcode == 144, $sformatf(
          "domain 0 STATE ratio %0d code %0d, expected 30 and 144", ratio, vcode));

    // Raise the minimum of ratio 30 while disabled
    progress("disable DVFS and raise the minimum of ratios 30 to 33 to 150");
    disable_dvfs();
    for (int r = 30; r <= 33; r++) wr(vf_addr(r), 150);
    rd_check(RegStatus, 32'h20, "table still non-decreasing", 32'h20);
    env.wait_cycles(500);
    progress("enable DVFS with the PI request unchanged");
    wr(RegCtrl, 1 << CtrlDvfsEn);
    check_repair(0, 154, 150, "minimum raised to 150");
    foreach (target[d]) target[d] = 30;
    wait_settled(target, 5000, "every domain at ratio 30, code 154");
    read_state(3, ratio, vcode, f_busy);
    check(ratio == 30 && vcode == 154, $sformatf(
          "domain 3 STATE ratio %0d code %0d, expected 30 and 154", ratio, vcode));

    // Raise the guardband alone while disabled
    progress("disable DVFS and raise the guardband from 4 to 9");
    disable_dvfs();
    wr(RegVfGuard, 9);
    env.wait_cycles(300);
    wr(RegCtrl, 1 << CtrlDvfsEn);
    repair_bound = 5 * slew + 20;
    check_repair(5, 159, 150, "guardband raised to 9");
    wait_settled(target, 5000, "every domain at ratio 30, code 159");
    switches0 = env.vf_mon.switches;

    // Table lowered below every rail while disabled: the switch is immediate
    progress("disable DVFS and lower the whole table by 20 codes");
    disable_dvfs();
    for (int r = 0; r < NumRatios; r++) wr(vf_addr(r), 30 + 3 * r);
    env.wait_cycles(300);
    wr(RegCtrl, 1 << CtrlDvfsEn);
    wait_settled(target, 5000, "every domain at ratio 30, code 129");
    check(env.vf_mon.switches == switches0 + 1, $sformatf(
          "monitor switched its table %0d times after the lowered table", env.vf_mon.switches - switches0));

    // Mixed table: domains 4 to 7 sit at the thermal ceiling 16, whose minimum falls,
    // while the minimum of ratio 30 rises. No rail may drop below the table in force
    // until every raised rail has been acknowledged.
    progress("domains 4 to 7 warned down to ratio 16");
    for (int s = 16; s < 32; s++) env.therm[s].force_code = 3200;
    for (int d = 4; d < 8; d++) target[d] = 16;
    wait_settled(target, 20000, "domains 0 to 3 at ratio 30, domains 4 to 7 at 16");
    progress("disable DVFS, lower the minimum of ratio 16 by 20 and raise ratio 30 to 170");
    disable_dvfs();
    for (int r = 0; r < NumRatios; r++) wr(vf_addr(r), (r < 30) ? 10 + 3 * r : ((30 + 3 * r > 170) ? 30 + 3 * r : 170));
    env.wait_cycles(300);
    wr(RegCtrl, 1 << CtrlDvfsEn);

    // STATUS.DVFS_ACTIVE rises once the programmed table is in force. A rail read after
    // the status can only be higher than when the status was sampled.
    begin
      logic [31:0] st;
      longint unsigned t0 = env.vif.cycle;
      int unsigned low = 255;
      do rd(RegStatus, st); while (!st[StatusDvfsActive] && env.vif.cycle - t0 < 10000);
      for (int d = 0; d < 4; d++) if (env.vr[d].code_now < int'(low)) low = env.vr[d].code_now;
      check(st[StatusDvfsActive], "STATUS.DVFS_ACTIVE not high 10,000 cycles after the enable");
      check(low >= 170, $sformatf(
            "STATUS.DVFS_ACTIVE high %0d cycles after the enable with a domain 0 to 3 rail at %0d, below the programmed minimum 170",
            env.vif.cycle - t0,
            low
            ));
      progress($sformatf("STATUS.DVFS_ACTIVE seen %0d cycles after the enable, lowest raised rail %0d", env.vif.cycle - t0,
                         low));
    end
    wait_settled(target, 10000, "domains 0 to 3 at code 179, domains 4 to 7 at code 67");
    check(env.vf_mon.switches == switches0 + 2, $sformatf(
          "monitor switched its table %0d times after the mixed table", env.vf_mon.switches - switches0));
    progress($sformatf("monitor switched to the mixed table, slowest switch %0d cycles after its enable",
                       env.vf_mon.worst_switch));
    for (int s = 16; s < 32; s++) env.therm[s].force_code = -1;

    // A non-monotonic table refuses the enable
    progress("a table that decreases refuses the enable");
    disable_dvfs();
    wr(vf_addr(40), 10);
    rd_check(RegStatus, 32'h0, "STATUS.VF_OK low for a decreasing table", 32'h20);
    wr(RegCtrl, 1 << CtrlDvfsEn, AxiSlverr);
    rd_check(RegCtrl, 32'h0, "CTRL after a refused enable", 32'h4);
    wr(vf_addr(40), 170);
    wr(RegCtrl, 1 << CtrlDvfsEn);
    wr(vf_addr(5), 80, AxiSlverr);
    env.wait_cycles(1000);
    env.flush();
    check(env.vf_mon.switches >= 4, $sformatf("invariant monitor switched its table only %0d times",
                                              env.vf_mon.switches));
    progress($sformatf("invariant monitor: %0d cycles checked, %0d table switches", env.vf_mon.checked_cycles,
                       env.vf_mon.switches));
  endtask
endclass
