// Socket settling with the leakage of idle cores

`ifndef PWR_IDLE_LEAK_SVH
`define PWR_IDLE_LEAK_SVH
`include "pwr_review_common.svh"

class pwr_idle_leak extends pwr_review_base;
  real limit_w = 200.0;
  real leak_w = 1.0;
  int unsigned settle = 20;
  int unsigned observe = 6;
  bit idle_unused = 1'b0;  // idle cores mapped to a partition not in use

  function new(kpc_env env, string name = "pwr_idle_leak");
    super.new(env, name);
  endfunction

  // Check that every core's leakage estimate is the flat table value when the allocator reads it
  virtual function void on_cycle(longint unsigned t);
    if (check_alloc && alloc_running && t > period_cycle && t <= period_cycle + MaxCores) begin
      int c = int'(t - period_cycle - 1);
      check(p.core_leak[c] == pwr_core_t'(longint'(leak_w * 1024.0)), $sformatf(
            "cycle %0d: core %0d leakage estimate %0d, the flat table gives %0d",
            t,
            c,
            p.core_leak[c],
            longint'(leak_w * 1024.0)
            ));
    end
  endfunction

  virtual task run();
    real flat[16];
    real peak = 0.0;
    int unsigned idle_part = idle_unused ? 3 : 0;
    progress($sformatf(
             "reset, 200-cycle windows and 20-window periods, 8 idle cores leaking 1 W in partition %0d%s",
             idle_part,
             idle_unused ? " (not in use)" : ""
             ));
    pwr_start();
    review_timebase(20);
    direct_weights();
    foreach (flat[v]) flat[v] = leak_w;
    set_leak_by_voltage(flat);
    pwr_wr(RegIdleThr, 0);
    pwr_wr(RegRatioLimits, 32'h0000_3F08);
    pwr_wr(RegSocketLimit, 32'(longint'(limit_w * 1024.0)));
    pwr_wr(RegKp, 0);
    pwr_wr(RegKi, 13);
    pwr_wr(RegGainShift, 5);

    // Idle cores 0 to 7, three loaded partitions of 8 cores demanding 300 W together
    pwr_wr(RegMode, idle_unused ? 32'h0000_0300 : 32'h0000_0400);
    for (int c = 0; c < int'(MaxCores); c++) begin
      int unsigned part = (c < 8) ? idle_part : (idle_unused ? (c - 8) / 8 : c / 8);
      pwr_wr(core_map_addr(c), part);
    end
    set_direct(0, 7, 0.0);
    set_direct(8, MaxCores - 1, 3.0, 20);
    for (int q = 0; q < 3; q++) set_part(idle_unused ? q : q + 1, 100.0, 0.0);
    if (!idle_unused) set_part(0, 0.0, 0.0);
    set_ctrl(1'b1, 1'b1);
    wait_timebase();

    // The first period's averages include the cycles before the leakage table was written
    check_alloc = 1'b0;

    // Score every period from the first with capping
    for (int k = 0; k < int'(settle + observe); k++) begin
      wait_publish();
      if (k == 1) check_alloc = 1'b1;
      progress($sformatf(
               "period %0d: estimated socket power %0.2f W (limit %0.1f W), partition budgets %0.1f %0.1f %0.1f %0.1f W",
               k + 1,
               socket_w[$],
               limit_w,
               real'(last_part_budget[0]) / 1024.0,
               real'(last_part_budget[1]) / 1024.0,
               real'(last_part_budget[2]) / 1024.0,
               real'(last_part_budget[3]) / 1024.0
               ));
      if (socket_w[$] - limit_w > peak) peak = socket_w[$] - limit_w;
      if (k >= int'(settle))
        check(socket_w[$] >= 0.98 * limit_w && socket_w[$] <= 1.02 * limit_w, $sformatf(
              "period %0d: estimated socket power %0.2f W, not within 2%% of the limit %0.1f W",
              k + 1,
              socket_w[$],
              limit_w
              ));
    end
    check(peak <= 0.05 * limit_w, $sformatf("socket overshoot %0.2f W, above 5%% of the limit %0.1f W", peak, limit_w));
    progress($sformatf("largest excess above the limit %0.2f%%", 100.0 * peak / limit_w));
    pwr_summary();
  endtask
endclass

class pwr_idle_leak_unused extends pwr_idle_leak;
  function new(kpc_env env);
    super.new(env, "pwr_idle_leak_unused");
    idle_unused = 1'b1;
  endfunction
endclass

`endif
