// Targets of the exchange: demand steps, guarantee returns and link-up

class d2d_step_test extends d2d_test_base;
  function new(kpc_tb2_env env);
    super.new(env, "d2d_step_test");
    foreach (demand[i, p]) demand[i][p] = w(20.0);
  endfunction

  // One demand step and the time until both limits sit at the reference split
  task automatic step(int unsigned die, longint values[DieParts], output real periods);
    longint unsigned active, reached;
    step_demands(die, values, active);
    progress($sformatf("die %0d demands %0.1f and %0.1f W from cycle %0d; %s", die, watts(values[0]),
                       watts(values[1]), active, reference_image()));
    wait_reference(active, 5 * period_cycles, period_cycles / 2, reached);
    periods = (reached == 0) ? -1.0 : real'(reached - active) / real'(period_cycles);
    check(reached != 0 && reached <= active + 4 * period_cycles,
          $sformatf("limits not at the reference split within 4 control periods of the step (%s)", reference_image()));
    $display("FIGURE demand step on die %0d: both limits at the reference split %0.3f control periods after the step (target at most 4)",
             die, periods);
  endtask

  virtual task run();
    longint unsigned reached, steady_from;
    real p, worst = 0.0;

    exchange_up();
    wait_reference(env.cycle, 6 * period_cycles, period_cycles / 2, reached);
    check(reached != 0, $sformatf("no convergence after bring-up (%s)", reference_image()));
    check_claims("after bring-up");

    step(0, '{w(60.0), w(50.0)}, p);
    if (p > worst || p < 0.0) worst = (p < 0.0) ? 99.0 : p;
    step(1, '{w(55.0), w(45.0)}, p);
    if (p > worst || p < 0.0) worst = (p < 0.0) ? 99.0 : p;
    step(0, '{w(15.0), w(15.0)}, p);
    if (p > worst || p < 0.0) worst = (p < 0.0) ? 99.0 : p;
    check_claims("after the steps");

    progress("hold the demands and count messages over three control periods");
    wait_boundaries(0, 1);
    steady_from = env.cycle;
    wait_boundaries(0, 4);
    message_figures("messages in steady state", steady_from);
    final_figures("demand steps");
    $display("FIGURE demand steps: worst %0.3f control periods to the reference split over three steps (target at most 4)", worst);
  endtask
endclass

class d2d_return_test extends d2d_test_base;
  function new(kpc_tb2_env env);
    super.new(env, "d2d_return_test");
    guarantee[0] = '{w(25.0), w(15.0)};
    guarantee[1] = '{w(20.0), w(20.0)};
    demand[0] = '{w(0.0), w(60.0)};
    demand[1] = '{w(60.0), w(0.0)};
  endfunction

  // A partition goes from idle to above its guarantee while every other partition demands a lot
  task automatic return_to_guarantee(int unsigned die, int unsigned part, output real periods);
    longint values[DieParts];
    longint unsigned written, got = 0;

    // Raise every other busy partition first, on both dies
    foreach (demand[i, p]) if (!(i == die && p == part) && demand[i][p] > 0) demand[i][p] = w(70.0);
    for (int unsigned i = 0; i < 2; i++) set_demands(i, demand[i]);
    wait_boundaries(0, 2);
    check(env.dies[die].probe.part_budget[part] == 0,
          $sformatf("die %0d partition %0d holds %0.3f W while idle, the case needs it at 0", die, part,
                    watts(env.dies[die].probe.part_budget[part])));

    values = demand[die];
    values[part] = w(45.0);
    set_demands(die, values);
    demand[die] = values;
    written = env.cycle;
    progress($sformatf("die %0d partition %0d returns to %0.1f W against a guarantee of %0.1f W", die, part,
                       watts(values[part]), watts(guarantee[die][part])));
    while (env.cycle < written + 3 * period_cycles) begin
      @(env.sampled);
      if (env.dies[die].probe.done === 1'b1 || env.dies[die].probe.cut_done === 1'b1) begin
        if (env.dies[die].probe.part_budget[part] >= guarantee[die][part]) begin
          got = env.cycle;
          break;
        end
      end
    end
    periods = (got == 0) ? -1.0 : real'(got - written) / real'(period_cycles);
    check(got != 0 && got <= written + 2 * period_cycles,
          $sformatf("die %0d partition %0d did not receive its guarantee within 2 control periods of its demand (budget %0.3f W)",
                    die, part, watts(env.dies[die].probe.part_budget[part])));
    $display("FIGURE guarantee return on die %0d: partition %0d receives its guarantee %0.3f control periods after its demand is written (target at most 2)",
             die, part, periods);
  endtask

  virtual task run();
    real p0, p1;
    exchange_up();
    wait_boundaries(0, 4);
    progress(reference_image());
    check_claims("idle partitions");
    return_to_guarantee(0, 0, p0);
    return_to_guarantee(1, 1, p1);
    wait_boundaries(0, 1);
    final_figures("guarantee returns");
  endtask
endclass

class d2d_linkup_test extends d2d_test_base;
  function new(kpc_tb2_env env);
    super.new(env, "d2d_linkup_test");
    demand[0] = '{w(50.0), w(30.0)};
    demand[1] = '{w(25.0), w(40.0)};
  endfunction

  // Largest of three figures, a missing one (-1) counting as the largest
  static function real worst3(real a, real b, real c);
    real m = (a > b) ? a : b;
    m = (m > c) ? m : c;
    if (a < 0.0 || b < 0.0 || c < 0.0) m = 99.0;
    return m;
  endfunction

  // Check the first report and the convergence from a start cycle
  task automatic measure(string what, longint unsigned from, longint unsigned hold, output real report_periods,
                         output real split_periods);
    longint unsigned reached, first;
    wait_reference(from, 5 * period_cycles, hold, reached);
    first = env.xchg.first_report_after(from);
    check(first != 0 && first <= from + period_cycles,
          $sformatf("%s: first report in cycle %0d, more than one control period after cycle %0d", what, first, from));
    check(reached != 0 && reached <= from + 4 * period_cycles,
          $sformatf("%s: split not converged within 4 control periods of cycle %0d (%s)", what, from, reference_image()));
    check_claims(what);
    report_periods = (first == 0) ? -1.0 : real'(first - from) / real'(period_cycles);
    split_periods = (reached == 0) ? -1.0 : real'(reached - from) / real'(period_cycles);
    $display("FIGURE %s: first report %0.4f control periods after it (target at most 1), split converged after %0.3f control periods (target at most 4)",
             what, report_periods, split_periods);
  endtask

  // Reset one die alone, program it again and turn its capping on after its role boundary
  task automatic reset_alone(int unsigned die, output longint unsigned capping_on);
    longint unsigned at;
    kpc_die_env d = env.dies[die];
    progress($sformatf("reset die %0d alone", die));
    d.reset_dut(5, 1'b1);
    d.wait_release();
    setup_parts(die, demand[die], guarantee[die]);
    wr(die, RegSocketLimit, 32'(socket));
    wr(die, RegD2dRole, (die == 0) ? D2dRolePrimary : D2dRoleSecondary);
    wait_boundary(die, at);
    wait_quiet(die);
    set_capping(die, 1'b1);
    capping_on = d.axi.last_write.hs_cycle + 2;
    progress($sformatf("capping on again on die %0d from cycle %0d", die, capping_on));
  endtask

  virtual task run();
    longint unsigned up, on;
    real report_up, split_up, report_sec, split_sec, report_pri, split_pri;

    // Bring the link up with both roles active and capping on
    env.link.up_enable = 1'b0;
    exchange_up();
    progress("roles active and capping on with the link down");
    wait_boundaries(0, 2);
    check(env.xchg.reports_sent == 0 && env.xchg.grants == 0, "messages sent with the link down");
    env.wait_cycles($urandom_range(1_000, 30_000));
    env.link.up_enable = 1'b1;
    while (!env.link.link_up) @(env.sampled);
    up = env.cycle;
    progress("link up");
    measure("link-up", up, period_cycles / 4, report_up, split_up);

    // Reset each die alone and turn its capping on again
    reset_alone(1, on);
    measure("secondary reset", on, period_cycles / 4, report_sec, split_sec);
    reset_alone(0, on);
    measure("primary reset", on, period_cycles / 4, report_pri, split_pri);

    final_figures("link-up and resets");
    $display("FIGURE link-up and resets: worst first report %0.4f control periods (target at most 1), worst convergence %0.3f control periods (target at most 4)",
             worst3(report_up, report_sec, report_pri), worst3(split_up, split_sec, split_pri));
  endtask
endclass
