// Reset of one die alone in mid-traffic, with a sideband message and an AXI
// access in the first cycle after the reset

class d2d_reset_base extends d2d_test_base;
  int unsigned target;   // the die that is reset
  longint peer_reserve = 80 * 1024;
  longint uncapped = 60 * 1024;

  // A rise of R reaches the primary's budgets within the link latency and
  // 3,072 cycles (2,048 of waiting and one cut)
  localparam longint unsigned RaiseBound = 3_072;
  bit              raise_done = 1'b0;
  longint unsigned raise_cycle = 0;
  longint unsigned raise_fit = 0;

  function new(kpc_tb2_env env, string name, int unsigned target);
    super.new(env, name);
    this.target = target;
    guarantee[0] = '{w(12.0), w(8.0)};
    guarantee[1] = '{w(10.0), w(10.0)};
    demand[0] = '{w(40.0), w(20.0)};
    demand[1] = '{w(30.0), w(35.0)};
  endfunction

  // Read ID with its AR valid in the first cycle after the reset
  task automatic first_cycle_read(output longint unsigned ar_cycle, output axi_access_t acc);
    logic [31:0] data;
    axi_status_e st;
    kpc_die_env d = env.dies[target];
    int unsigned saved = d.axi.valid_delay_max;
    while (d.released_cycles != d.rst_sync_stages) @(d.sampled);
    d.axi.valid_delay_max = 0;
    ar_cycle = env.cycle + 1;
    d.axi.read(RegId, data, st);
    acc = d.axi.last_read;
    d.axi.valid_delay_max = saved;
  endtask

  // Wait for the next link-down, then measure how long the primary's published
  // budgets stay above S - R after R's rise
  task automatic watch_raise(string what);
    int unsigned falls = env.link.falls;
    longint r_new, need, budgets;
    longint unsigned last;
    raise_done = 1'b0;
    raise_fit = 0;
    while (env.link.falls == falls) @(env.sampled);
    @(env.sampled);
    raise_cycle = env.xchg.r_rise_cycle;
    r_new = env.xchg.r_model;
    budgets = kpc_budget_monitor::budget_sum(env.dies[0].probe);
    need = (env.monitor.socket > r_new) ? env.monitor.socket - r_new : 0;
    progress($sformatf("%s: link down, R rose from %0.3f to %0.3f W in cycle %0d (%s), primary budgets %0.3f W against S - R %0.3f W",
                       what, watts(env.xchg.r_rise_from), watts(r_new), raise_cycle, env.xchg.r_rise_cause,
                       watts(budgets), watts(need)));
    check(env.xchg.r_rise_cause == "link-down" && r_new >= peer_reserve && raise_cycle + 2 >= env.link.last_fall,
          $sformatf("%s: R %0.3f W after the link-down in cycle %0d, expected a rise to at least the peer reserve %0.3f W",
                    what, watts(r_new), env.link.last_fall, watts(peer_reserve)));
    check(budgets > need, $sformatf("%s: the primary's budgets already fit S - R, the case needs them above it", what));
    last = raise_cycle + 2 * period_cycles;
    while (env.cycle < last) begin
      longint s_minus_r = (env.monitor.socket > env.xchg.r_model) ? env.monitor.socket - env.xchg.r_model : 0;
      if (!env.dies[0].in_reset() && kpc_budget_monitor::budget_sum(env.dies[0].probe) <= s_minus_r) begin
        raise_fit = env.cycle;
        break;
      end
      @(env.sampled);
    end
    check(raise_fit != 0 && raise_fit <= raise_cycle + env.link.latency + RaiseBound,
          $sformatf("%s: primary budgets within S - R only from cycle %0d, R rose in cycle %0d, bound %0d cycles (latency %0d + %0d)",
                    what, raise_fit, raise_cycle, env.link.latency + RaiseBound, env.link.latency, RaiseBound));
    $display("FIGURE %s: primary budgets within S - R %0d cycles after R rose to %0.3f W (bound %0d, latency %0d + %0d)",
             what, (raise_fit == 0) ? -1 : longint'(raise_fit - raise_cycle), watts(r_new),
             env.link.latency + RaiseBound, env.link.latency, RaiseBound);
    raise_done = 1'b1;
  endtask

  // Program a die as it was before its reset, with capping off
  task automatic reprogram(int unsigned die);
    setup_parts(die, demand[die], guarantee[die]);
    wr(die, RegSocketLimit, 32'(socket));
    wr(die, RegD2dRole, (die == 0) ? D2dRolePrimary : D2dRoleSecondary);
    if (die == 0) wr(die, RegD2dPeerReserve, 32'(peer_reserve));
    else wr(die, RegD2dUncappedDraw, 32'(uncapped));
  endtask

  virtual task run();
    longint unsigned ar_cycle, up_cycle, cap_cycle, reached, first_report, at, report_bound;
    axi_access_t acc;
    d2d_msg_t inject;
    logic [31:0] data;
    d2d_status_view_t v;
    d2d_status_view_t other;
    logic [31:0] grant_kept;
    int unsigned sent_before;
    int unsigned mode;
    kpc_die_env d = env.dies[target];

    env.link.drop_pct = 5;
    env.link.latency = 24;
    env.link.up_delay = 6000;
    exchange_up(.uncapped_draw(uncapped));
    wr(0, RegD2dPeerReserve, 32'(peer_reserve));
    wait_boundaries(0, 3);
    progress($sformatf("steady: %s", reference_image()));
    demand[1 - target] = '{w(45.0), w(25.0)};
    set_demands(1 - target, demand[1 - target]);
    rd_check(1 - target, RegIrqStatus, 0, "link-lost status before the reset", 32'd1 << IrqLinkLost);

    // Take the point of the reset from the seed, so that three seeds cover
    // all three: among the messages that the demand change brings, just after
    // a later periodic report, or anywhere in a period. After a message,
    // reset before it is delivered.
    if (!$value$plusargs("SEED=%d", mode)) mode = 1;
    mode = (mode + 2) % 3;
    if (mode == 0) env.wait_cycles($urandom_range(0, 4_000));
    else env.wait_cycles($urandom_range(2_000, 40_000));
    if (mode != 2) begin
      repeat ($urandom_range(1, 3)) begin
        sent_before = env.link.sent_count[0] + env.link.sent_count[1];
        while (env.link.sent_count[0] + env.link.sent_count[1] == sent_before) @(env.sampled);
      end
      env.wait_cycles($urandom_range(0, env.link.latency / 2));
    end
    inject = '0;
    if (target == 1) begin
      inject.kind = MsgGrant;
      inject.tag = 2'd3;
      inject.value = pwr_t'(w(77.0));
    end else begin
      inject.kind = MsgReport;
      inject.tag = 2'd3;
      inject.value = pwr_t'(w(66.0));
      inject.guar = pwr_t'(w(11.0));
      inject.demand = pwr_t'(w(22.0));
    end
    env.link.inject_msg[target] = inject;
    env.link.inject_armed[target] = 1'b1;
    if (target == 1)
      fork
        watch_raise("secondary reset");
      join_none
    progress($sformatf("reset die %0d alone with %0d messages in flight (point %0d)", target,
                       env.link.flight[0].size() + env.link.flight[1].size(), mode));
    fork
      d.reset_dut(6, 1'b1);
      first_cycle_read(ar_cycle, acc);
    join
    check(env.link.inject_cycle[target] == d.release_cycle,
          $sformatf("message forced in cycle %0d, the first cycle after the reset is %0d", env.link.inject_cycle[target],
                    d.release_cycle));
    check(ar_cycle == d.release_cycle, $sformatf("AR valid from cycle %0d, the first cycle after the reset is %0d",
                                                 ar_cycle, d.release_cycle));
    check(acc.status == AxiOkay && acc.data == KpcIdValue,
          $sformatf("ID read from the first cycle after the reset: %s data 0x%08h", d.axi.status_name(acc.status), acc.data));
    check(acc.hs_cycle > d.release_cycle, $sformatf("AR handshake in cycle %0d, the first cycle after the reset is %0d",
                                                    acc.hs_cycle, d.release_cycle));
    progress($sformatf("reset ended, first cycle %0d, AR handshake in cycle %0d", d.release_cycle, acc.hs_cycle));

    // Check that nothing of the forced message shows
    read_status(target, v);
    progress($sformatf("die %0d after its reset: %s", target, status_image(v)));
    check(v.grant == 0 && v.peer_guar == 0 && v.peer_demand == 0 && !v.peer_valid &&
          v.role == D2dRoleStandalone,
          "the message forced in the first cycle after the reset shows in the exchange state");
    for (int unsigned i = CntGrantSent; i <= CntReportRx; i++)
      rd_check(target, counter_addr(i), 0, $sformatf("counter %0d after the reset", i));
    rd_check(target, RegIrqStatus, 0, "exchange interrupt causes after the reset", 32'h7 << IrqLinkLost);
    rd_check(1 - target, RegIrqStatus, 32'd1 << IrqLinkLost, "link-lost status after the other die's reset",
             32'd1 << IrqLinkLost);

    // Check that the other die sees link-down and keeps its latest grant
    if (target == 1) begin
      read_status(0, other);
      progress($sformatf("primary with the secondary reset: %s", status_image(other)));
      check(other.reservation >= peer_reserve && !other.peer_valid && !other.outstanding && other.role == D2dRolePrimary,
            $sformatf("primary after the link fell: R %0.3f W, expected at least the peer reserve %0.3f W, peer valid %0b and outstanding %0b, expected 0",
                      watts(other.reservation), watts(peer_reserve), other.peer_valid, other.outstanding));
    end else begin
      read_status(1, other);
      rd(1, RegD2dGrant, grant_kept);
      progress($sformatf("secondary with the primary reset: %s", status_image(other)));
      check(other.role == D2dRoleSecondary && !other.link_up && longint'(grant_kept[23:0]) == env.xchg.latest_grant,
            $sformatf("secondary after the link fell: role %0d link up %0b grant %0.3f W, expected secondary, down and the latest grant delivered %0.3f W",
                      other.role, other.link_up, watts(grant_kept[23:0]), watts(env.xchg.latest_grant)));
    end
    check(!env.link.link_up, "the link came up before the reset die was programmed");

    progress("program the reset die again and turn its capping on after a boundary");
    reprogram(target);
    if (target == 0) begin
      rd(1, RegD2dGrant, data);
      check(!env.link.link_up && data == grant_kept,
            $sformatf("secondary's D2D_GRANT 0x%08h while the link is down, 0x%08h after the primary's reset", data,
                      grant_kept));
    end
    wait_boundary(target, at);
    wait_quiet(target);
    set_capping(target, 1'b1);
    cap_cycle = env.cycle;
    while (!env.link.link_up) @(env.sampled);
    up_cycle = env.link.last_rise;
    wait_reference(cap_cycle, 6 * period_cycles, period_cycles / 2, reached);
    first_report = env.xchg.first_report_after(cap_cycle);
    // A reset secondary reports at its capping enable, and a primary hears
    // from the secondary at the secondary's next publish
    report_bound = (target == 1) ? period_cycles : period_cycles + env.monitor.alloc_cycles;
    check(first_report != 0 && first_report <= cap_cycle + report_bound,
          $sformatf("first report after capping on in cycle %0d, capping on in cycle %0d, bound %0d cycles", first_report,
                    cap_cycle, report_bound));
    check(reached != 0 && reached <= cap_cycle + 4 * period_cycles,
          $sformatf("split not converged within 4 control periods of capping on the reset die (%s)", reference_image()));
    check_claims("after the reset");
    if (target == 1) begin
      while (!raise_done) @(env.sampled);
    end else begin
      // A link-down alone raises R to the peer reserve as well
      wait_boundary(0, at);
      env.wait_cycles($urandom_range(3_000, 30_000));
      progress("link down for 8,000 cycles");
      fork
        watch_raise("link-down");
      join_none
      env.link.down(8_000);
      while (!raise_done) @(env.sampled);
      wait_reference(env.link.last_fall, 5 * period_cycles, period_cycles / 4, reached);
      check(reached != 0, $sformatf("no convergence after the link-down (%s)", reference_image()));
    end
    wait_boundaries(0, 1);
    final_figures($sformatf("reset of die %0d", target));
    $display("FIGURE reset of die %0d: link up %0d cycles after the reset ended, first report %0d cycles after capping on the reset die (%0.3f periods, bound %0.3f), split converged %0.3f control periods after capping on (target at most 4)",
             target, up_cycle - d.release_cycle, first_report - cap_cycle,
             real'(first_report - cap_cycle) / real'(period_cycles), real'(report_bound) / real'(period_cycles),
             (reached == 0) ? -1.0 : real'(reached - cap_cycle) / real'(period_cycles));
  endtask
endclass

class d2d_reset_primary_test extends d2d_reset_base;
  function new(kpc_tb2_env env);
    super.new(env, "d2d_reset_primary_test", 0);
  endfunction
endclass

class d2d_reset_secondary_test extends d2d_reset_base;
  function new(kpc_tb2_env env);
    super.new(env, "d2d_reset_secondary_test", 1);
  endfunction
endclass
