// Guarantees summing exactly to S, and guarantees above S

class d2d_guar_exact_test extends d2d_test_base;
  function new(kpc_tb2_env env);
    super.new(env, "d2d_guar_exact_test");
    guarantee[0] = '{w(30.0), w(20.0)};
    guarantee[1] = '{w(35.0), w(15.0)};
    demand[0] = '{w(45.0), w(40.0)};
    demand[1] = '{w(60.0), w(30.0)};
  endfunction

  virtual task run();
    d2d_status_view_t v;
    logic [31:0] data;
    longint unsigned at;
    int unsigned exact = 0;

    exchange_up();
    progress("every partition on both dies demands above its guarantee, the guarantees sum to S");
    wait_boundaries(0, 5);
    env.wait_cycles(3000);
    progress(reference_image());
    check_claims("steady state");

    for (int unsigned die = 0; die < 2; die++) begin
      for (int unsigned p = 0; p < DieParts; p++) begin
        longint b = env.dies[die].probe.part_budget[p];
        checks++;
        if (b == guarantee[die][p]) exact++;
        else error($sformatf("die %0d partition %0d: budget %0.4f W, expected exactly its guarantee %0.4f W", die, p,
                             watts(b), watts(guarantee[die][p])));
        rd_check(die, part_addr(p, PartBudget), 32'(guarantee[die][p]), $sformatf("BUDGET of partition %0d", p));
      end
      rd(die, RegStatus, data);
      check(!data[StatusSocketOversub], $sformatf("die %0d: allocator oversubscription set with guarantees that fit", die));
    end
    read_status(0, v);
    progress($sformatf("primary status: %s", status_image(v)));
    check(!v.oversub, "socket oversubscription set with guarantees summing exactly to S");
    check(v.reservation == expected_guar(1), $sformatf("R %0.4f W, expected the secondary's guaranteed claim %0.4f W",
                                                       watts(v.reservation), watts(expected_guar(1))));
    rd(0, RegIrqStatus, data);
    check(!data[IrqSockOversub], "socket oversubscription interrupt set with guarantees summing exactly to S");
    final_figures("guarantees sum to S");
    $display("FIGURE guarantees sum to S: %0d of %0d partitions at exactly their guarantee (target all), R %0.4f W against the secondary's guaranteed claim %0.4f W",
             exact, 2 * DieParts, watts(v.reservation), watts(expected_guar(1)));
  endtask
endclass

class d2d_guar_over_test extends d2d_test_base;
  function new(kpc_tb2_env env);
    super.new(env, "d2d_guar_over_test");
    guarantee[0] = '{w(40.0), w(30.0)};
    guarantee[1] = '{w(30.0), w(20.0)};
    demand[0] = '{w(50.0), w(40.0)};
    demand[1] = '{w(40.0), w(30.0)};
  endfunction

  virtual task run();
    d2d_status_view_t v;
    logic [31:0] data;
    kpc_split_out_t ref_split;
    real err_primary, err_secondary, fraction, worst_part = 0.0;
    bit at_ref;

    exchange_up();
    progress("guarantees of both dies sum to 120 W against S of 100 W");
    wait_boundaries(0, 5);
    env.wait_cycles(3000);
    progress(reference_image());
    check_claims("steady state");
    ref_split = kpc_split_ref::split(expected_inputs());
    check(ref_split.oversub, "the reference does not see the oversubscription");
    at_ref = at_reference(err_primary, err_secondary);
    check(at_ref, $sformatf("limits off the common-fraction split by %0.2f%% and %0.2f%% of S", 100.0 * err_primary,
                            100.0 * err_secondary));

    // Check that every partition keeps the same fraction of its guarantee
    fraction = real'(socket) / real'(expected_guar(0) + expected_guar(1));
    for (int unsigned die = 0; die < 2; die++)
      for (int unsigned p = 0; p < DieParts; p++) begin
        real got = real'(env.dies[die].probe.part_budget[p]);
        real want = fraction * real'(guarantee[die][p]);
        real err = (got > want) ? got - want : want - got;
        if (err / real'(socket) > worst_part) worst_part = err / real'(socket);
        check(err <= tolerance * real'(socket),
              $sformatf("die %0d partition %0d: budget %0.3f W, the common fraction %0.4f of its guarantee gives %0.3f W",
                        die, p, got / 1024.0, fraction, want / 1024.0));
      end
    read_status(0, v);
    progress($sformatf("primary status: %s", status_image(v)));
    check(v.oversub, "socket oversubscription status clear with guarantees above S");
    rd(0, RegIrqStatus, data);
    check(data[IrqSockOversub], "socket oversubscription interrupt status clear with guarantees above S");
    final_figures("guarantees above S");
    $display("FIGURE guarantees above S: limits %0.3f and %0.3f W against the common-fraction split %0.3f and %0.3f W, %0.2f%% and %0.2f%% of S (target at most 1%%), oversubscription status %0b",
             watts(env.monitor.limits[0].limit_published), watts(env.monitor.limits[1].limit_published),
             watts(longint'(ref_split.primary)), watts(longint'(ref_split.grant)), 100.0 * err_primary,
             100.0 * err_secondary, v.oversub);
    $display("FIGURE guarantees above S: every partition within %0.3f%% of S of the common fraction %0.4f of its guarantee (target at most 1%%)",
             100.0 * worst_part, fraction);
  endtask
endclass
