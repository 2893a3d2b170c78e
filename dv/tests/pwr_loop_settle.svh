// Closed loop after a workload step at the reset timebase

`ifndef PWR_LOOP_SETTLE_SVH
`define PWR_LOOP_SETTLE_SVH
`include "pwr_common.svh"

class pwr_loop_settle extends pwr_test_base;
  real         socket_w[$];  // estimated socket power per period, from the period averages
  real         limit_w                                                                      = 150.0;
  int unsigned observe                                                                      = 21;

  function new(kpc_env env, string name = "pwr_loop_settle");
    super.new(env, name);
  endfunction

  virtual function void on_publish(longint unsigned t);
    longint s = 0;
    foreach (p.pi_part_avg[q]) s += p.pi_part_avg[q];
    socket_w.push_back(real'(s) / 1024.0);
  endfunction

  // Common closed-loop setup: partition p owns domain p, DVFS and capping on
  task automatic loop_setup(real activity, int unsigned kp = 0, int unsigned ki = 6, int unsigned shift = 2);
    program_weights();
    pwr_wr(RegRatioLimits, 32'h0000_3008);
    pwr_wr(RegSocketLimit, 32'(longint'(limit_w * 1024.0)));
    pwr_wr(RegMode, 32'h0000_0800);
    pwr_wr(RegKp, kp);
    pwr_wr(RegKi, ki);
    pwr_wr(RegGainShift, shift);
    pwr_wr(RegIdleThr, 0);
    foreach (env.core[c]) begin
      env.core[c].set_activity(activity);
      pwr_wr(core_map_addr(c), c / 4);
    end
    for (int q = 0; q < 8; q++) set_part(q, 100.0, 5.0);
    set_ctrl(1'b1, 1'b1);
  endtask

  // Step every core's activity just after a boundary and score the response
  task automatic step_and_score(real activity, string what);
    int unsigned first;
    int settled = -1;
    real peak = 0.0;
    real lo = limit_w * 0.98;
    real hi = limit_w * 1.02;
    bit from_below;
    real above = 0.0;
    while (env.vif.cycle != period_cycle + 10) @(posedge env.vif.clk);
    foreach (env.core[c]) env.core[c].set_activity(activity);
    // The publish of this period still reports the period before the step
    wait_publish();
    first = socket_w.size();
    progress($sformatf("%s: activity %0.2f from cycle %0d", what, activity, env.vif.cycle));
    for (int k = 0; k < int'(observe); k++) begin
      wait_publish();
      progress($sformatf(
               "%s: period %0d after the step, estimated socket power %0.2f W (limit %0.1f W)",
               what,
               k + 1,
               socket_w[$],
               limit_w
               ));
    end

    // Settling: the first period from which every later period is within 2% of the limit
    for (int k = int'(socket_w.size()) - 1; k >= int'(first); k--) begin
      if (socket_w[k] < lo || socket_w[k] > hi) break;
      settled = k - int'(first) + 1;
    end
    // Overshoot: the excursion past the limit on the side opposite to the disturbance
    from_below = socket_w[first] < limit_w;
    for (int k = int'(first); k < int'(socket_w.size()); k++) begin
      real past = from_below ? socket_w[k] - limit_w : limit_w - socket_w[k];
      if (past > peak) peak = past;
      if (k > int'(first) && socket_w[k] - limit_w > above) above = socket_w[k] - limit_w;
    end
    progress(
        $sformatf(
        "%s: largest excess above the limit from the second period after the step %0.2f%%", what, 100.0 * above / limit_w));
    progress($sformatf(
             "%s: settled within 2%% after %0d period(s), overshoot %0.2f%% of the limit",
             what,
             settled,
             100.0 * peak / limit_w
             ));
    check(settled >= 1 && settled <= 20, $sformatf(
          "%s: socket power not within 2%% of the limit inside 20 periods (%0d)", what, settled));
    check(peak < 0.05 * limit_w, $sformatf(
          "%s: overshoot %0.2f W, 5%% of the limit is %0.2f W", what, peak, 0.05 * limit_w));
  endtask

  virtual task run();
    progress("reset and configure, reset timebase");
    pwr_start();
    loop_setup(0.9);
    progress("warm up for 6 periods");
    repeat (6) wait_publish();
    step_and_score(0.6, "load decrease");
    pwr_summary();
  endtask
endclass

`endif
