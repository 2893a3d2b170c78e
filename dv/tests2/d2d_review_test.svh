// Design review findings of the exchange, each against the rule that failed

class d2d_review_base extends d2d_test_base;
  d2d_delivery_log deliveries;

  function new(kpc_tb2_env env, string name);
    super.new(env, name);
    deliveries = new();
    env.link.observers.push_back(deliveries);
  endfunction

  // Wait until a die's next strobe is at most a number of cycles away
  task automatic wait_before_strobe(int unsigned die, longint unsigned cycles);
    while (next_strobe(die) > env.cycle + cycles) @(env.sampled);
  endtask

  // Wait until the primary's running allocation, if any, has published
  task automatic wait_primary_publish(output longint unsigned at);
    while (env.monitor.limits[0].running) @(env.sampled);
    at = env.cycle;
  endtask
endclass

// A fall of S one cycle after a primary boundary with R at 70 W and guaranteed claims of 25 W
class d2d_dr19_test extends d2d_review_base;
  function new(kpc_tb2_env env);
    super.new(env, "d2d_dr19_test");
    guarantee[0] = '{w(15.0), w(10.0)};
    guarantee[1] = '{w(15.0), w(10.0)};
    demand[0] = '{w(20.0), w(10.0)};
    demand[1] = '{w(60.0), w(50.0)};
  endfunction

  virtual task run();
    longint unsigned reached, boundary, fall, grant_cycle, publish, next_boundary;
    d2d_status_view_t v;
    longint limit_after, secondary_before;
    real want;
    bit parts_ok = 1'b1;

    exchange_up();
    wait_reference(env.cycle, 6 * period_cycles, period_cycles / 4, reached);
    check(reached != 0, $sformatf("no convergence after bring-up (%s)", reference_image()));
    read_status(0, v);
    progress($sformatf("before the fall: %s", status_image(v)));
    check(v.reservation >= w(69.0) && v.reservation <= w(71.0), $sformatf("R %0.3f W, the case needs 70 W", watts(v.reservation)));
    check(expected_guar(0) == w(25.0) && expected_guar(1) == w(25.0), "the case needs guaranteed claims of 25 W");

    // Lower S in the cycle after a primary boundary
    wait_boundary(0, boundary);
    env.dies[0].platform.set_limits(pwr_t'(w(60.0)), '1);
    @(env.sampled);
    fall = env.monitor.socket_fall_cycle;
    check(fall == boundary + 1, $sformatf("S fell in cycle %0d, the case needs the cycle after the boundary in cycle %0d",
                                          fall, boundary));
    progress($sformatf("S falls from 100 to 60 W in cycle %0d, the primary's boundary was cycle %0d", fall, boundary));

    // Check that the lower grant leaves before the running allocation publishes
    wait_primary_publish(publish);
    grant_cycle = env.xchg.first_grant_after(fall);
    check(grant_cycle != 0 && grant_cycle < publish,
          $sformatf("the lower grant went out in cycle %0d, not before the primary's publish in cycle %0d", grant_cycle,
                    publish));

    // Check that the secondary has cut before the primary's next boundary
    wait_boundary(0, next_boundary);
    secondary_before = env.monitor.limits[1].limit_published;
    want = kpc_split_ref::split(expected_inputs()).grant;
    check(real'(secondary_before) <= want + tolerance * real'(env.monitor.socket),
          $sformatf("secondary limit %0.3f W at the primary's next boundary, the split of the new S gives it %0.3f W",
                    watts(secondary_before), want / 1024.0));

    // Check the primary's first allocation after the fall
    while (env.monitor.limits[0].running) @(env.sampled);
    limit_after = env.monitor.limits[0].limit_published;
    check(limit_after >= expected_guar(0),
          $sformatf("primary limit %0.3f W at its first boundary after the fall, below its guaranteed claim %0.3f W",
                    watts(limit_after), watts(expected_guar(0))));
    for (int unsigned p = 0; p < DieParts; p++) begin
      longint floor_claim = (demand[0][p] < guarantee[0][p]) ? demand[0][p] : guarantee[0][p];
      if (env.dies[0].probe.part_budget[p] < floor_claim) parts_ok = 1'b0;
    end
    check(parts_ok, "a primary partition is below its guarantee at the first boundary after the fall");
    wait_reference(fall, 3 * period_cycles, period_cycles / 4, reached);
    check(reached != 0 && reached <= fall + 2 * period_cycles,
          $sformatf("limits not at the split of the new S within 2 control periods (%s)", reference_image()));
    final_figures("DR-19");
    $display("FIGURE DR-19: lower grant %0d cycles after the fall of S (primary publish %0d cycles after it), secondary limit %0.3f W at the primary's next boundary, primary limit %0.3f W there (guaranteed claim %0.3f W), at the new split %0.3f control periods after the fall (target at most 2)",
             (grant_cycle == 0) ? -1 : longint'(grant_cycle - fall), publish - fall, watts(secondary_before),
             watts(limit_after), watts(expected_guar(0)), (reached == 0) ? -1.0 : real'(reached - fall) / real'(period_cycles));
  endtask
