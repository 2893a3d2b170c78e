// Period strobes with capping off, and CAP_EN changes at period boundaries

`ifndef IND_CAP_OFF_SVH
`define IND_CAP_OFF_SVH
`include "ind_pi_model.svh"

class ind_cap_off extends ind_pi_base;
  int unsigned parts = 4;
  longint unsigned alloc_cycles_seen[$];

  function new(kpc_env env);
    super.new(env, "ind_cap_off");
    // The model checks every ratio in every cycle, with the ceiling read in the cycle after the strobe
    check_pi = 1'b0;
  endfunction

  virtual function void on_alloc(longint unsigned t);
    alloc_cycles_seen.push_back(t - period_cycle);
    progress($sformatf("allocation of the strobe in cycle %0d done after %0d cycles", period_cycle, t - period_cycle));
  endfunction

  // New loads at random, most partitions below their demand
  function void draw_loads();
    foreach (env.core[c]) set_direct(c, c, 0.5 + 2.5 * real'($urandom_range(0, 100)) / 100.0);
  endfunction

  function logic [31:0] ctrl_value(bit cap);
    logic [31:0] v = '0;
    v[CtrlCapEn]   = cap;
    v[CtrlGuardEn] = 1'b1;
    return v;
  endfunction

  // Wait until the cycle after a strobe and return it
  task automatic wait_strobe_past(longint unsigned s, int unsigned extra = 1);
    while (env.vif.cycle < s + extra) @(posedge env.vif.clk);
    check(period_cycle == s, $sformatf("period strobe in cycle %0d, expected %0d", period_cycle, s));
  endtask

  // Allocation latency of the last two allocations, 0 if they differ
  function longint unsigned steady_latency();
    int unsigned n = alloc_cycles_seen.size();
    if (n < 2 || alloc_cycles_seen[n-1] != alloc_cycles_seen[n-2]) return 0;
    return alloc_cycles_seen[n-1];
  endfunction

  task automatic round(int unsigned k);
    longint unsigned s, x;
    int unsigned floor_r, ceil_r, n0;

    // Off from the strobe, CTRL seen one cycle before it or in it
    s = next_strobe();
    draw_loads();
    wr_at(RegCtrl, ctrl_value(1'b0), s - $urandom_range(0, 1), "CAP_EN off at the strobe");
    wait_strobe_past(s, 4);

    // Ratio limits seen in the cycle after the strobe, then in the publish cycle
    s = next_strobe();
    floor_r = $urandom_range(4, 12);
    do ceil_r = (k % 2 == 0) ? $urandom_range(floor_r + 1, 40) : $urandom_range(2, floor_r); while (ceil_r == 20);
    wr_at(RegRatioLimits, (ceil_r << 8) | floor_r, s + 1, $sformatf(
          "ceiling %0d from the cycle after the strobe", ceil_r));
    wait_strobe_past(s, 4);
    s = next_strobe();
    wr_at(RegRatioLimits, (20 << 8) | 8, s + 2, "ceiling 20 from the publish cycle");
    wait_strobe_past(s, 4);

    // On in the strobe cycle itself
    s = next_strobe();
    draw_loads();
    wr_at(RegCtrl, ctrl_value(1'b1), s, "CAP_EN on at the strobe");
    wait_strobe_past(s, 4);
    wait_alloc();

    // On at the next strobe, off in the cycle after it. The allocation completes with capping off.
    s = next_strobe();
    draw_loads();
    n0 = allocs_checked;
    wr_at(RegCtrl, ctrl_value(1'b0), s + 1, "CAP_EN off in the cycle after the strobe");
    x = steady_latency();
    if (x != 0) begin
      int unsigned later;
      do later = $urandom_range(40, 100); while ((x + later) % act_window == 0);
      // A PI strobe with done_o, and one during the update, both with capping off
      force_pi_period(s + x);
      progress($sformatf("PI strobe forced with done_o in cycle %0d", s + x));
      force_pi_period(s + x + later);
      progress($sformatf("PI strobe forced during the update in cycle %0d", s + x + later));
    end else progress("allocation latency not steady, no forced strobes this round");
    while (allocs_checked == n0) @(posedge env.vif.clk);
    wait_strobe_past(next_strobe(), 4);

    // On one cycle after the strobe: a ceiling publish now, the allocation at the next strobe
    s = next_strobe();
    wr_at(RegCtrl, ctrl_value(1'b1), s + 1, "CAP_EN on in the cycle after the strobe");
    wait_strobe_past(s, 4);
    s = next_strobe();
    draw_loads();
    wait_strobe_past(s, 0);
    wait_alloc();

    // Off while the PI loops run
    wr_at(RegCtrl, ctrl_value(1'b0), last_done_cycle + $urandom_range(8, 100), "CAP_EN off during the PI update");
    wait_strobe_past(next_strobe(), 4);

    // On again with a MODE write whose cycle 2 is the strobe, so it loads one boundary later
    s = next_strobe();
    draw_loads();
    parts = (parts == 4) ? 3 : 4;
    wr_at(RegCtrl, ctrl_value(1'b1), s - 40, "CAP_EN on before the strobe");
    wr_at(RegMode, 32'(parts << 8) | 32'(k % 3), s + 1, $sformatf(
          "MODE with %0d partitions, cycle 2 at the strobe", parts));
    wait_strobe_past(s, 4);
    wait_alloc();
    s = next_strobe();
    wr_at(RegKi, $urandom_range(64, 512), s, "KI with cycle 2 one cycle before the strobe");
    wait_strobe_past(s, 4);
    wait_alloc();
    progress($sformatf(
             "round %0d: %0d ceiling publishes, %0d updates, %0d ignored strobes, %0d done-and-strobe updates, %0d errors",
             k,
             model.ceilings,
             model.updates,
             model.ignored_strobes,
             model.done_strobe_updates,
             model.errors
             ));
  endtask

  virtual task run();
    int unsigned rounds = 3;
    void'($value$plusargs("ROUNDS=%d", rounds));
    progress("reset; 200-cycle windows, 20-window periods, four partitions of 8 cores");
    ind_pi_start();
    review_timebase(20);
    direct_weights();
    for (int c = 8; c < int'(MaxCores); c++) pwr_wr(core_map_addr(c), c / 8);
    pwr_wr(RegMode, 32'h0000_0400);
    pwr_wr(RegSocketLimit, 60 * 1024);
    for (int q = 0; q < 4; q++) set_part(q, 20.0 + 4.0 * real'(q), 2.0, -1.0, q + 1);
    pwr_wr(RegKp, 64);
    pwr_wr(RegKi, 256);
    pwr_wr(RegGainShift, 8);
    pwr_wr(RegGuardMargin, 32'h100);
    draw_loads();
    set_ctrl(1'b1, 1'b0, 1'b1);
    wait_timebase();
    calibrate_writes();
    progress("capping on for three periods so that the integrators leave 0");
    wait_periods(3);
    wait_alloc();

    for (int unsigned k = 0; k < rounds; k++) round(k);
    env.wait_cycles(400);
    env.flush();

    progress($sformatf(
             "PI model: %0d cycles, %0d updates, %0d ceiling publishes (%0d with the ceiling changed in the cycle after the strobe, %0d in the publish cycle), %0d cleared non-zero integrators",
             model.cycles,
             model.updates,
             model.ceilings,
             model.ceiling_new_limits,
             model.ceiling_old_limits,
             model.integrators_cleared
             ));
    progress($sformatf(
             "allocator idle %0d cycles, %0d of them with capping off; %0d allocations done with capping off, %0d update cycles with capping off",
             model.idle_cycles,
             model.off_idle_cycles,
             model.off_during_alloc,
             model.off_update_cycles
             ));
    progress($sformatf(
             "%0d forced PI strobes ignored during an update, %0d with done_o; %0d of %0d timed writes off target",
             model.ignored_strobes,
             model.done_strobe_updates,
             timed_misses,
             timed_writes
             ));
    if (model.ambiguous_holds > 0)
      progress($sformatf(
               "%0d updates with holds that depend on the reading of an ignored strobe: %0d follow a snapshot at every strobe, %0d none at an ignored one",
               model.ambiguous_holds,
               model.reading_snapshot,
               model.reading_no_snapshot
               ));
    check(model.ceilings >= 4 * rounds && model.ceiling_new_limits >= rounds && model.ceiling_old_limits >= rounds,
          "ceiling publishes or ratio limit changes around them not reached");
    check(model.off_during_alloc >= rounds && model.off_update_cycles >= 100 * rounds,
          "capping not turned off during an allocation or a PI update");
    check(model.ignored_strobes >= 1 && model.done_strobe_updates >= 1,
          "forced PI strobes not reached with done_o and during an update");
    check(model.integrators_cleared >= 1, "no ceiling publish cleared a non-zero integrator");
    check(timed_misses == 0 && model.stimulus_errors == 0, "timed writes or forced strobes off target");
    pwr_summary();
  endtask
endclass

`endif
