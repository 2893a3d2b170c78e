// Weight 0 takes no surplus, also when every claim fits

`include "pwr_common.svh"

class pwr_alloc_weight_zero extends pwr_test_base;
  function new(kpc_env env);
    super.new(env, "pwr_alloc_weight_zero");
  endfunction

  virtual task run();
    progress("reset and configure");
    pwr_start();
    pwr_timebase(200, 20);
    program_weights();
    pwr_wr(RegMode, 32'h0000_0300);
    foreach (env.core[c]) begin
      env.core[c].set_activity(0.8);
      pwr_wr(core_map_addr(c), c % 3);
    end
    set_part(0, 30.0, 10.0, -1.0, 1);
    set_part(1, 30.0, 10.0, -1.0, 0);
    set_part(2, 20.0, 5.0, -1.0, 2);
    set_ctrl(1'b1, 1'b0);

    // Surplus claims exceed what is left: partition 1 keeps its floor
    pwr_wr(RegSocketLimit, 50 * 1024);
    wait_alloc();
    wait_alloc();
    progress($sformatf("L 50 W: budgets %0d %0d %0d", last_part_budget[0], last_part_budget[1], last_part_budget[2]));
    check(last_part_budget[1] == 10 * 1024, $sformatf(
          "L 50 W: weight-0 partition budget %0d, its floor is %0d", last_part_budget[1], 10 * 1024));

    // Every claim fits: the weight-0 partition still takes no surplus
    pwr_wr(RegSocketLimit, 100 * 1024);
    wait_alloc();
    wait_alloc();
    progress($sformatf("L 100 W: budgets %0d %0d %0d", last_part_budget[0], last_part_budget[1], last_part_budget[2]));
    check(last_part_budget[1] == 10 * 1024, $sformatf(
          "L 100 W: weight-0 partition budget %0d, its floor is %0d", last_part_budget[1], 10 * 1024));
    pwr_summary();
  endtask
endclass
