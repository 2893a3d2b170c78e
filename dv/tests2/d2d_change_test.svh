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
  int unsigned allocation_bound = 2_000;   // the allocator's bound from strobe to publish

  d2d_delivery_log deliveries;

  function new(kpc_tb2_env env);
    super.new(env, "d2d_cap_secondary_test");
    deliveries = new();
    env.link.observers.push_back(deliveries);
    demand[0] = '{w(50.0), w(40.0)};
    demand[1] = '{w(40.0), w(40.0)};
  endfunction

  // Cycle in which the primary receives the first report sent at or after a cycle, 0 when none came
  task automatic wait_delivery(longint unsigned sent_from, longint unsigned last, output longint unsigned delivered);
    int k = deliveries.first_sent(sent_from);
    while (k < 0 && env.cycle < last) begin
      @(env.sampled);
      k = deliveries.first_sent(sent_from);
    end
    delivered = (k < 0) ? 0 : deliveries.delivered_cycles[k];
  endtask

  virtual task run();
    longint unsigned reached, off, on, first, at, settled, delivered, window_end;
    d2d_status_view_t v;
    longint holding, bound;
    d2d_msg_t report;

    exchange_up(.uncapped_draw(uncapped));
    wait_reference(env.cycle, 6 * period_cycles, period_cycles / 4, reached);
    check(reached != 0, $sformatf("no convergence after bring-up (%s)", reference_image()));
    read_status(1, v);
    holding = v.holding;
    bound = (holding > uncapped) ? holding : uncapped;
    progress($sformatf("secondary: %s", status_image(v)));

    // Turn capping off just after a primary boundary, the longest wait for the primary's reservation
    progress("capping off on the secondary after a primary boundary");
    wait_boundary(0, at);
    env.wait_cycles(40);
    set_capping(1, 1'b0);
    off = env.dies[1].axi.last_write.hs_cycle + 2;
    wait_delivery(off, off + period_cycles, delivered);
    first = env.xchg.first_report_after(off);
    check(first != 0 && delivered != 0, "no report after capping off on the secondary");
    report = env.xchg.report_at(first);
    check(report.value >= bound,
          $sformatf("report after capping off holds %0.3f W, below the larger of the holding %0.3f W and the uncapped draw %0.3f W",
                    watts(report.value), watts(holding), watts(uncapped)));
    progress($sformatf("report sent %0d cycles after capping off and delivered %0d cycles after it, holding %0.3f W",
                       first - off, delivered - off, watts(report.value)));

    // Allow one period plus the report's delivery and the allocation bound
    window_end = off + period_cycles + (delivered - off) + allocation_bound;
    wait_within(off + 2 * period_cycles, settled);
    check(settled != 0 && settled <= window_end,
          $sformatf("sums within S only from cycle %0d, capping off in cycle %0d, report delivered in cycle %0d, bound cycle %0d",
                    settled, off, delivered, window_end));
    check(env.monitor.limits[0].limit_published <= socket - bound,
          $sformatf("primary limit %0.3f W after the boundary, above S minus the reported bound %0.3f W",
                    watts(env.monitor.limits[0].limit_published), watts(socket - bound)));
    read_status(0, v);
    check(v.reservation >= bound, $sformatf("R %0.3f W below the bound %0.3f W", watts(v.reservation), watts(bound)));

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

    progress("capping on again on the secondary");
    wait_quiet(1, 3000);
    set_capping(1, 1'b1);
    on = env.dies[1].axi.last_write.hs_cycle + 2;
    wait_reference(on, 5 * period_cycles, period_cycles / 2, reached);
    first = env.xchg.first_report_after(on);
    check(first != 0 && first <= on + period_cycles,
          $sformatf("first report after capping on in cycle %0d, capping on in cycle %0d", first, on));
    check(reached != 0 && reached <= on + 4 * period_cycles,
          $sformatf("split not converged within 4 control periods of capping on (%s)", reference_image()));
    check_claims("after capping on again");
    final_figures("secondary capping off and on");
    $display("FIGURE secondary capping off and on: sums within S %0.4f control periods after capping off (bound %0.4f, one period plus the report's delivery and the allocation bound), first report %0d cycles after capping on (target at most one control period), converged %0.3f control periods after capping on (target at most 4)",
             (settled == 0) ? -1.0 : real'(settled - off) / real'(period_cycles),
             real'(window_end - off) / real'(period_cycles), (first == 0) ? -1 : longint'(first - on),
             (reached == 0) ? -1.0 : real'(reached - on) / real'(period_cycles));
  endtask
endclass
