// Random demands on both dies with message loss and link-down episodes

class d2d_random_test extends d2d_test_base;
  int unsigned rounds = 3;
  int unsigned episodes = 0;
  int unsigned changes = 0;
  bit          churning = 1'b0;

  // Figures of the steady phases
  real         worst_settle = 0.0;   // control periods from the demands in force to the reference split
  int unsigned worst_grants = 0;
  int unsigned worst_reports = 0;
  int unsigned steady_periods = 0;

  function new(kpc_tb2_env env);
    super.new(env, "d2d_random_test");
    guarantee[0] = '{w(12.0), w(8.0)};
    guarantee[1] = '{w(10.0), w(6.0)};
  endfunction

  // Take the link down at random times for random lengths while churning,
  // every other time just after a message has left, so that it is flushed
  task automatic link_episodes();
    while (churning) begin
      env.wait_cycles($urandom_range(10_000, 30_000));
      if (!churning) break;
      if (episodes % 2 == 1) begin
        int unsigned sent = env.link.sent_count[0] + env.link.sent_count[1];
        while (churning && env.link.sent_count[0] + env.link.sent_count[1] == sent) @(env.sampled);
        if (!churning) break;
      end
      env.link.down($urandom_range(200, 12_000));
      episodes++;
      progress($sformatf("link down until cycle %0d with %0d messages in flight", env.link.down_until,
                         env.link.flight[0].size() + env.link.flight[1].size()));
    end
  endtask

  // Change demands at random on random dies for a while
  task automatic churn(longint unsigned cycles);
    longint unsigned last = env.cycle + cycles;
    churning = 1'b1;
    fork
      link_episodes();
    join_none
    while (env.cycle < last) begin
      int unsigned die = $urandom_range(0, 1);
      longint values[DieParts];
      foreach (values[p]) values[p] = w(real'($urandom_range(0, 60)));
      set_demands(die, values);
      demand[die] = values;
      changes++;
      progress($sformatf("die %0d demands %0.1f and %0.1f W", die, watts(values[0]), watts(values[1])));
      env.wait_cycles($urandom_range(8_000, 25_000));
    end
    churning = 1'b0;
    while (!env.link.link_up || env.cycle < env.link.down_until) @(env.sampled);
  endtask

  // Hold the demands and the link, wait for the reference split and count
  // the messages of the whole periods that follow
  task automatic steady(int unsigned round);
    longint unsigned from, reached, count_from;
    int unsigned g, r, rs, n;
    real settle;

    // Both dies' demands are in force after each one's next boundary
    from = (next_strobe(0) > next_strobe(1)) ? next_strobe(0) : next_strobe(1);
    while (env.cycle <= from) @(env.sampled);
    progress($sformatf("round %0d steady from cycle %0d: %s", round, from, reference_image()));
    wait_reference(from, 4 * period_cycles, period_cycles / 4, reached);
    check(reached != 0, $sformatf("round %0d: limits not at the reference split within 4 control periods (%s)", round,
                                  reference_image()));
    settle = (reached == 0) ? -1.0 : real'(reached - from) / real'(period_cycles);
    if (settle > worst_settle) worst_settle = settle;

    count_from = env.cycle;
    wait_boundaries(0, 3);
    env.xchg.window_counts(count_from, env.cycle, g, r, rs, n);
    check(n >= 1, $sformatf("round %0d: no whole control period to count messages in", round));
    check(g <= 1 && r <= 2, $sformatf("round %0d: %0d grants and %0d reports in one control period in steady state", round,
                                      g, r));
    if (g > worst_grants) worst_grants = g;
    if (r > worst_reports) worst_reports = r;
    steady_periods += n;
    progress($sformatf("round %0d: at the reference %0.3f periods after the demands were in force, at most %0d grants, %0d reports and %0d resends in %0d steady periods",
                       round, settle, g, r, rs, n));
  endtask

  virtual task run();
    int unsigned exact;

    env.link.drop_pct = 10;
    env.link.latency = $urandom_range(2, 40);
    env.link.ready_pct = 80;
    exchange_up(.weight_primary($urandom_range(1, 4)), .weight_secondary($urandom_range(1, 4)));
    progress($sformatf("link latency %0d cycles, %0d%% drops, weights %0d/%0d", env.link.latency, env.link.drop_pct,
                       env.dies[0].regs.act.weight_primary, env.dies[0].regs.act.weight_secondary));

    // A step of 0.25 W keeps the published limits within 1% of S of the split
    wr_shadow(0, RegD2dGrantStep, 32'd256);

    for (int unsigned k = 0; k < rounds; k++) begin
      churn(3 * period_cycles / 2);
      steady(k);
    end

    check(env.xchg.grants_checked > 0, "no grant was checked");
    check(episodes > 0, "no link-down episode ran");
    for (int unsigned die = 0; die < 2; die++)
      rd_check(die, RegIrqStatus, 32'd1 << IrqLinkLost, "link-lost status after the link-down episodes",
               32'd1 << IrqLinkLost);
    wait_counters_quiet(1100, env.cycle + period_cycles);
    check_counters("after the random demands", 1'b1, exact);
    final_figures("random demands");
    $display("FIGURE random demands: %0d demand changes, %0d link-down episodes, latency %0d cycles, %0d%% drops, %0d messages lost, %0d flushed",
             changes, episodes, env.link.latency, env.link.drop_pct,
             env.link.dropped_count[0] + env.link.dropped_count[1],
             env.link.flushed_count[0] + env.link.flushed_count[1]);
    $display("FIGURE random demands: at the reference split within %0.3f control periods of the demands in force (worst of %0d steady phases); at most %0d grants and %0d reports per control period over %0d steady periods (target at most 1 and 2)",
             worst_settle, rounds, worst_grants, worst_reports, steady_periods);
  endtask
endclass
