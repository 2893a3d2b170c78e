// Mode and partition writes while the allocator iterates

`include "pwr_common.svh"

class pwr_alloc_mode_change extends pwr_test_base;
  function new(kpc_env env);
    super.new(env, "pwr_alloc_mode_change");
  endfunction

  virtual task run();
    int unsigned landed = 0;
    progress("reset and configure");
    pwr_start();
    pwr_timebase(200, 20);
    program_weights();
    pwr_wr(RegSocketLimit, 70 * 1024);
    pwr_wr(RegMode, 32'h0000_0800);
    foreach (env.core[c]) begin
      env.core[c].set_activity(0.5 + 0.015 * real'(c));
      pwr_wr(core_map_addr(c), c % 8);
    end
    for (int q = 0; q < 8; q++) set_part(q, 15.0 + q, 4.0, 12.0 + q, q + 1);
    set_ctrl(1'b1, 1'b0);
    wait_alloc();

    for (int round = 0; round < 12; round++) begin
      int unsigned seen = allocs_checked;
      logic [31:0] mode = '0;
      // Wait for the allocator to start, then write a little later
      while (!(p.alloc_busy && env.vif.cycle > period_cycle + 4)) @(posedge env.vif.clk);
      env.wait_cycles($urandom_range(0, 300));
      mode[1:0]  = 2'($urandom_range(0, 2));
      mode[11:8] = 4'($urandom_range(2, 8));
      pwr_wr(RegMode, mode);
      pwr_wr(part_addr($urandom_range(0, 7), PartDemand), 32'($urandom_range(0, 40 * 1024)));
      pwr_wr(part_addr($urandom_range(0, 7), PartGuarantee), 32'($urandom_range(0, 15 * 1024)));
      pwr_wr(RegSocketLimit, 32'($urandom_range(30 * 1024, 90 * 1024)));
      pwr_wr(core_map_addr($urandom_range(0, 31)), $urandom_range(0, 7));
      if (allocs_checked == seen && p.alloc_busy) landed++;
      // The running allocation keeps the copies it started with
      check(p.glob.policy == act.policy && p.glob.parts_in_use == 4'(act.parts_in_use),
            "active mode changed while the allocator runs");
      wait_alloc();
      wait_alloc();
      progress($sformatf(
               "round %0d: writes during the allocation, next policy %s with %0d partitions",
               round,
               act.policy.name(),
               act.parts_in_use
               ));
    end
    progress($sformatf("%0d of 12 write groups completed while the allocator was busy", landed));
    check(landed >= 6, "too few writes landed while the allocator was busy");
    pwr_summary();
  endtask
endclass
