// Die weights of 0 and unequal weights in the split of S

class d2d_weight_test extends d2d_test_base;
  longint high[DieParts] = '{w(50.0), w(50.0)};
  longint low[DieParts] = '{w(15.0), w(15.0)};
  int unsigned weight_primary = 1;
  int unsigned weight_secondary = 0;
  real worst = 0.0;
  int unsigned changes = 0;

  function new(kpc_tb2_env env);
    super.new(env, "d2d_weight_test");
    demand[0] = high;
    demand[1] = high;
  endfunction

  // Write the weights to one die
  task automatic write_weights(int unsigned die);
    wr(die, RegD2dWeights, (weight_secondary << D2dWeightSecondary) | (weight_primary << D2dWeightPrimary));
  endtask

  // Apply new weights and demands away from the boundaries, and return the
  // later of the boundaries at which they take effect
  task automatic apply(bit weights, bit set_primary, bit set_secondary, output longint unsigned active);
    int unsigned count[2];
    bit pending[2];
    longint unsigned at[2] = '{0, 0};

    pending[0] = weights || set_primary;
    pending[1] = weights || set_secondary;
    for (int unsigned die = 0; die < 2; die++) begin
      if (!pending[die]) continue;
      wait_quiet(die, 600);
      if (weights) write_weights(die);
      if (die == 0 ? set_primary : set_secondary)
        for (int unsigned p = 0; p < DieParts; p++) wr(die, part_addr(p, PartDemand), 32'(demand[die][p]));
      count[die] = env.dies[die].regs.strobes;
    end

    // Wait for the boundary of every die written
    while ((pending[0] && at[0] == 0) || (pending[1] && at[1] == 0)) begin
      @(env.sampled);
      for (int unsigned die = 0; die < 2; die++)
        if (pending[die] && at[die] == 0 && env.dies[die].regs.strobes != count[die]) at[die] = env.cycle;
    end
    active = (at[0] > at[1]) ? at[0] : at[1];
  endtask

  // Check the reference against the split worked by hand, then wait for both limits to reach it
  task automatic settle(string what, longint unsigned active, longint unsigned bound, real want_primary,
                        real want_secondary, int unsigned grants_before);
    kpc_split_in_t in = expected_inputs();
    kpc_split_out_t out = kpc_split_ref::split(in);
    longint unsigned reached;
    real periods;

    check(out.primary == real'(w(want_primary)) && out.grant == real'(w(want_secondary)),
          $sformatf("%s: reference split %0.3f/%0.3f W, worked by hand %0.3f/%0.3f W (%s)", what, watts(longint'(out.primary)),
                    watts(longint'(out.grant)), want_primary, want_secondary, kpc_split_ref::image(in)));
    progress($sformatf("%s from cycle %0d; %s", what, active, reference_image()));

    wait_reference(active, bound, period_cycles / 4, reached);
    periods = (reached == 0) ? -1.0 : real'(reached - active) / real'(period_cycles);
    check(reached != 0 && reached <= active + bound,
          $sformatf("%s: limits not at the reference split within %0.1f control periods (%s)", what,
                    real'(bound) / real'(period_cycles), reference_image()));
    check(env.xchg.grants_checked > grants_before,
          $sformatf("%s: no new grant checked against the reference split", what));
    if (reached == 0) worst = 99.0;
    else if (periods > worst) worst = periods;
    changes++;
    $display("FIGURE weights %0d/%0d, %s: primary %0.3f W and secondary %0.3f W (reference %0.3f/%0.3f W) %0.3f control periods after the change (target at most %0.1f), %0d grants checked",
             weight_primary, weight_secondary, what, watts(env.monitor.limits[0].limit_published),
             watts(env.monitor.limits[1].limit_published), watts(longint'(out.primary)), watts(longint'(out.grant)),
             periods, real'(bound) / real'(period_cycles), env.xchg.grants_checked - grants_before);
  endtask

  // One change of weights or demands, and the split that follows it
  task automatic change(string what, int unsigned wp, int unsigned ws, longint primary[DieParts],
                        longint secondary[DieParts], real want_primary, real want_secondary);
    bit weights = (wp != weight_primary || ws != weight_secondary);
    bit set_primary = (primary != demand[0]);
    bit set_secondary = (secondary != demand[1]);
    int unsigned grants_before = env.xchg.grants_checked;
    longint unsigned active;

    weight_primary = wp;
    weight_secondary = ws;
    demand[0] = primary;
    demand[1] = secondary;
    apply(weights, set_primary, set_secondary, active);
    settle(what, active, 4 * period_cycles, want_primary, want_secondary, grants_before);
  endtask

  virtual task run();
    longint unsigned on;

    // Guarantees of 20 W per die leave 60 W of S = 100 W to share
    exchange_up(weight_primary, weight_secondary);
    on = env.cycle;
    settle("both demands high, after bring-up", on, 6 * period_cycles, 80.0, 20.0, 0);
    worst = 0.0;
    changes = 0;

    change("primary demand low", 1, 0, low, high, 30.0, 70.0);
    change("both demands high", 0, 1, high, high, 20.0, 80.0);
    change("secondary demand low", 0, 1, high, low, 70.0, 30.0);
    change("both demands high", 0, 0, high, high, 50.0, 50.0);
    change("secondary demand low", 0, 0, high, low, 70.0, 30.0);
    change("both demands high", 3, 1, high, high, 65.0, 35.0);
    change("primary demand low", 3, 1, low, high, 30.0, 70.0);

    check_claims("after the last change");
    final_figures("die weights");
    $display("FIGURE die weights: %0d configurations, worst %0.3f control periods to the reference split after a change (target at most 4)",
             changes, worst);
  endtask
endclass
