// Review-case test helpers

`ifndef PWR_REVIEW_COMMON_SVH
`define PWR_REVIEW_COMMON_SVH
`include "pwr_common.svh"

class pwr_review_base extends pwr_test_base;
  // Estimated socket power per period, from the core averages
  real socket_w[$];

  function new(kpc_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void on_publish(longint unsigned t);
    longint s = 0;
    foreach (core_avg_est[c]) s += core_avg_est[c];
    socket_w.push_back(real'(s) / 1024.0);
  endfunction

  // Event 0 carries each core's dynamic power in LSB, the other events weigh nothing
  task automatic direct_weights();
    wr(weight_addr(0), 1024);
    for (int e = 1; e < int'(NumEventsFixed); e++) wr(weight_addr(e), 0);
    wr(RegWeightShift, 10);
  endtask

  // Drive every core's dynamic power directly
  function void set_direct(int unsigned first, int unsigned last, real watts, int unsigned ref_ratio = 0);
    for (int unsigned c = first; c <= last; c++) env.core[c].set_direct(watts, env.evt_window, ref_ratio);
  endfunction

  // Leakage by voltage point, the same at every temperature
  task automatic set_leak_by_voltage(real watts[16]);
    for (int v = 0; v < 16; v++)
    for (int t = 0; t < 8; t++) wr(leak_addr(v, t), 32'(longint'(watts[v] * 1024.0)));
  endtask

  // Timebase of 200-cycle windows and the bucket in windows, as one group
  task automatic review_timebase(int unsigned period, int unsigned bucket = 0);
    if (bucket != 0) wr(RegBucketWindows, bucket);
    pwr_timebase(200, period);
    env.evt_window = 200;
  endtask

  // Wait until the timebase written last is active
  task automatic wait_timebase();
    while (tb_pending || periods == 0) @(posedge env.vif.clk);
  endtask
endclass

`endif
