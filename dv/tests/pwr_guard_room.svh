// Budget guard release with HEADROOM of 0 when the partition gets room

`ifndef PWR_GUARD_ROOM_SVH
`define PWR_GUARD_ROOM_SVH
`include "pwr_review_common.svh"

class pwr_guard_room extends pwr_review_base;
  real leak_w[16] = '{default: 0.05};
  real heavy_w = 3.0;
  real light_w = 0.5;
  real other_w = 0.3;
  int unsigned settle = 6;
  int unsigned bound = 8;

  // Lowest cap of cores 0 and 1 since the last publish
  int unsigned cap_low[2] = '{15, 15};
  int unsigned cap_low_period[2] = '{15, 15};

  function new(kpc_env env);
    super.new(env, "pwr_guard_room");
  endfunction

  virtual function void on_cycle(longint unsigned t);
    for (int c = 0; c < 2; c++) if (p.guard_cap[c] < cap_low[c]) cap_low[c] = p.guard_cap[c];
  endfunction

  virtual function void on_publish(longint unsigned t);
    super.on_publish(t);
    progress($sformatf(
             "period %0d: core 0 average %0.3f W budget %0.3f W cap %0d (lowest %0d), core 1 average %0.3f W budget %0.3f W cap %0d (lowest %0d)",
             periods,
             real'(core_avg_est[0]) / 1024.0,
             real'(p.pi_core_budget[0]) / 1024.0,
             p.guard_cap[0],
             cap_low[0],
             real'(core_avg_est[1]) / 1024.0,
             real'(p.pi_core_budget[1]) / 1024.0,
             p.guard_cap[1],
             cap_low[1]
             ));
    cap_low_period = cap_low;
    cap_low = '{p.guard_cap[0], p.guard_cap[1]};
  endfunction

  // Wait until the cores have stayed at cap 15 through one whole period
  task automatic expect_released(int unsigned first, int unsigned last, string what);
    int unsigned n = 0;
    bit done = 1'b0;
    while (!done && n < bound) begin
      wait_publish();
      n++;
      done = 1'b1;
      for (int unsigned c = first; c <= last; c++) if (cap_low_period[c] != 15) done = 1'b0;
    end
    check(done, $sformatf(
          "%s: guard cap of cores %0d to %0d not at 15 through a whole period within %0d periods (caps %0d and %0d)",
          what,
          first,
          last,
          bound,
          p.guard_cap[0],
          p.guard_cap[1]
          ));
    if (done) progress($sformatf("%s: guard released to 15 within %0d periods", what, n));
  endtask

  task automatic expect_capped(string what);
    check(cap_low_period[0] < 15 && cap_low_period[1] < 15, $sformatf(
          "case not reproduced, %s: lowest caps %0d and %0d in the last period, expected both below 15",
          what,
          cap_low_period[0],
          cap_low_period[1]
          ));
  endtask

  virtual task run();
    int unsigned margin = 32'h100;
    void'($value$plusargs("SETTLE=%d", settle));
    void'($value$plusargs("GUARD_MARGIN=%d", margin));
    progress(
        "reset, 200-cycle windows and 20-window periods, HEADROOM 0, cores 0 and 1 in partition 0");
    pwr_start();
    review_timebase(20);
    direct_weights();
    set_leak_by_voltage(leak_w);
    pwr_wr(RegIdleThr, 0);
    pwr_wr(RegHeadroom, 0);
    pwr_wr(RegGuardMargin, margin);
    pwr_wr(RegMode, 32'h0000_0200);
    for (int c = 2; c < int'(MaxCores); c++) pwr_wr(core_map_addr(c), 1);
    pwr_wr(RegSocketLimit, 32'(longint'(40.0 * 1024.0)));
    set_part(0, 4.0, 4.0);
    set_part(1, 20.0, 20.0);
    set_direct(0, 1, heavy_w);
    set_direct(2, MaxCores - 1, other_w);
    set_ctrl(1'b1, 1'b0, 1'b1);
    wait_timebase();

    // Both cores draw 3 W in a 4 W partition
    progress("cores 0 and 1 at 3 W each, partition 0 budget 4 W");
    repeat (settle) wait_publish();
    expect_capped("both cores over a full partition");

    // Core 1 drops its load, so the partition has room for core 0 at 3 W
    progress("core 1 drops to 0.5 W, room for core 0 at 3 W");
    set_direct(1, 1, light_w);
    expect_released(0, 0, "core 1 dropped its load");

    // Core 1 loads again, then the partition demand rises while the socket has room
    progress("core 1 back at 3 W, both guarded again");
    set_direct(1, 1, heavy_w);
    repeat (settle) wait_publish();
    expect_capped("core 1 back at 3 W");
    progress("partition 0 demand and guarantee raised to 8 W, the socket has room");
    set_part(0, 8.0, 8.0);
    expect_released(0, 1, "partition demand raised");
    pwr_summary();
  endtask
endclass

`endif
