// Allocation against exact water-filling over random configurations

`include "pwr_common.svh"

class pwr_alloc_random extends pwr_test_base;
  int unsigned iterations = 24;
  int unsigned leak_allocs = 0;
  int unsigned unused_allocs = 0;

  function new(kpc_env env);
    super.new(env, "pwr_alloc_random");
  endfunction

  // Random activity per core
  function void random_activity();
    foreach (env.core[c]) env.core[c].set_activity(real'($urandom_range(5, 100)) / 100.0);
  endfunction

  // Count the allocations whose exact result reserves power
  virtual function void on_alloc(longint unsigned t);
    bit leak = 1'b0;
    if (!check_alloc) return;
    foreach (ref_alloc.leak_reserve[q]) if (ref_alloc.leak_reserve[q] > 0.0) leak = 1'b1;
    if (leak) leak_allocs++;
    if (ref_alloc.unused_reserve > 0.0) unused_allocs++;
  endfunction

  task automatic random_config(int unsigned iter);
    int unsigned parts = $urandom_range(1, 8);
    policy_e policy = policy_e'(iter % 3);
    logic [31:0] mode = '0;
    real limit_w = real'($urandom_range(20, 200));

    // Mode and limits
    mode[1:0]  = policy;
    mode[11:8] = parts;
    pwr_wr(RegMode, mode);
    pwr_wr(RegSocketLimit, 32'(longint'(limit_w * 1024.0)));
    if ($urandom_range(0, 3) == 0) env.platform.set_limits(pwr_t'(longint'(limit_w * 0.7 * 1024.0)), '1);
    else env.platform.set_limits('1, '1);
    pwr_wr(RegHeadroom, $urandom_range(0, 64));

    // Core map, sometimes leaving a partition without cores or a core outside the partitions in use
    foreach (env.core[c]) begin
      int unsigned part = $urandom_range(0, parts - 1);
      if ($urandom_range(0, 15) == 0) part = $urandom_range(0, 7);
      if (pend.core_map[c] != part || $urandom_range(0, 3) == 0) pwr_wr(core_map_addr(c), part);
    end

    // Partitions
    for (int q = 0; q < 8; q++) begin
      real demand = real'($urandom_range(0, 40000)) / 1000.0;
      real guarantee = real'($urandom_range(0, 20000)) / 1000.0;
      real cap = ($urandom_range(0, 2) == 0) ? real'($urandom_range(2000, 40000)) / 1000.0 : -1.0;
      set_part(q, demand, guarantee, cap, $urandom_range(1, 8));
      pwr_wr(part_addr(q, PartRank), $urandom_range(0, 7));
    end

    // Domain caps, a few of them tight
    for (int d = 0; d < 8; d++) begin
      logic [31:0] cap = ($urandom_range(0, 4) == 0) ? 32'($urandom_range(4 * 1024, 30 * 1024)) : 32'hFFFFFF;
      if (cap != 32'(dom_cap_max[d])) pwr_wr(dom_addr(d, DomCapMax), cap);
    end
    random_activity();
  endtask

  virtual task run();
    progress("reset and configure");
    pwr_start();
    pwr_timebase(200, 20);
    program_weights();

    // Write a random leakage table of up to 1 W per core, so that partitions reserve leakage above their floor
    progress("random leakage table");
    for (int v = 0; v < 16; v++) for (int t = 0; t < 8; t++) wr(leak_addr(v, t), $urandom_range(0, 1024));
    random_activity();
    set_ctrl(1'b1, 1'b0);
    for (int unsigned i = 0; i < iterations; i++) begin
      random_config(i);
      wait_alloc();
      wait_alloc();
      progress($sformatf(
               "iteration %0d: policy %s, %0d partitions, L %0d, %0d allocations checked",
               i,
               act.policy.name(),
               act.parts_in_use,
               last_limit,
               allocs_checked
               ));
    end
    pwr_summary();
    progress($sformatf(
             "%0d allocations reserve leakage above a floor, %0d reserve the power of unmapped cores",
             leak_allocs,
             unused_allocs
             ));
    check(allocs_checked >= iterations, "too few allocations checked");
    check(leak_allocs > 0, "no allocation reserved leakage above a floor");
  endtask
endclass
