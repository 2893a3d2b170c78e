// Core remapped at a boundary carries its measured power with its budget

`include "pwr_common.svh"

class pwr_alloc_remap extends pwr_test_base;
  int unsigned moved_core = 5;
  int unsigned remap_period = 0;
  int unsigned from_part = 1;
  int unsigned to_part = 2;
  bit seen_remap = 1'b0;

  function new(kpc_env env);
    super.new(env, "pwr_alloc_remap");
  endfunction

  // At the publish after the remap, the moved core counts only in its new partition
  virtual function void on_publish(longint unsigned t);
    longint with_core = 0;
    longint without_core = 0;
    if (remap_period == 0 || periods != remap_period) return;
    seen_remap = 1'b1;
    foreach (core_avg_est[c]) begin
      if (act.core_map[c] == to_part) with_core += core_avg_est[c];
      if (act.core_map[c] == from_part) without_core += core_avg_est[c];
    end
    check(act.core_map[moved_core] == to_part, "remap not active at the expected boundary");
    check(p.pi_part_avg[to_part] == with_core && p.pi_part_avg[from_part] == without_core, $sformatf(
          "remap boundary: partition averages %0d/%0d, expected %0d/%0d with the new map",
          p.pi_part_avg[from_part],
          p.pi_part_avg[to_part],
          without_core,
          with_core
          ));
    check(core_avg_est[moved_core] > 1024, "moved core draws too little power for the check to mean anything");
    progress($sformatf(
             "remap boundary: core %0d (%0d LSB) counted in partition %0d, averages %0d and %0d",
             moved_core,
             core_avg_est[moved_core],
             to_part,
             p.pi_part_avg[from_part],
             p.pi_part_avg[to_part]
             ));
  endfunction

  virtual task run();
    progress("reset and configure");
    pwr_start();
    pwr_timebase(200, 20);
    program_weights();
    pwr_wr(RegSocketLimit, 60 * 1024);
    pwr_wr(RegMode, 32'h0000_0300);
    pwr_wr(RegKp, 2);
    pwr_wr(RegKi, 4);
    pwr_wr(RegGainShift, 2);
    foreach (env.core[c]) begin
      env.core[c].set_activity(0.5 + 0.015 * real'(c));
      pwr_wr(core_map_addr(c), c % 3);
    end
    for (int q = 0; q < 3; q++) set_part(q, 30.0, 10.0, -1.0, q + 1);
    set_ctrl(1'b1, 1'b0);
    wait_alloc();
    wait_alloc();

    // Move core 5 from partition 2 to 1 and back, each at a boundary
    for (int round = 0; round < 4; round++) begin
      from_part = pend.core_map[moved_core];
      to_part   = (from_part == 1) ? 2 : 1;
      wait_quiet();
      pwr_wr(core_map_addr(moved_core), to_part);
      remap_period = periods + 1;
      wait_alloc();
      wait_publish();
      wait_alloc();
      check(seen_remap, $sformatf("round %0d: the remap boundary was not observed", round));
      seen_remap = 1'b0;
    end

    // A core mapped to a partition that is not in use
    pwr_wr(core_map_addr(7), 6);
    wait_alloc();
    wait_alloc();
    check(p.map_error == 1'b1, "map_error not set for a core mapped outside the partitions in use");
    check(p.core_budget[7] == 0, "core outside the partitions in use has a budget");
    pwr_wr(core_map_addr(7), 1);
    wait_alloc();
    wait_alloc();
    check(p.map_error == 1'b0, "map_error still set after the map was repaired");
    pwr_summary();
  endtask
endclass
