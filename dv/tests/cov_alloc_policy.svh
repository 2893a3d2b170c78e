// Every allocation policy at 1, 2 and 8 partitions, entered at a boundary and held

`include "pwr_common.svh"

class cov_alloc_policy extends pwr_test_base;
  function new(kpc_env env);
    super.new(env, "cov_alloc_policy");
  endfunction

  // Read every partition budget and check the ones out of use and the sum
  task automatic check_budgets(int unsigned parts, string what);
    longint sum = 0;
    logic [31:0] v;
    for (int unsigned q = 0; q < MaxParts; q++) begin
      rd(part_addr(q, PartBudget), v);
      sum += v[23:0];
      if (q >= parts) check(v[23:0] == 0, $sformatf("%s: partition %0d out of use has budget %0d", what, q, v[23:0]));
    end
    check(sum <= 70 * 1024, $sformatf("%s: partition budgets sum to %0d, above the socket limit %0d", what, sum,
                                      70 * 1024));
  endtask

  virtual task run();
    int unsigned parts_list[3] = '{1, 2, 8};
    int unsigned checked_before;
    progress("reset, 4,000-cycle periods, eight partitions under the hard cap");
    pwr_start();
    pwr_timebase(200, 20);
    program_weights();
    pwr_wr(RegSocketLimit, 70 * 1024);
    pwr_wr(RegMode, 32'h0000_0802);
    foreach (env.core[c]) begin
      env.core[c].set_activity(0.4 + 0.02 * real'(c));
      pwr_wr(core_map_addr(c), c % 8);
    end
    for (int q = 0; q < 8; q++) set_part(q, 12.0 + 2.0 * q, 3.0, 10.0 + q, q + 1);
    set_ctrl(1'b1, 1'b0);
    wait_alloc();
    wait_alloc();

    // Step the policy at every boundary, each pair held for a second period
    foreach (parts_list[i]) begin
      for (int unsigned policy = 0; policy < 3; policy++) begin
        logic [31:0] mode = '0;
        mode[1:0]  = 2'(policy);
        mode[11:8] = 4'(parts_list[i]);
        checked_before = allocs_checked;
        pwr_wr(RegMode, mode);
        wait_alloc();
        wait_alloc();
        wait_alloc();
        check(act.policy == policy && act.parts_in_use == parts_list[i], $sformatf(
              "active mode %0d with %0d partitions, expected %0d with %0d", act.policy, act.parts_in_use, policy,
              parts_list[i]));
        check(allocs_checked >= checked_before + 3, "allocations were not checked against the reference");
        wait_quiet();
        check_budgets(parts_list[i], $sformatf("policy %0d, %0d partitions", policy, parts_list[i]));
        progress($sformatf("policy %0d with %0d partitions held for two allocations", policy, parts_list[i]));
      end
    end
    pwr_summary();
  endtask
endclass
