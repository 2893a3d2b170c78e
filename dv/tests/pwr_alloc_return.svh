// A partition returning to its guarantee gets it within 2 control periods

`include "pwr_common.svh"

class pwr_alloc_return extends pwr_test_base;
  function new(kpc_env env);
    super.new(env, "pwr_alloc_return");
  endfunction

  virtual task run();
    longint guarantee = 20 * 1024;
    progress("reset and configure, reset timebase");
    pwr_start();
    program_weights();
    foreach (env.core[c]) begin
      env.core[c].set_activity(1.0);
      pwr_wr(core_map_addr(c), c % 4);
    end
    pwr_wr(RegSocketLimit, 80 * 1024);
    pwr_wr(part_addr(0, PartGuarantee), 32'(guarantee));
    for (int q = 1; q < 4; q++) begin
      pwr_wr(part_addr(q, PartGuarantee), 10 * 1024);
      pwr_wr(part_addr(q, PartCap), 60 * 1024);
    end
    set_ctrl(1'b1, 1'b0);

    for (int policy = 0; policy < 3; policy++) begin
      logic [31:0] mode = '0;
      int unsigned write_period;
      int unsigned got = 0;
      mode[1:0]  = 2'(policy);
      mode[11:8] = 4;
      pwr_wr(RegMode, mode);
      // Partition 0 idle while the others take everything
      pwr_wr(part_addr(0, PartDemand), 0, 4'd0);
      for (int q = 1; q < 4; q++) pwr_wr(part_addr(q, PartDemand), 32'($urandom_range(60, 200) * 1024));
      pwr_wr(part_addr(1, PartRank), 0);
      pwr_wr(part_addr(0, PartRank), 3);
      wait_alloc();
      wait_alloc();
      check(last_part_budget[0] == 0, $sformatf(
            "policy %0d: idle partition 0 has budget %0d", policy, last_part_budget[0]));

      // Partition 0 writes its own demand in the middle of a period
      env.wait_cycles(int'(period_len() / 2));
      write_period = periods;
      pwr_wr(part_addr(0, PartDemand), 32'(guarantee + 15 * 1024), 4'd0);
      for (int q = 1; q < 4; q++) pwr_wr(part_addr(q, PartDemand), 32'($urandom_range(80, 400) * 1024));
      for (int k = 1; k <= 3 && got == 0; k++) begin
        wait_alloc();
        if (last_part_budget[0] >= guarantee - 8) got = periods - write_period;
      end
      check(got != 0 && got <= 2, $sformatf(
            "policy %0d: partition 0 reached its guarantee after %0d periods (0 = not in 3)", policy, got));
      progress($sformatf(
               "policy %0d: guarantee back %0d control period(s) after the demand write, budget %0d",
               policy,
               got,
               last_part_budget[0]
               ));
    end
    pwr_summary();
  endtask
endclass
