// Integrator hold and no raise under a peak throttle

`include "pwr_common.svh"

class pwr_loop_peak_hold extends pwr_test_base;
  bit peak_now_period[MaxDomains];
  bit peak_last_period[MaxDomains];
  bit cg_req_prev[MaxDomains];
  int unsigned held_updates = 0;
  int unsigned throttled_periods = 0;
  int prev_ratio1 = -1;

  function new(kpc_env env);
    super.new(env, "pwr_loop_peak_hold");
  endfunction

  // No clock raise on a domain peak-throttled in the decision cycle, earlier in its period or in the last one
  bit hold_prev[MaxDomains];

  virtual function void on_cycle(longint unsigned t);
    foreach (cg_req_prev[d]) begin
      bit req = env.vif.cg_req[d].req;
      if (req && !cg_req_prev[d] && hold_prev[d] && env.vif.cg_req[d].ratio > p.dom_state[d].ratio && !p.dom_floor[d])
        error($sformatf(
              "cycle %0d: domain %0d raises its clock to %0d from %0d under a peak hold",
              t,
              d,
              env.vif.cg_req[d].ratio,
              p.dom_state[d].ratio
              ));
      cg_req_prev[d] = req;
      peak_now_period[d] |= p.seq_peak_thr[d];
      hold_prev[d] = peak_now_period[d] || peak_last_period[d];
      if (p.tick.period) begin
        peak_last_period[d] = peak_now_period[d];
        peak_now_period[d]  = 1'b0;
      end
    end
  endfunction

  // A held integrator never raises the ratio of the throttled partition
  virtual function void on_publish(longint unsigned t);
    if (ref_pi.held[1]) begin
      held_updates++;
      if (prev_ratio1 >= 0 && ref_pi.error[1] > 0 && ref_pi.integ[1] > 0)
        check(int'(p.part_ratio[1]) <= prev_ratio1 || act_kp != 0, $sformatf(
              "cycle %0d: partition 1 ratio rose from %0d to %0d in a held period", t, prev_ratio1, p.part_ratio[1]));
    end
    if (snap_peak[1]) throttled_periods++;
    progress($sformatf(
             "domain 1: clock ratio %0d, code %0d, dispatch %0d, core 4 average %0d, partition 1 average %0d budget %0d",
             env.cg[1].ratio_now,
             p.dom_state[1].vcode,
             env.vif.core_out[4].dispatch,
             core_avg_est[4],
             p.pi_part_avg[1],
             ref_pi.granted[1]
             ));
    prev_ratio1 = p.part_ratio[1];
  endfunction

  virtual task run();
    progress("reset and configure");
    pwr_start();
    pwr_timebase(200, 20);
    program_weights();
    pwr_wr(RegRatioLimits, 32'h0000_3008);
    pwr_wr(RegSocketLimit, 200 * 1024);
    pwr_wr(RegMode, 32'h0000_0800);
    pwr_wr(RegKp, 0);
    pwr_wr(RegKi, 6);
    pwr_wr(RegGainShift, 2);
    pwr_wr(RegIdleThr, 0);
    foreach (env.core[c]) begin
      env.core[c].set_activity(0.8);
      pwr_wr(core_map_addr(c), c / 4);
    end
    // Partition 1 gets a budget its rail cannot carry under the lowered peak limit
    for (int q = 0; q < 8; q++) set_part(q, 20.0, 5.0);
    set_part(1, 22.0, 22.0);
    set_ctrl(1'b1, 1'b1);
    repeat (3) wait_publish();

    // Rail limit of domain 1 well below what its cores draw at the ceiling (4 cores near 5 W at about 0.75 V)
    progress("lower the peak limit of domain 1");
    pwr_wr(dom_addr(1, DomPeakLimit), 16'(20 * 64));
    pwr_wr(RegPeakHyst, 16'(2 * 64));
    repeat (12) begin
      wait_publish();
      progress($sformatf(
               "partition 1 ratio %0d, error %0d, hold %0d, integrator %0d, throttled periods %0d",
               p.part_ratio[1],
               ref_pi.error[1],
               ref_pi.held[1],
               ref_pi.integ[1],
               throttled_periods
               ));
    end
    check(throttled_periods >= 3, $sformatf(
          "domain 1 was peak-throttled in only %0d periods, the stimulus is too weak", throttled_periods));
    check(held_updates >= 3, $sformatf("only %0d held updates of partition 1", held_updates));
    pwr_summary();
  endtask
endclass