endclass

// An uncapped or just-reset secondary reports its uncapped draw, never a lower holding
class d2d_dr20_test extends d2d_review_base;
  longint uncapped = 60 * 1024;
  longint peer_reserve = 70 * 1024;

  function new(kpc_tb2_env env);
    super.new(env, "d2d_dr20_test");
    demand[0] = '{w(30.0), w(30.0)};
    demand[1] = '{w(30.0), w(30.0)};
  endfunction

  // Highest primary limit from the first primary publish after the
  // secondary's first report since its reset until it caps again
  task automatic watch_primary(output longint worst, output longint unsigned cycles, output longint unsigned reset_at,
                               output longint unsigned capped_at);
    bit reported = 1'b0, watching = 1'b0;
    worst = 0;
    cycles = 0;
    while (!env.dies[1].in_reset()) @(env.sampled);
    reset_at = env.cycle;
    while (!env.monitor.limits[1].capped || env.dies[1].in_reset()) begin
      @(env.sampled);
      if (!reported && env.xchg.first_report_after(reset_at) != 0) reported = 1'b1;
      else if (reported && env.dies[0].probe.done === 1'b1) watching = 1'b1;
      if (!watching) continue;
      cycles++;
      if (env.monitor.limits[0].limit_published > worst) worst = env.monitor.limits[0].limit_published;
    end
    capped_at = env.cycle;
  endtask

  virtual task run();
    longint unsigned reached, at, cycles, capped_at, reset_at;
    longint worst_uncapped, worst_reset;
    int unsigned low_reports = 0;
    d2d_status_view_t v;

    exchange_up(.uncapped_draw(uncapped));
    wr(0, RegD2dPeerReserve, 32'(peer_reserve));
    wait_reference(env.cycle, 6 * period_cycles, period_cycles / 4, reached);
    check(reached != 0, $sformatf("no convergence after bring-up (%s)", reference_image()));
    progress($sformatf("50/50 split: %s", reference_image()));

    // Turn capping off a few thousand cycles before a primary boundary, then ask the secondary for less
    progress("capping off on the secondary, then die weights 4 to 1 ask it for less");
    wait_before_strobe(0, 4_000);
    set_capping(1, 1'b0);
    wait_boundaries(0, 1);
    wr_shadow(0, RegD2dWeights, (1 << D2dWeightSecondary) | (4 << D2dWeightPrimary));
    wr_shadow(1, RegD2dWeights, (1 << D2dWeightSecondary) | (4 << D2dWeightPrimary));
    wait_boundaries(0, 3);
    while (env.monitor.limits[0].running) @(env.sampled);
    worst_uncapped = env.monitor.limits[0].limit_published;
    read_status(1, v);
    progress($sformatf("secondary with capping off: %s; %s", status_image(v), reference_image()));
    check(v.grant < uncapped && kpc_split_ref::split(expected_inputs()).grant < real'(uncapped),
          $sformatf("the case needs a grant below the uncapped draw at the secondary, it has %0.3f W", watts(v.grant)));
    check(v.holding >= uncapped, $sformatf("secondary holding %0.3f W with capping off, below the uncapped draw %0.3f W",
                                           watts(v.holding), watts(uncapped)));
    check(worst_uncapped <= socket - uncapped,
          $sformatf("primary limit %0.3f W with the secondary uncapped, above S minus its uncapped draw %0.3f W",
                    watts(worst_uncapped), watts(socket - uncapped)));

    progress("capping on again, then the secondary is reset alone");
    wait_quiet(1, 3000);
    set_capping(1, 1'b1);
    wait_boundaries(0, 2);
    fork
      env.dies[1].reset_dut(5, 1'b1);
      watch_primary(worst_reset, cycles, reset_at, capped_at);
      begin
        while (!env.dies[1].in_reset()) @(env.sampled);
        env.dies[1].wait_release();
        wr(1, RegD2dUncappedDraw, 32'(uncapped));
        setup_parts(1, demand[1], guarantee[1]);
        wr(1, RegSocketLimit, 32'(socket));
        wr(1, RegD2dRole, D2dRoleSecondary);
        wait_boundary(1, at);
        wait_quiet(1);
        set_capping(1, 1'b1);
      end
    join
    foreach (env.xchg.report_cycles[i])
      if (env.xchg.report_cycles[i] >= reset_at && env.xchg.report_cycles[i] < capped_at &&
          env.xchg.report_msgs[i].value < uncapped)
        low_reports++;
    check(low_reports == 0, $sformatf("%0d reports below the uncapped draw before the secondary's first capped allocation",
                                      low_reports));
    check(cycles > 0, "no primary publish between the secondary's first report and its first capped allocation");
    check(worst_reset <= socket - uncapped,
          $sformatf("primary limit up to %0.3f W before the secondary's first capped allocation, above S minus its uncapped draw %0.3f W",
                    watts(worst_reset), watts(socket - uncapped)));
    wait_reference(env.cycle, 5 * period_cycles, period_cycles / 4, reached);
    check(reached != 0, $sformatf("no convergence after the secondary's reset (%s)", reference_image()));
    final_figures("DR-20");
    $display("FIGURE DR-20: primary limit %0.3f W with the secondary uncapped and granted %0.3f W, at most %0.3f W over the %0d cycles before the reset secondary's first capped allocation, against S minus the uncapped draw %0.3f W; %0d reports below the uncapped draw in that time (target 0)",
             watts(worst_uncapped), watts(v.grant), watts(worst_reset), cycles, watts(socket - uncapped), low_reports);
  endtask
endclass

// After a primary reset no grant is computed from claims that no report gave
class d2d_dr21_test extends d2d_review_base;
  longint peer_reserve = 60 * 1024;
  bit dropping = 1'b0;
  int unsigned dropped = 0;

  function new(kpc_tb2_env env);
    super.new(env, "d2d_dr21_test");
    guarantee[0] = '{w(15.0), w(15.0)};
    guarantee[1] = '{w(15.0), w(15.0)};
    demand[0] = '{w(60.0), w(60.0)};
    demand[1] = '{w(40.0), w(40.0)};
  endfunction

  // Lowest limit of the secondary until a cycle, and drop its messages while asked
  task automatic watch_secondary(longint unsigned last, output longint lowest);
    lowest = 'hFF_FFFF;
    while (env.cycle < last) begin
      @(env.sampled);
      if (dropping) begin
        dropped += env.link.flight[1].size();
        env.link.flight[1].delete();
      end
      if (env.monitor.limits[1].capped && env.monitor.limits[1].limit_published < lowest)
        lowest = env.monitor.limits[1].limit_published;
    end
  endtask

  virtual task run();
    longint unsigned reached, at, reset_at, active = 0, publish = 0, first_grant, first_rx = 0;
    longint lowest;
    int k;
    d2d_tag_t rx_tag = '0;

    exchange_up();
    wr(0, RegD2dPeerReserve, 32'(peer_reserve));
    wait_reference(env.cycle, 6 * period_cycles, period_cycles / 4, reached);
    check(reached != 0, $sformatf("no convergence after bring-up (%s)", reference_image()));
    progress($sformatf("before the primary's reset: %s", reference_image()));

    // Hold the secondary's reports back until the primary's first publish, so
    // that the primary's own claims come before any of the secondary's
    reset_at = env.cycle;
    dropping = 1'b1;
    fork
      watch_secondary(reset_at + 8 * period_cycles, lowest);
      begin
        env.dies[0].reset_dut(5, 1'b1);
        env.dies[0].wait_release();
        progress("primary out of reset, program it again");
        setup_parts(0, demand[0], guarantee[0]);
        wr(0, RegSocketLimit, 32'(socket));
        wr(0, RegD2dRole, D2dRolePrimary);
        wr(0, RegD2dPeerReserve, 32'(peer_reserve));
        wait_boundary(0, active);
        wait_quiet(0);
        set_capping(0, 1'b1);
        while (env.dies[0].probe.done !== 1'b1) @(env.sampled);
        publish = env.cycle;
        env.wait_cycles(400);
        dropping = 1'b0;
        progress($sformatf("primary published in cycle %0d with no report, %0d messages of the secondary dropped", publish,
                           dropped));
        wait_boundaries(0, 2);
        progress("the primary asks for less, so that the split raises the secondary");
        demand[0] = '{w(20.0), w(20.0)};
        set_demands(0, demand[0]);
      end
    join

    // Find the first report the primary took after its role became active
    k = deliveries.first_delivered(active + 1);
    if (k >= 0) begin
      first_rx = deliveries.delivered_cycles[k];
      rx_tag = deliveries.msgs[k].tag;
    end
    first_grant = env.xchg.first_grant_after(reset_at);
    check(first_rx != 0 && first_rx > publish, $sformatf("first report taken in cycle %0d, the case needs it after the primary's publish in cycle %0d",
                                                         first_rx, publish));
    check(first_grant != 0, "no grant after the primary's reset");
    check(first_grant == 0 || first_grant > first_rx,
          $sformatf("grant in cycle %0d after the primary's reset, before its first report arrived in cycle %0d", first_grant,
                    first_rx));
    if (first_grant != 0 && first_rx != 0)
      check(env.xchg.grant_tag_at(first_grant) == d2d_tag_t'(rx_tag + 1),
            $sformatf("first grant after the primary's reset has tag %0d, the first report taken has tag %0d",
                      env.xchg.grant_tag_at(first_grant), rx_tag));
    check(lowest >= expected_guar(1),
          $sformatf("the secondary's limit fell to %0.3f W after the primary's reset, below its guaranteed claim %0.3f W",
                    watts(lowest), watts(expected_guar(1))));
    final_figures("DR-21");
    $display("FIGURE DR-21: lowest secondary limit %0.3f W after the primary's reset against its guaranteed claim %0.3f W, first report taken %0d cycles and first grant %0d cycles after the reset",
             watts(lowest), watts(expected_guar(1)), (first_rx == 0) ? -1 : longint'(first_rx - reset_at),
             (first_grant == 0) ? -1 : longint'(first_grant - reset_at));
  endtask
endclass

// A secondary made secondary again reports at its role activation and at its capping enable
class d2d_dr22_test extends d2d_review_base;
  function new(kpc_tb2_env env);
    super.new(env, "d2d_dr22_test");
  endfunction

  virtual task run();
    longint unsigned reached, active, on, role_report, cap_report, publish;
    int unsigned publishes, grants;

    // An uncapped draw equal to the holding, so that capping off moves no grant
    exchange_up(.uncapped_draw(w(50.0)));
    wait_reference(env.cycle, 6 * period_cycles, period_cycles / 4, reached);
    check(reached != 0, $sformatf("no convergence after bring-up (%s)", reference_image()));
    grants = env.xchg.grants;

    progress("the secondary goes standalone");
    wait_quiet(1, 3000);
    set_capping(1, 1'b0);
    wr(1, RegD2dRole, D2dRoleStandalone);
    wait_boundaries(1, 2);

    progress("the secondary is made secondary again with capping off");
    wait_quiet(1);
    wr(1, RegD2dRole, D2dRoleSecondary);
    wait_boundary(1, active);

    // Turn capping on just after the boundary, so that the first capped
    // allocation publishes more than a control period later
    env.wait_cycles(60);
    set_capping(1, 1'b1);
    on = env.dies[1].axi.last_write.hs_cycle + 2;
    check(env.xchg.grants == grants, "a grant went to the secondary, the case needs it to report on its own events");
    publishes = env.monitor.limits[1].publishes;
    while (env.monitor.limits[1].publishes == publishes) @(env.sampled);
    publish = env.cycle;
    role_report = env.xchg.first_report_after(active);
    cap_report = env.xchg.first_report_after(on);
    check(role_report != 0 && role_report <= active + period_cycles,
          $sformatf("first report after the role became active in cycle %0d is in cycle %0d", active, role_report));
    check(cap_report != 0 && cap_report < publish && cap_report <= on + period_cycles,
          $sformatf("first report after capping on in cycle %0d, capping on in cycle %0d, first capped publish in cycle %0d",
                    cap_report, on, publish));
    wait_reference(on, 5 * period_cycles, period_cycles / 4, reached);
    check(reached != 0 && reached <= on + 4 * period_cycles,
          $sformatf("split not converged within 4 control periods of capping on (%s)", reference_image()));
    final_figures("DR-22");
    $display("FIGURE DR-22: report %0d cycles after the role became active, first report %0d cycles after capping on (%0.4f control periods, target at most 1), first capped publish %0.3f control periods after capping on",
             (role_report == 0) ? -1 : longint'(role_report - active), (cap_report == 0) ? -1 : longint'(cap_report - on),
             (cap_report == 0) ? -1.0 : real'(cap_report - on) / real'(period_cycles),
             real'(publish - on) / real'(period_cycles));
  endtask
endclass
