// Closed-loop trace for the SciPy model of the fixed-point loop and plant

`include "pwr_common.svh"

class pwr_pi_scipy extends pwr_test_base;
  int          fd                          = 0;
  string       trace_name;
  int          clock_ratio   [MaxDomains];
  int          dispatch      [  MaxCores];
  int unsigned periods_traced              = 0;
  int unsigned run_periods                 = 40;
  real         limit_w                     = 150.0;

  function new(kpc_env env);
    super.new(env, "pwr_pi_scipy");
  endfunction

  virtual function void on_cycle(longint unsigned t);
    if (fd == 0) return;
    if (p.tick.period) $fdisplay(fd, "S %0d", t);
    foreach (dispatch[c]) begin
      if (env.vif.core_out[c].stretch != 0)
        error($sformatf("cycle %0d: core %0d stretched with droop response off", t, c));
      if (int'(env.vif.core_out[c].dispatch) != dispatch[c]) begin
        dispatch[c] = int'(env.vif.core_out[c].dispatch);
        $fdisplay(fd, "P %0d %0d %0d", t, c, dispatch[c]);
      end
    end
    foreach (clock_ratio[d]) begin
      if (env.cg[d].ratio_now != clock_ratio[d]) begin
        clock_ratio[d] = env.cg[d].ratio_now;
        $fdisplay(fd, "R %0d %0d %0d", t, d, clock_ratio[d]);
      end
    end
  endfunction

  virtual function void on_publish(longint unsigned t);
    string line;
    if (fd == 0 || expect_ceiling) return;
    line = $sformatf("K %0d", t);
    // Packed arrays are printed by index, partition 0 first
    for (int q = 0; q < int'(MaxParts); q++) line = {line, $sformatf(" %0d", ref_pi.granted[q])};
    for (int q = 0; q < int'(MaxParts); q++) line = {line, $sformatf(" %0d", p.pi_part_avg[q])};
    for (int q = 0; q < int'(MaxParts); q++) line = {line, $sformatf(" %0d", p.part_ratio[q])};
    for (int q = 0; q < int'(MaxParts); q++) line = {line, $sformatf(" %0d", ref_pi.held[q])};
    for (int q = 0; q < int'(MaxParts); q++) line = {line, $sformatf(" %0d", ref_pi.integ[q])};
    $fdisplay(fd, "%s", line);
    line = $sformatf("Q %0d", t);
    foreach (core_avg_est[c]) line = {line, $sformatf(" %0d", core_avg_est[c])};
    $fdisplay(fd, "%s", line);
    periods_traced++;
  endfunction

  function void set_activity_all(real a);
    foreach (env.core[c]) begin
      env.core[c].set_activity(a);
      if (fd != 0) $fdisplay(fd, "A %0d %0d %0.6f", env.vif.cycle, c, a);
    end
  endfunction

  virtual task run();
    string line;
    if (!$value$plusargs("TRACE=%s", trace_name)) trace_name = "build/pwr_pi_scipy.txt";
    progress($sformatf("trace %s", trace_name));
    fd = $fopen(trace_name, "w");
    if (fd == 0) begin
      error($sformatf("cannot open trace %s", trace_name));
      return;
    end
    pwr_start();
    foreach (clock_ratio[d]) begin
      clock_ratio[d] = env.cg[d].ratio_now;
      $fdisplay(fd, "R 0 %0d %0d", d, clock_ratio[d]);
    end
    foreach (dispatch[c]) dispatch[c] = -1;

    // Partition p owns domain p, period of 25 windows of 400 cycles
    wr(RegPeriodWindows, 25);
    shadow_write(RegPeriodWindows, 25);
    program_weights();
    pwr_wr(RegRatioLimits, 32'h0000_3008);
    pwr_wr(RegSocketLimit, 32'(longint'(limit_w * 1024.0)));
    pwr_wr(RegMode, 32'h0000_0800);
    pwr_wr(RegKp, 1);
    pwr_wr(RegKi, 6);
    pwr_wr(RegGainShift, 2);
    pwr_wr(RegIdleThr, 0);
    foreach (env.core[c]) pwr_wr(core_map_addr(c), c / 4);
    for (int q = 0; q < 8; q++) set_part(q, 100.0, 5.0);

    // Plant description
    $fdisplay(fd, "H kp 1 ki 6 shift 2 floor 8 ceil 48 window 400 period 25 evt_window %0d weight_shift 10 limit %0d",
              env.evt_window, longint'(limit_w * 1024.0));
    line = "W";
    for (int e = 0; e < int'(NumEventsFixed); e++) line = {line, " 1600"};
    $fdisplay(fd, "%s", line);
    foreach (env.core[c]) begin
      line = $sformatf("C %0d %0d %0d", c, c / 4, env.evt_offset[c/4]);
      foreach (env.core[c].evt_rate[e]) line = {line, $sformatf(" %0.9f", env.core[c].evt_rate[e])};
      $fdisplay(fd, "%s", line);
    end
    set_activity_all(0.9);
    set_ctrl(1'b1, 1'b1);

    // Run, with a load decrease and a load increase
    for (int unsigned k = 0; k < run_periods; k++) begin
      wait_publish();
      if (k == run_periods / 3) set_activity_all(0.6);
      if (k == 2 * run_periods / 3) set_activity_all(0.9);
      if (k % 5 == 4) progress($sformatf("%0d periods traced", periods_traced));
    end
    $fclose(fd);
    fd = 0;
    progress($sformatf("%0d periods written to %s", periods_traced, trace_name));
    check(periods_traced >= run_periods - 2, "too few periods traced");
    pwr_summary();
  endtask
endclass
