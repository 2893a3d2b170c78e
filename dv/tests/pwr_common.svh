// Power-path test base: register shadows, period monitor, allocation and PI checks

`ifndef PWR_COMMON_SVH
`define PWR_COMMON_SVH

import kpc_ref_pkg::*;

class pwr_test_base extends kpc_test_base;
  virtual kpc_pwr_probe_if p;

  // Register values as written, pending and active copies of the shadowed ones
  kpc_ref_alloc_in pend;
  kpc_ref_alloc_in act;
  longint pend_kp = 0, pend_ki = 0, act_kp = 0, act_ki = 0;
  int unsigned pend_shift = 0, act_shift = 0;
  int unsigned pend_window = 400, pend_period = 100, act_window = 400, act_period = 100;
  longint unsigned tb_write_cycle = 0;
  bit tb_pending = 1'b0;
  int floor_ratio = 8;
  int ceil_ratio = 20;
  int unsigned headroom = 32;
  longint dom_cap_max[MaxDomains];
  bit cap_en = 1'b0;
  bit dvfs_en = 1'b0;

  // Period monitor
  longint unsigned period_cycle = 0;
  int unsigned periods = 0;
  bit monitor_on = 1'b0;
  kpc_ref_alloc_in run_in;
  bit alloc_running = 1'b0;
  bit avg_seen = 1'b0;
  longint unsigned busy_low_cycles = 0;
  longint unsigned last_done_cycle = 0;
  longint unsigned expect_publish_cycle = 0;
  bit expect_publish = 1'b0;
  bit expect_ceiling = 1'b0;
  int ceiling_ratio_seen = 0;
  kpc_ref_alloc ref_alloc;
  kpc_ref_pi ref_pi;
  longint core_avg_est[MaxCores];
  bit sticky_held[MaxDomains], sticky_peak[MaxDomains], sticky_guard[MaxCores];
  bit snap_held[MaxDomains], snap_peak[MaxDomains], snap_guard[MaxCores];
  ratio_t last_dom_ratio[MaxDomains];
  bit have_dom_ratio = 1'b0;

  // Checks to run and their figures
  bit check_alloc = 1'b1;
  bit dumped = 1'b0;
  bit check_pi = 1'b1;
  int unsigned allocs_checked = 0;
  int unsigned publishes_checked = 0;
  real worst_part_err = 0.0;  // fraction of L
  real worst_core_err = 0.0;  // fraction of L
  longint unsigned worst_alloc_cycles = 0;
  longint unsigned worst_publish_cycles = 0;

  // Last allocation seen, for the tests
  longint last_part_budget[MaxParts];
  longint last_core_budget[MaxCores];
  longint last_limit = 0;
  int unsigned last_alloc_period = 0;

  function new(kpc_env env, string name);
    super.new(env, name);
    pend = new();
    act = new();
    ref_alloc = new();
    ref_pi = new();
    foreach (dom_cap_max[d]) dom_cap_max[d] = 24'hFFFFFF;
    foreach (core_avg_est[c]) core_avg_est[c] = 0;
  endfunction

  // Reset, find the probe and start the monitor
  task automatic pwr_start();
    p = kpc_ref_pkg::probe;
    if (p == null) begin
      error("power-path probe not bound, compile with dv/ref/kpc_ref.f");
      return;
    end
    start();
    monitor_on = 1'b1;
    fork
      monitor();
    join_none
  endtask

  // Shorter timebase for tests whose figures do not depend on it; the core event window stays as it is
  task automatic pwr_timebase(int unsigned window, int unsigned period);
    wr(RegPeriodWindows, period);
    wr(RegWindowCycles, window);
    shadow_write(RegPeriodWindows, period);
    shadow_write(RegWindowCycles, window);
  endtask

  // Cycles per period in force
  function longint unsigned period_len();
    return longint'(act_window) * longint'(act_period);
  endfunction

  // Wait until a write cannot meet a period boundary
  task automatic wait_quiet(int unsigned margin = 300);
    while (periods > 0 && (period_cycle + period_len() <= env.vif.cycle + margin || env.vif.cycle < period_cycle + 4))
      @(posedge env.vif.clk);
  endtask

  // Write through the AXI master and track the pending copy
  task automatic pwr_wr(logic [15:0] addr, logic [31:0] data, logic [3:0] user = RequesterMgmt,
                        axi_status_e expect_status = AxiOkay);
    wait_quiet();
    wr(addr, data, expect_status, 4'hF, user);
    if (expect_status != AxiOkay) return;
    shadow_write(addr, data);
  endtask

  // Update the test's copy of a register
  function void shadow_write(logic [15:0] addr, logic [31:0] data);
    if (addr == RegCtrl) begin
      cap_en  = data[CtrlCapEn];
      dvfs_en = data[CtrlDvfsEn];
    end else if (addr == RegMode) begin
      pend.policy = policy_e'(data[1:0]);
      pend.parts_in_use = data[11:8];
    end else if (addr == RegSocketLimit) pend.socket_limit_reg = data[23:0];
    else if (addr == RegKp) pend_kp = data[15:0];
    else if (addr == RegKi) pend_ki = data[15:0];
    else if (addr == RegGainShift) pend_shift = data[4:0];
    else if (addr == RegRatioLimits) begin
      floor_ratio = data[5:0];
      ceil_ratio  = data[13:8];
    end else if (addr == RegHeadroom) headroom = data[7:0];
    else if (addr == RegWindowCycles) begin
      pend_window = data[15:0];
      tb_pending = 1'b1;
      tb_write_cycle = env.vif.cycle;
    end else if (addr == RegPeriodWindows) begin
      pend_period = data[15:0];
      tb_pending = 1'b1;
      tb_write_cycle = env.vif.cycle;
    end else if (addr >= CoreMapBase && addr < CoreMapBase + 16'h80) pend.core_map[(addr-CoreMapBase)/4] = data[2:0];
    else if (addr >= DomBase && addr < DomBase + 16'h200 && (addr - DomBase) % DomStride == DomCapMax)
      dom_cap_max[(addr-DomBase)/DomStride] = data[23:0];
    else if (addr >= PartBase) begin
      int unsigned part = (addr - PartBase) / PartStride;
      logic [15:0] offset = 16'((addr - PartBase) % PartStride);
      case (offset)
        PartDemand: pend.demand[part] = data[23:0];
        PartWeight: pend.weight[part] = data[7:0];
        PartGuarantee: pend.guarantee[part] = data[23:0];
        PartCap: pend.cap[part] = data[23:0];
        PartRank: pend.rank[part] = data[2:0];
        default: ;
      endcase
    end
  endfunction

  // Partition registers in one call
  task automatic set_part(int unsigned part, real demand_w, real guarantee_w, real cap_w = -1.0,
                          int unsigned weight = 1);
    pwr_wr(part_addr(part, PartDemand), 32'(longint'(demand_w * 1024.0)));
    pwr_wr(part_addr(part, PartGuarantee), 32'(longint'(guarantee_w * 1024.0)));
    pwr_wr(part_addr(part, PartCap), (cap_w < 0.0) ? 32'hFFFFFF : 32'(longint'(cap_w * 1024.0)));
    pwr_wr(part_addr(part, PartWeight), weight);
  endtask

  // Program event weights so a core at full activity and ratio 20 shows about 5 W
  task automatic program_weights(int unsigned weight = 1600, int unsigned shift = 10);
    for (int e = 0; e < int'(NumEventsFixed); e++) wr(weight_addr(e), weight);
    wr(RegWeightShift, shift);
  endtask

  task automatic set_ctrl(bit cap, bit dvfs, bit guard = 1'b0, bit droop = 1'b0);
    logic [31:0] v = '0;
    v[CtrlDroopEn] = droop;
    v[CtrlCapEn]   = cap;
    v[CtrlDvfsEn]  = dvfs;
    v[CtrlGuardEn] = guard;
    pwr_wr(RegCtrl, v);
  endtask

  task automatic wait_periods(int unsigned n);
    int unsigned target = periods + n;
    while (periods < target) @(posedge env.vif.clk);
  endtask

  // Wait for the next allocation to be checked
  task automatic wait_alloc();
    int unsigned n = allocs_checked;
    while (allocs_checked == n) @(posedge env.vif.clk);
  endtask

  task automatic wait_publish();
    int unsigned n = publishes_checked;
    while (publishes_checked == n) @(posedge env.vif.clk);
  endtask

  // Upper clamp of the domain budget cap
  function longint dom_cap(int unsigned d);
    return dom_cap_max[d];
  endfunction

  // Hooks for the tests
  virtual function void on_alloc(longint unsigned t);
  endfunction

  virtual function void on_publish(longint unsigned t);
  endfunction

  virtual function void on_cycle(longint unsigned t);
  endfunction

  // Per-cycle monitor of the power path, values of the cycle that ends at each edge
  task automatic monitor();
    forever begin
      @(posedge env.vif.clk);
      if (!monitor_on) continue;
      monitor_cycle(env.vif.cycle);
    end
  endtask

  function void monitor_cycle(longint unsigned t);
    if (p.rst_n !== 1'b1) begin
      ref_pi.reset();
      alloc_running  = 1'b0;
      expect_publish = 1'b0;
      have_dom_ratio = 1'b0;
      foreach (sticky_held[d]) begin
        sticky_held[d] = 1'b0;
        sticky_peak[d] = 1'b0;
      end
      foreach (sticky_guard[c]) sticky_guard[c] = 1'b0;
      return;
    end

    // Hold flags over the period
    foreach (sticky_held[d]) begin
      sticky_held[d] |= p.pi_dom_held[d];
      sticky_peak[d] |= p.pi_peak_thr[d];
    end
    foreach (sticky_guard[c]) sticky_guard[c] |= (p.guard_cap[c] != 4'd15);

    // Ratios change only with the publish strobe
    if (have_dom_ratio && !p.ratio_valid) begin
      foreach (last_dom_ratio[d])
      if (p.dom_ratio[d] != last_dom_ratio[d])
        error($sformatf(
              "cycle %0d: domain %0d ratio changed from %0d to %0d without ratio_valid",
              t,
              d,
              last_dom_ratio[d],
              p.dom_ratio[d]
              ));
    end
    foreach (last_dom_ratio[d]) last_dom_ratio[d] = p.dom_ratio[d];
    have_dom_ratio = 1'b1;

    // Busy while an allocation runs
    if (alloc_running && t > period_cycle && !p.alloc_done && !p.alloc_busy) busy_low_cycles++;

    // Core averages of this period
    if (p.est_avg_valid) foreach (core_avg_est[c]) core_avg_est[c] = p.core_avg[c];
    if (alloc_running && !avg_seen && p.alloc_avg_valid) begin
      avg_seen = 1'b1;
      foreach (run_in.core_avg[c]) run_in.core_avg[c] = p.alloc_core_avg[c];
    end

    // Leakage of core c sampled in cycle S+1+c
    if (alloc_running && t > period_cycle && t <= period_cycle + MaxCores)
      run_in.core_leak[t-period_cycle-1] = p.core_leak[t-period_cycle-1];

    // Inputs sampled in the cycle after the strobe
    if (periods > 0 && t == period_cycle + 1) check_active_copies(t);

    if (p.alloc_done) alloc_done(t);
    if (p.ratio_valid) publish(t);
    if (expect_publish && t > expect_publish_cycle) begin
      error($sformatf("cycle %0d: no ratio_valid by cycle %0d", t, expect_publish_cycle));
      expect_publish = 1'b0;
    end
    if (alloc_running && t > period_cycle + 2000) begin
      error($sformatf("cycle %0d: allocation started at %0d has not finished in 2,000 cycles", t, period_cycle));
      alloc_running = 1'b0;
    end

    if (p.tick.period) period_strobe(t);
    on_cycle(t);
  endfunction

  // Period boundary: the active copies load and the allocator starts
  function void period_strobe(longint unsigned t);
    if (alloc_running) error($sformatf("cycle %0d: period strobe while the allocation of %0d runs", t, period_cycle));
    period_cycle = t;
    periods++;
    act = pend.copy();
    act_kp = pend_kp;
    act_ki = pend_ki;
    act_shift = pend_shift;
    if (tb_pending && tb_write_cycle + 32 < t) begin
      act_window = pend_window;
      act_period = pend_period;
      tb_pending = 1'b0;
    end
    foreach (snap_held[d]) begin
      snap_held[d]   = sticky_held[d];
      snap_peak[d]   = sticky_peak[d];
      sticky_held[d] = 1'b0;
      sticky_peak[d] = 1'b0;
    end
    foreach (snap_guard[c]) begin
      snap_guard[c]   = sticky_guard[c];
      sticky_guard[c] = 1'b0;
    end
    if (p.glob.cap_en) begin
      run_in = act.copy();
      run_in.plat_limit = p.plat_pwr_limit;
      run_in.headroom = headroom;
      alloc_running = 1'b1;
      avg_seen = 1'b0;
      busy_low_cycles = 0;
    end else begin
      expect_publish = 1'b1;
      expect_ceiling = 1'b1;
      expect_publish_cycle = t + 2;
    end
    if (cap_en != p.glob.cap_en)
      error($sformatf("cycle %0d: CTRL.CAP_EN seen as %0d, written %0d", t, p.glob.cap_en, cap_en));
  endfunction

  // The active copies in the units match what the test wrote
  function void check_active_copies(longint unsigned t);
    string bad = "";
    if (p.glob.policy != act.policy || p.glob.parts_in_use != 4'(act.parts_in_use))
      bad = $sformatf(
          "%s MODE (%0d/%0d, written %0d/%0d)", bad, p.glob.policy, p.glob.parts_in_use, act.policy, act.parts_in_use
      );
    if (p.glob.socket_limit != pwr_t'(act.socket_limit_reg)) bad = {bad, " SOCKET_LIMIT"};
    if (p.glob.kp != 16'(act_kp) || p.glob.ki != 16'(act_ki) || p.glob.gain_shift != 5'(act_shift))
      bad = {bad, " KP/KI/GAIN_SHIFT"};
    for (int q = 0; q < int'(MaxParts); q++) begin
      if (p.part[q].demand != pwr_t'(act.demand[q]) || p.part[q].guarantee != pwr_t'(act.guarantee[q]) ||
          p.part[q].cap != pwr_t'(act.cap[q]) || p.part[q].weight != 8'(act.weight[q]) ||
          p.part[q].rank != part_idx_t'(act.rank[q]))
        bad = {bad, $sformatf(" partition %0d", q)};
    end
    foreach (act.core_map[c])
    if (p.core_map[c] != part_idx_t'(act.core_map[c])) bad = {bad, $sformatf(" CORE_MAP %0d", c)};
    // The domain cap and sustained power come from the current limiter, which updates them at each bucket
    if (alloc_running) begin
      foreach (run_in.dom_cap[d]) begin
        run_in.dom_cap[d] = p.dom_cap[d];
        run_in.dom_sust_pwr[d] = p.dom_sust_pwr[d];
      end
    end
    if (p.glob.headroom != 8'(headroom)) bad = {bad, " HEADROOM"};
    check(bad == "", $sformatf(
          "cycle %0d: active registers after the boundary differ from the values written:%s", t, bad));
  endfunction

  // Allocation finished: compare with exact water-filling
  function void alloc_done(longint unsigned t);
    longint unsigned cycles;
    real lim;
    real tol_req;
    real tol_spec;
    real sum_parts = 0.0;
    real part_sum[MaxParts];
    real dom_sum[MaxDomains];
    if (!alloc_running) begin
      error($sformatf("cycle %0d: done_o without an allocation in progress", t));
      return;
    end
    alloc_running = 1'b0;
    last_done_cycle = t;
    cycles = t - period_cycle;
    if (cycles > worst_alloc_cycles) worst_alloc_cycles = cycles;
    check(cycles <= 2000, $sformatf("allocation took %0d cycles, more than 2,000", cycles));
    check(avg_seen, $sformatf("cycle %0d: done_o before avg_valid_i", t));
    check(busy_low_cycles == 0, $sformatf(
          "cycle %0d: busy_o low for %0d cycles during the allocation", t, busy_low_cycles));
    expect_publish = 1'b1;
    expect_ceiling = 1'b0;
    expect_publish_cycle = t + 32 + 10 * 8 + 2;

    foreach (last_part_budget[q]) last_part_budget[q] = p.part_budget[q];
    foreach (last_core_budget[c]) last_core_budget[c] = p.core_budget[c];
    last_alloc_period = periods;
    if (!check_alloc) begin
      allocs_checked++;
      on_alloc(t);
      return;
    end

    ref_alloc.run(run_in);
    lim = ref_alloc.limit;
    last_limit = longint'(lim);
    tol_req = 0.01 * lim;
    tol_spec = ref_alloc.socket_oversub ? lim / 2048.0 + 32.0 : lim / 4096.0 + 8.0;

    // Partition budgets
    foreach (part_sum[q]) part_sum[q] = 0.0;
    foreach (dom_sum[d]) dom_sum[d] = 0.0;
    for (int q = 0; q < int'(MaxParts); q++) begin
      real hw = real'(p.part_budget[q]);
      real err = hw - ref_alloc.part_budget[q];
      if (err < 0.0) err = -err;
      sum_parts += hw;
      if (lim > 0.0 && err / lim > worst_part_err) worst_part_err = err / lim;
      check(err <= tol_req, $sformatf(
            "cycle %0d: partition %0d budget %0.0f, exact %0.1f, off by more than 1%% of L = %0.0f",
            t,
            q,
            hw,
            ref_alloc.part_budget[q],
            lim
            ));
      check(err <= tol_spec, $sformatf(
            "cycle %0d: partition %0d budget %0.0f, exact %0.1f, outside the stated bound %0.1f",
            t,
            q,
            hw,
            ref_alloc.part_budget[q],
            tol_spec
            ));
    end
    check(sum_parts <= lim, $sformatf("cycle %0d: partition budgets sum to %0.0f, above L = %0.0f", t, sum_parts, lim));

    // Core budgets, one message per allocation
    begin
      int unsigned bad_req = 0;
      int unsigned bad_spec = 0;
      string first_bad = "";
      for (int c = 0; c < int'(MaxCores); c++) begin
        real hw = real'(p.core_budget[c]);
        real err = hw - ref_alloc.core_budget[c];
        if (err < 0.0) err = -err;
        if (run_in.core_map[c] < run_in.parts_in_use) part_sum[run_in.core_map[c]] += hw;
        else
          check(hw == 0.0, $sformatf("cycle %0d: core %0d outside the partitions in use has budget %0.0f", t, c, hw));
        dom_sum[c/4] += hw;
        if (lim > 0.0 && err / lim > worst_core_err) worst_core_err = err / lim;
        if (err > tol_req) bad_req++;
        if (err > tol_spec + 34.0) begin
          bad_spec++;
          if (first_bad == "")
            first_bad = $sformatf(
                "core %0d (partition %0d, claim %0d) budget %0.0f, exact %0.1f",
                c,
                run_in.core_map[c],
                ref_alloc.core_claim[c],
                hw,
                ref_alloc.core_budget[c]
            );
        end
      end
      check(bad_req == 0, $sformatf(
            "cycle %0d: %0d core budgets off by more than 1%% of L = %0.0f, first %s", t, bad_req, lim, first_bad));
      check(bad_spec == 0, $sformatf(
            "cycle %0d: %0d core budgets outside %0.1f LSB of exact water-filling, first %s",
            t,
            bad_spec,
            tol_spec + 34.0,
            first_bad
            ));
    end
    foreach (part_sum[q])
    check(part_sum[q] <= real'(p.part_budget[q]), $sformatf(
          "cycle %0d: core budgets of partition %0d sum to %0.0f, above its budget %0d",
          t,
          q,
          part_sum[q],
          p.part_budget[q]
          ));
    // Domain sums within the bound of their case, which follows the guaranteed sum when it passes the cap
    foreach (dom_sum[d]) begin
      real slack = (ref_alloc.dom_guar_sum[d] > real'(run_in.dom_cap[d]) - 64.0) ? 64.0 : 0.0;
      check(dom_sum[d] <= ref_alloc.dom_bound[d] + slack, $sformatf(
            "cycle %0d: core budgets of domain %0d sum to %0.0f, above its bound %0.0f (cap %0d, sustained %0d)",
            t,
            d,
            dom_sum[d],
            ref_alloc.dom_bound[d],
            run_in.dom_cap[d],
            run_in.dom_sust_pwr[d]
            ));
    end

    // Status
    check(p.map_error == ref_alloc.map_error, $sformatf(
          "cycle %0d: map_error %0d, expected %0d", t, p.map_error, ref_alloc.map_error));
    begin
      real claims = 0.0;
      foreach (ref_alloc.floor_claim[q]) claims += ref_alloc.floor_claim[q];
      if (claims > lim + 2.0 || claims < lim - 2.0)
        check(p.socket_oversub == ref_alloc.socket_oversub, $sformatf(
              "cycle %0d: socket_oversub %0d, expected %0d", t, p.socket_oversub, ref_alloc.socket_oversub));
    end
    foreach (ref_alloc.dom_oversub[d]) begin
      real q = ref_alloc.dom_guar_sum[d];
      if (q > ref_alloc.dom_guar_bound[d] + 64.0 || q < ref_alloc.dom_guar_bound[d] - 64.0)
        check(p.dom_oversub[d] == ref_alloc.dom_oversub[d], $sformatf(
              "cycle %0d: dom_oversub[%0d] %0d, expected %0d", t, d, p.dom_oversub[d], ref_alloc.dom_oversub[d]));
    end
    if (errors > 0 && !dumped) begin
      dumped = 1'b1;
      $display("first failing allocation:\n%s%s", run_in.sprint(), ref_alloc.sprint());
    end
    allocs_checked++;
    on_alloc(t);
  endfunction

  // Ratios published: compare with the fixed-point PI reference
  function void publish(longint unsigned t);
    longint cb[MaxCores];
    longint pa[MaxParts];
    bit hold[MaxParts];
    int unsigned map[MaxCores];
    if (!expect_publish) begin
      error($sformatf("cycle %0d: ratio_valid without an update", t));
      return;
    end
    expect_publish = 1'b0;
    check(t == expect_publish_cycle, $sformatf("cycle %0d: ratio_valid, expected in cycle %0d", t, expect_publish_cycle
          ));
    if (!expect_ceiling && t - last_done_cycle > worst_publish_cycles) worst_publish_cycles = t - last_done_cycle;
    if (expect_ceiling) ref_pi.publish_ceiling(ceil_ratio);
    else begin
      foreach (cb[c]) cb[c] = p.pi_core_budget[c];
      foreach (pa[q]) pa[q] = p.pi_part_avg[q];
      foreach (map[c]) map[c] = act.core_map[c];
      // Partition averages follow the map that became active at the boundary
      for (int q = 0; q < int'(MaxParts); q++) begin
        longint s = 0;
        foreach (map[c]) if (map[c] == q) s += core_avg_est[c];
        check(s == pa[q], $sformatf(
              "cycle %0d: partition %0d average %0d, core averages with the new map sum to %0d", t, q, pa[q], s));
      end
      ref_pi.holds(map, snap_held, snap_peak, snap_guard, hold);
      ref_pi.update(cb, pa, map, hold, act.parts_in_use, act_kp, act_ki, act_shift, floor_ratio, ceil_ratio);
    end
    if (check_pi) begin
      for (int q = 0; q < int'(MaxParts); q++)
      check(int'(p.part_ratio[q]) == ref_pi.part_ratio[q], $sformatf(
            "cycle %0d: partition %0d ratio %0d, expected %0d (error %0d, integrator %0d, hold %0d)",
            t,
            q,
            p.part_ratio[q],
            ref_pi.part_ratio[q],
            ref_pi.error[q],
            ref_pi.integ[q],
            ref_pi.held[q]
            ));
      for (int d = 0; d < int'(MaxDomains); d++)
      check(int'(p.dom_ratio[d]) == ref_pi.dom_ratio[d], $sformatf(
            "cycle %0d: domain %0d ratio %0d, expected %0d", t, d, p.dom_ratio[d], ref_pi.dom_ratio[d]));
    end
    publishes_checked++;
    if (publishes_checked % 5 == 1) begin
      string line = "";
      for (int q = 0; q < int'(MaxParts); q++) line = {line, $sformatf(" %0d", p.part_ratio[q])};
      progress($sformatf("publish %0d at cycle %0d, partition ratios%s", publishes_checked, t, line));
    end
    on_publish(t);
  endfunction

  // Summary of the figures
  function void pwr_summary();
    progress($sformatf(
             "%0d allocations checked, worst partition error %0.4f%% of L, worst core error %0.4f%% of L",
             allocs_checked,
             100.0 * worst_part_err,
             100.0 * worst_core_err
             ));
    progress($sformatf(
             "worst allocation %0d cycles from the strobe, worst PI publish %0d cycles after done, %0d publishes checked",
             worst_alloc_cycles,
             worst_publish_cycles,
             publishes_checked
             ));
  endfunction
endclass

`endif
