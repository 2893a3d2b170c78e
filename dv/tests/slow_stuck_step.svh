// Stuck-sensor screening under a load step

class slow_stuck_step extends slow_test_base;
  localparam int unsigned StuckBuckets = 10;
  localparam int unsigned StuckDelta = 16'h800;  // 2 W
  localparam int unsigned BucketCycles = 1000;  // 5 windows of 200 cycles
  localparam int unsigned Warm = 5;  // sensor 5 warms with its core
  localparam int unsigned Frozen = 13;  // sensor 13 never moves

  // Floor cycles of the two domains, from the clock generators
  longint unsigned floor_warm = 0;
  longint unsigned floor_frozen = 0;
  bit watching = 1'b0;

  function new(kpc_env env);
    super.new(env, "slow_stuck_step");
  endfunction

  task automatic watch_floor();
    forever begin
      @(posedge env.vif.clk);
      if (!watching) continue;
      if (env.cg[Warm/4].ratio_now == 8) floor_warm++;
      if (env.cg[Frozen/4].ratio_now == 8) floor_frozen++;
    end
  endtask

  task automatic read_fault(output bit warm, output bit frozen);
    logic [31:0] f;
    rd(RegSensorFault, f);
    warm   = f[Warm];
    frozen = f[Frozen];
  endtask

  // Direct power on every core through event 0
  function void set_power(int unsigned c, real watts);
    env.core[c].set_direct(watts, env.evt_window);
  endfunction

  virtual task run();
    longint unsigned t_step, t_fault = 0;
    int unsigned code_warm, code_frozen;
    bit f_warm, f_frozen;
    int unsigned warm_faults = 0;

    progress("reset, 200-cycle windows, 20-window periods, 5-window buckets; stuck rule 10 buckets and 2 W");
    start();
    wr(RegPeriodWindows, 20);
    wr(RegWindowCycles, 200);
    wr(RegBucketWindows, 5);
    env.evt_window = 200;
    wr(RegStuck, (StuckDelta << 16) | StuckBuckets);
    wr(RegIdleThr, 0);
    wr(weight_addr(0), 1024);
    for (int e = 1; e < int'(NumEventsFixed); e++) wr(weight_addr(e), 0);
    wr(RegWeightShift, 10);
    foreach (env.core[c]) set_power(c, 1.0);
    fork
      watch_floor();
    join_none
    enable_dvfs();
    wait_periods(1);

    // Both sensors hold one code while their cores idle at 1 W for 50 buckets
    code_warm = env.therm[Warm].code;
    code_frozen = env.therm[Frozen].code + 1;
    env.therm[Warm].force_code = code_warm;
    env.therm[Frozen].force_code = code_frozen;
    progress($sformatf("cores %0d and %0d idle at 1 W, sensor codes %0d and %0d held for 50 buckets", Warm, Frozen,
                       code_warm, code_frozen));
    env.wait_cycles(50 * BucketCycles);
    read_fault(f_warm, f_frozen);
    check(!f_warm && !f_frozen, "a sensor faulted under flat power");

    // Load steps to 6 W on both cores
    progress("load steps to 6 W on both cores");
    watching = 1'b1;
    t_step = env.vif.cycle;
    set_power(Warm, 6.0);
    set_power(Frozen, 6.0);
    for (int b = 0; b < 30; b++) begin
      // The healthy sensor warms after two buckets, two codes per bucket for eight buckets
      if (b >= 2 && b < 10) env.therm[Warm].force_code = code_warm + 2 * (b - 1);
      for (int k = 0; k < 4; k++) begin
        env.wait_cycles(BucketCycles / 4);
        read_fault(f_warm, f_frozen);
        if (f_warm) warm_faults++;
        if (f_frozen && t_fault == 0) t_fault = env.vif.cycle;
      end
      if (b % 5 == 4)
        progress($sformatf(
                 "bucket %0d after the step: sensor %0d code %0d, %0d fault reads, %0d floor cycles; sensor %0d %s",
                 b + 1,
                 Warm,
                 env.therm[Warm].code,
                 warm_faults,
                 floor_warm,
                 Frozen,
                 (t_fault == 0) ? "healthy" : $sformatf("faulted %0d cycles after the step", t_fault - t_step)
                 ));
      // The frozen core returns to 1 W after 14 buckets
      if (b == 13) begin
        progress("core 13 back at 1 W, its sensor still frozen");
        set_power(Frozen, 1.0);
      end
    end
    check(warm_faults == 0 && floor_warm == 0, $sformatf(
          "sensor %0d faulted while it warmed: %0d fault reads, domain %0d at the floor for %0d cycles",
          Warm,
          warm_faults,
          Warm / 4,
          floor_warm
          ));

    // Check the frozen code faults after the programmed buckets and holds at 1 W
    check(t_fault != 0 && t_fault - t_step >= (StuckBuckets - 1) * BucketCycles &&
              t_fault - t_step <= (StuckBuckets + 1) * BucketCycles + 300, $sformatf(
          "sensor %0d fault %0d cycles after the step, expected between %0d and %0d",
          Frozen,
          (t_fault == 0) ? -1 : int'(t_fault - t_step),
          (StuckBuckets - 1) * BucketCycles,
          (StuckBuckets + 1) * BucketCycles + 300
          ));
    read_fault(f_warm, f_frozen);
    check(f_frozen && env.cg[Frozen/4].ratio_now == 8, $sformatf(
          "sensor %0d fault %0b, domain %0d at ratio %0d with the power back at 1 W and the code frozen",
          Frozen,
          f_frozen,
          Frozen / 4,
          env.cg[Frozen/4].ratio_now
          ));

    // A code change clears it
    progress("sensor 13 code changes");
    env.therm[Frozen].force_code = code_frozen + 3;
    env.wait_cycles(100);
    read_fault(f_warm, f_frozen);
    check(!f_frozen, $sformatf("sensor %0d still faulted 100 cycles after its code changed", Frozen));
    env.therm[Warm].force_code = -1;
    env.therm[Frozen].force_code = -1;
    watching = 1'b0;
    progress($sformatf(
             "sensor %0d: %0d fault reads while warming, sensor %0d faulted %0d cycles after the step, domain %0d at the floor for %0d cycles",
             Warm,
             warm_faults,
             Frozen,
             (t_fault == 0) ? -1 : int'(t_fault - t_step),
             Frozen / 4,
             floor_frozen
             ));
  endtask
endclass
