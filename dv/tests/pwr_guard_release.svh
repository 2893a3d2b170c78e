// Budget guard released by a falling ratio after a budget cut

`ifndef PWR_GUARD_RELEASE_SVH
`define PWR_GUARD_RELEASE_SVH
`include "pwr_review_common.svh"

class pwr_guard_release extends pwr_review_base;
  // Leakage per voltage point, 2 W at code 144 and 6 W at code 176
  real leak_w[16] = '{0.3, 0.3, 0.3, 0.3, 0.3, 0.3, 0.3, 0.3, 0.9, 2.0, 4.0, 5.9, 7.0, 7.5, 7.5, 7.5};
  real high_w = 6.0;
  real low_w = 1.8;
  int unsigned bound = 20;

  // Budget cut and what followed it
  longint unsigned cut_limit;
  int unsigned cut_alloc = 0;  // publishes_checked value of the first publish with the cut budget
  int ratio_before = 0;
  int ratio_first = 0;
  int unsigned guard_min = 15;
  int released_after = -1;

  function new(kpc_env env);
    super.new(env, "pwr_guard_release");
  endfunction

  virtual function void on_alloc(longint unsigned t);
    if (cut_alloc == 0 && run_in.socket_limit_reg == longint'(cut_limit)) cut_alloc = publishes_checked + 1;
  endfunction

  virtual function void on_cycle(longint unsigned t);
    if (cut_alloc != 0)
      for (int c = 0; c < int'(MaxCores); c++) if (p.guard_cap[c] < guard_min) guard_min = p.guard_cap[c];
  endfunction

  virtual function void on_publish(longint unsigned t);
    longint granted = 0;
    bit all_free = 1'b1;
    int unsigned k;
    super.on_publish(t);
    if (cut_alloc == 0) begin
      ratio_before = p.part_ratio[0];
      return;
    end
    k = publishes_checked - cut_alloc + 1;
    foreach (p.pi_core_budget[c]) granted += p.pi_core_budget[c];
    foreach (p.guard_cap[c]) if (p.guard_cap[c] != 4'd15) all_free = 1'b0;
    if (k == 1) ratio_first = p.part_ratio[0];
    progress($sformatf(
             "period %0d after the cut: ratio %0d, average %0.3f W per core, budget %0.3f W per core, guard caps %s",
             k,
             p.part_ratio[0],
             real'(p.pi_part_avg[0]) / 1024.0 / 32.0,
             real'(granted) / 1024.0 / 32.0,
             all_free ? "all 15" : "held"
             ));
    if (released_after < 0 && all_free && longint'(p.pi_part_avg[0]) <= granted) released_after = int'(k);
  endfunction

  virtual task run();
    progress("reset, 200-cycle windows and 20-window periods, one partition of 32 cores");
    pwr_start();
    review_timebase(20);
    direct_weights();
    set_leak_by_voltage(leak_w);

    // The threads draw no dynamic power to speak of, so the guard cannot bring them under budget
    set_direct(0, MaxCores - 1, 0.0);
    pwr_wr(RegIdleThr, 0);
    pwr_wr(RegRatioLimits, 32'h0000_2708);
    pwr_wr(RegGuardMargin, 32'h100);
    pwr_wr(RegKp, 0);
    pwr_wr(RegKi, 39);
    pwr_wr(RegGainShift, 8);
    pwr_wr(RegSocketLimit, 32'(longint'(32.0 * high_w * 1024.0)));
    set_part(0, 300.0, 32.0 * high_w);
    set_ctrl(1'b1, 1'b1, 1'b1);
    wait_timebase();

    // Settle at 6 W per core
    progress("settling at a budget of 6 W per core");
    repeat (10) wait_publish();
    progress($sformatf("settled at ratio %0d, socket %0.2f W", p.part_ratio[0], socket_w[$]));

    // Cut the budget to 1.8 W per core
    cut_limit = longint'(32.0 * low_w * 1024.0);
    progress("budget cut to 1.8 W per core");
    pwr_wr(part_addr(0, PartGuarantee), 32'(cut_limit));
    pwr_wr(RegSocketLimit, 32'(cut_limit));
    while (cut_alloc == 0 || publishes_checked < cut_alloc + bound) @(posedge env.vif.clk);

    // Check the case as written, a partial first step and every guard cap at its minimum
    progress($sformatf(
             "ratio %0d before the cut, %0d after the first update, lowest guard cap %0d",
             ratio_before,
             ratio_first,
             guard_min
             ));
    check(ratio_first < ratio_before && ratio_first > floor_ratio, $sformatf(
          "case not reproduced: ratio %0d before the cut and %0d after the first update", ratio_before, ratio_first));
    check(guard_min == 1, $sformatf("case not reproduced: lowest guard cap %0d after the cut", guard_min));
    check(released_after >= 1 && released_after <= int'(bound), $sformatf(
          "partition not within budget with every guard cap released within %0d periods of the cut (%0d)",
          bound,
          released_after
          ));
    if (released_after >= 1) progress($sformatf("within budget, guard released, %0d periods after the cut", released_after));
    pwr_summary();
  endtask
endclass

`endif
