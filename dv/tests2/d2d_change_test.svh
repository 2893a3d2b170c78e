// Falls of S with a cut in flight, and capping off and on again on the secondary

class d2d_fall_cut_test extends d2d_test_base;
  function new(kpc_tb2_env env);
    super.new(env, "d2d_fall_cut_test");
    demand[0] = '{w(20.0), w(20.0)};
    demand[1] = '{w(50.0), w(50.0)};
  endfunction

  // Drive the primary's platform power limit, which is S
  task automatic set_socket(real watts_value);
    env.dies[0].platform.set_limits(pwr_t'(w(watts_value)), '1);
  endtask

  virtual task run();
    longint unsigned reached, fall, cut_start = 0, cut_end = 0, second_cut = 0, settled, at, next;
    int unsigned cuts;
    real want;

    exchange_up();
    wait_reference(env.cycle, 6 * period_cycles, period_cycles / 4, reached);
    check(reached != 0, $sformatf("no convergence after bring-up (%s)", reference_image()));
    wait_boundary(0, at);
    env.wait_cycles(8_000);
    progress($sformatf("S falls to 80 W; %s", reference_image()));
    set_socket(80.0);

    // Wait for the secondary's cut and lower S again while it runs
    while (env.cycle < at + period_cycles) begin
      @(env.sampled);
      if (env.dies[1].probe.cut === 1'b1) begin
        cut_start = env.cycle;
        break;
      end
    end
    check(cut_start != 0, "the secondary ran no cut after the fall of S");
    if (cut_start != 0) begin
      env.wait_cycles(3);
      check(env.dies[1].probe.busy === 1'b1, $sformatf("the cut started in cycle %0d is not running", cut_start));
    end
    cuts = env.monitor.limits[1].cuts;
    progress("S falls to 60 W with the cut in flight");
    set_socket(60.0);
    fall = env.cycle;
    while (env.dies[1].probe.busy === 1'b1) @(env.sampled);
    cut_end = env.cycle;

    // Check that the grant meeting the running cut is cut after its publish
    next = next_strobe(1);
    while (env.cycle + 1 < next && env.monitor.limits[1].cuts == cuts) @(env.sampled);
    if (env.monitor.limits[1].cuts != cuts) second_cut = env.cycle;
    while (env.monitor.limits[1].running && env.cycle + 1 < next) @(env.sampled);
    want = kpc_split_ref::split(expected_inputs()).grant;
    check(second_cut != 0, $sformatf("no second cut between the first cut's publish in cycle %0d and the boundary in cycle %0d",
                                     cut_end, next));
    check(real'(env.monitor.limits[1].limit_published) <= want + tolerance * real'(env.monitor.socket),
          $sformatf("secondary limit %0.3f W before its next boundary, the split of the new S gives it %0.3f W",
                    watts(env.monitor.limits[1].limit_published), want / 1024.0));

    wait_within(fall + 4 * period_cycles, settled);
    check(settled != 0 && settled <= fall + 2 * period_cycles,
          $sformatf("sum not within the new S within 2 control periods of its fall (from cycle %0d, fall in cycle %0d)",
                    settled, fall));
    progress(reference_image());
    final_figures("fall of S during a cut");
    $display("FIGURE fall of S during a cut: cut from cycle %0d to %0d, second fall in cycle %0d, second cut %0d cycles after it, both sums within the new S from %0.3f control periods after it (target at most 2)",
             cut_start, cut_end, fall, (second_cut == 0) ? -1 : longint'(second_cut - fall),
             (settled == 0) ? -1.0 : real'(settled - fall) / real'(period_cycles));
  endtask
endclass

class d2d_cap_secondary_test extends d2d_test_base;
  longint uncapped = 60 * 1024;
  d2d_delivery_log deliveries;

  // Waits of the spec's bound after the report arrives: the allocator or room
  // before the boundary, and one allocation
  localparam longint unsigned WaitBound = 2_048;
  localparam longint unsigned AllocBound = 1_024;

  // Worst figures over the points
  real worst_periods = 0.0;
  real worst_against_bound = 0.0;

  function new(kpc_tb2_env env);
    super.new(env, "d2d_cap_secondary_test");
    deliveries = new();
    env.link.observers.push_back(deliveries);
    demand[0] = '{w(50.0), w(40.0)};
    demand[1] = '{w(40.0), w(40.0)};
  endfunction

  // Cycle in which the primary receives the first report sent at or after a cycle, 0 when none came
  task automatic wait_delivery(longint unsigned sent_from, longint unsigned last, output longint unsigned delivered,
                               output d2d_msg_t msg);
    int k = deliveries.first_sent(sent_from);
    while (k < 0 && env.cycle < last) begin
      @(env.sampled);
      k = deliveries.first_sent(sent_from);
    end
    delivered = (k < 0) ? 0 : deliveries.delivered_cycles[k];
    msg = (k < 0) ? '0 : deliveries.msgs[k];
  endtask

  // Window that the monitor opened for a capping disable at or after a cycle
  function kpc_safety_window cap_off_window(longint unsigned from);
    foreach (env.monitor.windows[i])
      if (env.monitor.windows[i].opened >= from && env.monitor.windows[i].periods == kpc_budget_monitor::CapOffPeriods)
        return env.monitor.windows[i];
    return null;
  endfunction

  // Move to a point of the primary's period: 0 after its publish, 1 during its
  // allocation, 2 mid-period, else that many cycles before its next strobe
  task automatic move_to(int unsigned point, longint unsigned ahead);
    longint unsigned at;
    case (point)
      0: begin
        wait_boundary(0, at);
        while (env.monitor.limits[0].running) @(env.sampled);
        env.wait_cycles(20);
      end
      1: begin
        wait_boundary(0, at);
        env.wait_cycles(40);
      end
      2: begin
        wait_boundary(0, at);
        env.wait_cycles(period_cycles / 2);
      end
      default: begin
        if (next_strobe(0) < env.cycle + ahead + 100) wait_boundary(0, at);
        while (next_strobe(0) > env.cycle + ahead) @(env.sampled);
      end
    endcase
  endtask

  // Disable the secondary's capping at one point and measure how long the sum stays above S
  task automatic disable_at(string what, int unsigned point, longint unsigned ahead, bit raise_demand);
    longint unsigned start, off, delivered, settled, reached, on, first, bound_cycles, above, strobe;
    bit running;
    kpc_safety_window win;
    d2d_status_view_t v;
    d2d_msg_t report;
    longint holding, bound;

    read_status(1, v);
    holding = v.holding;
    bound = (holding > uncapped) ? holding : uncapped;
    check(bound > socket - env.monitor.limits[0].limit_published,
          $sformatf("%s: the primary's limit %0.3f W already leaves the bound %0.3f W, the case needs an excess",
                    what, watts(env.monitor.limits[0].limit_published), watts(bound)));

    move_to(point, ahead);
    start = env.cycle;
    running = env.monitor.limits[0].running;
    set_capping(1, 1'b0);
    win = cap_off_window(start);
    check(win != null, $sformatf("%s: the monitor opened no window for the capping disable", what));
    if (win == null) return;
    off = win.opened;
    strobe = env.monitor.timebase[0].last_strobe;
    progress($sformatf("%s: capping off in cycle %0d, %0d cycles after the primary's strobe and %0d before the next, primary allocation %s",
                       what, off, off - strobe, strobe + period_cycles - off, running ? "running" : "idle"));
    if (point == 1) check(running, $sformatf("%s: the primary's allocation had published before the disable", what));

    // Check the report that the disable sends
    wait_delivery(off, off + period_cycles, delivered, report);
    check(delivered != 0, $sformatf("%s: no report after capping off on the secondary", what));
    if (delivered == 0) return;
    check(report.value >= bound,
          $sformatf("%s: report after capping off holds %0.3f W, below the larger of the holding %0.3f W and the uncapped draw %0.3f W",
                    what, watts(report.value), watts(holding), watts(uncapped)));

    // Wait until the sum has stayed within S for an allocation bound, or the window has passed
    bound_cycles = (delivered - off) + WaitBound + AllocBound;
    settled = 0;
    while (env.cycle < off + period_cycles + period_cycles / 8) begin
      @(env.sampled);
      if (env.monitor.last_applies && (env.monitor.last_limit_sum > env.monitor.socket ||
                                       env.monitor.last_budget_sum > env.monitor.socket)) settled = 0;
      else if (settled == 0) settled = env.cycle;
      if (settled != 0 && env.cycle >= settled + 2 * WaitBound && env.cycle > off + bound_cycles) break;
    end
    above = win.above_for();
    check(win.above && settled != 0, $sformatf("%s: the sum never went above S, or never came back within it", what));
    check(above <= period_cycles,
          $sformatf("%s: sum above S for %0d cycles after capping off in cycle %0d, target within one control period of %0d cycles",
                    what, above, off, period_cycles));
    check(above <= bound_cycles,
          $sformatf("%s: sum above S for %0d cycles after capping off in cycle %0d, the specification's bound is %0d (report latency %0d + %0d + %0d)",
                    what, above, off, bound_cycles, delivered - off, WaitBound, AllocBound));
    check(env.monitor.limits[0].limit_published <= socket - bound,
          $sformatf("%s: primary limit %0.3f W, above S minus the reported bound %0.3f W", what,
                    watts(env.monitor.limits[0].limit_published), watts(socket - bound)));
    read_status(0, v);
    check(v.reservation >= bound, $sformatf("%s: R %0.3f W below the bound %0.3f W", what, watts(v.reservation), watts(bound)));
    if (real'(above) / real'(period_cycles) > worst_periods) worst_periods = real'(above) / real'(period_cycles);
    if (real'(above) / real'(bound_cycles) > worst_against_bound) worst_against_bound = real'(above) / real'(bound_cycles);
    $display("FIGURE capping off %s: sum above S for %0d cycles, %0.4f control periods (target at most 1), against the specification's bound of %0d cycles (report latency %0d + %0d + %0d), %0.3f of it",
             what, above, real'(above) / real'(period_cycles), bound_cycles, delivered - off, WaitBound, AllocBound,
             real'(above) / real'(bound_cycles));

    // Raise the primary's demand once while the secondary is uncapped
    if (raise_demand) begin
      progress("the primary's demand rises while the secondary is uncapped");
      demand[0] = '{w(80.0), w(60.0)};
      set_demands(0, demand[0]);
      wait_boundaries(0, 2);
      while (env.monitor.limits[0].running) @(env.sampled);
      check(env.monitor.limits[0].limit_published <= socket - bound,
            $sformatf("primary limit %0.3f W with the secondary uncapped, above S minus the bound %0.3f W",
                      watts(env.monitor.limits[0].limit_published), watts(socket - bound)));
      read_status(1, v);
      check(v.holding >= bound, $sformatf("secondary holding %0.3f W while uncapped, below the bound %0.3f W",
                                          watts(v.holding), watts(bound)));
    end

    // Turn capping on again and wait for the split
    wait_quiet(1, 3000);
    set_capping(1, 1'b1);
    on = env.dies[1].axi.last_write.hs_cycle + 2;
    wait_reference(on, 5 * period_cycles, period_cycles / 8, reached);
    first = env.xchg.first_report_after(on);
    check(first != 0 && first <= on + period_cycles,
          $sformatf("%s: first report after capping on in cycle %0d, capping on in cycle %0d", what, first, on));
    check(reached != 0 && reached <= on + 4 * period_cycles,
          $sformatf("%s: split not converged within 4 control periods of capping on (%s)", what, reference_image()));
    progress($sformatf("%s: capping on again, first report %0d cycles after it, converged %0.3f control periods after it",
                       what, (first == 0) ? -1 : longint'(first - on),
                       (reached == 0) ? -1.0 : real'(reached - on) / real'(period_cycles)));
  endtask

  virtual task run();
    longint unsigned reached;

    exchange_up(.uncapped_draw(uncapped));
    wait_reference(env.cycle, 6 * period_cycles, period_cycles / 8, reached);
    check(reached != 0, $sformatf("no convergence after bring-up (%s)", reference_image()));
    progress(reference_image());

    disable_at("just after the primary's publish", 0, 0, 1'b1);
    disable_at("during the primary's allocation", 1, 0, 1'b0);
    disable_at("mid-period", 2, 0, 1'b0);
    disable_at("1,000 cycles before a primary boundary", 3, 1_000, 1'b0);
    disable_at("just before a primary boundary", 3, 30, 1'b0);
    check_claims("after capping on again");
    final_figures("secondary capping off and on");
    $display("FIGURE secondary capping off and on: worst %0.4f control periods above S after capping off over 5 points (target at most 1), worst %0.3f of the specification's bound",
             worst_periods, worst_against_bound);
  endtask
endclass
