// Out-of-range and stuck sensors are flagged and treated as hot

class slow_stuck_sensor extends slow_test_base;
  slow_est_model est;
  int unsigned lock = 60;
  int unsigned bucket_cycles = 1000;  // 5 windows of 200 cycles
  int unsigned stuck_buckets = 3;
  int unsigned stuck_delta = 16'h100;

  function new(kpc_env env);
    super.new(env, "slow_stuck_sensor");
    est = new(env);
  endfunction

  // Wait for a domain ratio with a bound, return the cycles taken
  task automatic expect_ratio(int unsigned d, int unsigned ratio, longint unsigned t_from,
                              int unsigned bound, string what);
    while (!(env.cg[d].ratio_now == int'(ratio) && !env.cg[d].in_transition) && env.vif.cycle - t_from <= bound + 1000)
      env.wait_cycles(1);
    check(env.cg[d].ratio_now == int'(ratio) && env.vif.cycle - t_from <= bound, $sformatf(
          "%s: domain %0d at ratio %0d %0d cycles after the event, expected %0d within %0d",
          what,
          d,
          env.cg[d].ratio_now,
          env.vif.cycle - t_from,
          ratio,
          bound
          ));
    progress($sformatf(
             "%s: domain %0d at ratio %0d after %0d cycles (bound %0d)",
             what,
             d,
             ratio,
             env.vif.cycle - t_from,
             bound
             ));
  endtask

  task automatic expect_flags(int unsigned s, bit fault, bit hot, string what);
    logic [31:0] f, w, t;
    rd(RegSensorFault, f);
    rd(RegSensorWarn, w);
    rd(RegSensorTrip, t);
    check(f[s] == fault && w[s] == hot && t[s] == hot, $sformatf(
          "%s: sensor %0d fault %0b warn %0b trip %0b, expected fault %0b warn and trip %0b",
          what,
          s,
          f[s],
          w[s],
          t[s],
          fault,
          hot
          ));
  endtask

  virtual task run();
    int unsigned target[MaxDomains];
    logic [31:0] v;
    longint unsigned t0;
    int unsigned floor_bound = 36 + 2 * lock + 8;

    progress(
        "reset, timebase of 200-cycle windows and 5-window buckets, stuck rule 3 buckets and 0.25 W");
    start();
    fork
      est.run();
    join_none
    wr(RegWindowCycles, 200);
    wr(RegPeriodWindows, 20);
    wr(RegBucketWindows, 5);
    wr(RegStuck, (stuck_delta << 16) | stuck_buckets);
    wr(RegDispatchLevels, (4 << 8) | 15);
    set_weights(est, 1024, 10);
    wr(sensor_addr(25), 32'h8000_0000 | (32'hE00 << 16) | 32'hC00);
    foreach (env.cg[d]) env.cg[d].lock_cycles = lock;
    env.evt_window = 200;
    enable_dvfs();
    foreach (target[d]) target[d] = KpcDefaultCfg.BootRatio;
    wait_settled(target, 20000, "every domain at the boot ratio");
    expect_flags(5, 0, 0, "before the faults");

    // Out of range low, then high, then back in range
    progress("sensor 5 below the valid range");
    t0 = env.vif.cycle;
    env.therm[5].force_code = 0;
    expect_ratio(1, 8, t0, floor_bound, "sensor 5 at code 0");
    expect_flags(5, 1, 1, "sensor 5 at code 0");
    rd(RegIrqStatus, v);
    check(v[IrqFault], "IRQ_STATUS.FAULT not set by an out-of-range sensor");
    progress("sensor 5 above the valid range");
    env.therm[5].force_code = 12'hFFF;
    env.wait_cycles(100);
    expect_flags(5, 1, 1, "sensor 5 at code 0xFFF");
    check(env.cg[1].ratio_now == 8, "domain 1 left the floor with sensor 5 above the range");
    progress("sensor 5 back in range");
    t0 = env.vif.cycle;
    env.therm[5].force_code = -1;
    expect_ratio(1, 20, t0, 36 + 2 * lock + 1000, "sensor 5 in range again");
    expect_flags(5, 0, 0, "sensor 5 in range again");

    // Wait for the short timebase before the stuck rule
    progress("waiting for the short timebase to load");
    wait_periods(1);
    env.wait_cycles(200);

    // Stuck codes: power moved, power flat, masked
    progress("sensors 13, 17 and 25 frozen; power of core 13 and 25 moves, core 17 stays flat");
    t0 = env.vif.cycle;
    // Step each code once so that its age starts now, then hold it
    foreach (env.therm[s])
      if (s == 13 || s == 17 || s == 25) env.therm[s].force_code = env.therm[s].code + 1;
    env.wait_cycles(300);
    env.core[13].set_activity(1.0);
    env.core[25].set_activity(1.0);
    env.wait_cycles((stuck_buckets - 1) * bucket_cycles - 500);
    expect_flags(13, 0, 0, "sensor 13 frozen for less than the stuck count");
    while (env.cg[3].ratio_now != 8 && env.vif.cycle - t0 < (stuck_buckets + 2) * bucket_cycles + floor_bound)
      env.wait_cycles(1);
    check(env.cg[3].ratio_now == 8, $sformatf(
          "domain 3 not at the floor %0d cycles after sensor 13 froze under moving power (ratio %0d)",
          env.vif.cycle - t0,
          env.cg[3].ratio_now
          ));
    progress(
        $sformatf(
        "stuck sensor 13 forced domain 3 to the floor %0d cycles after it froze", env.vif.cycle - t0
        ));
    expect_flags(13, 1, 1, "sensor 13 stuck under moving power");
    env.wait_cycles(4 * bucket_cycles);
    expect_flags(17, 0, 0, "sensor 17 frozen under flat power");
    expect_flags(25, 0, 0, "sensor 25 masked");
    check(env.cg[4].ratio_now == 20 && env.cg[6].ratio_now == 20, $sformatf(
          "domains 4 and 6 at ratios %0d and %0d, expected 20",
          env.cg[4].ratio_now,
          env.cg[6].ratio_now
          ));

    // Turning the rule off clears the stuck state of a still frozen sensor
    progress("stuck rule off, sensor 13 still frozen");
    t0 = env.vif.cycle;
    wr(RegStuck, stuck_delta << 16);
    expect_ratio(3, 20, t0, 36 + 2 * lock + 1000, "stuck rule off");
    expect_flags(13, 0, 0, "stuck rule off");
    env.wait_cycles(2 * bucket_cycles);
    expect_flags(13, 0, 0, "stuck rule off for two buckets");
    check(env.cg[3].ratio_now == 20, $sformatf(
          "domain 3 at ratio %0d two buckets after the stuck rule was turned off, expected 20",
          env.cg[3].ratio_now
          ));

    // Turning it on again starts a full count from the write
    progress("stuck rule on again, sensor 13 still frozen");
    t0 = env.vif.cycle;
    wr(RegStuck, (stuck_delta << 16) | stuck_buckets);
    env.wait_cycles((stuck_buckets - 1) * bucket_cycles - 500);
    expect_flags(13, 0, 0, "sensor 13 frozen for less than the stuck count after the rule came on");
    while (env.cg[3].ratio_now != 8 && env.vif.cycle - t0 < (stuck_buckets + 2) * bucket_cycles + floor_bound)
      env.wait_cycles(1);
    check(env.cg[3].ratio_now == 8, $sformatf(
          "domain 3 not at the floor %0d cycles after the stuck rule came on again (ratio %0d)",
          env.vif.cycle - t0,
          env.cg[3].ratio_now
          ));
    expect_flags(13, 1, 1, "sensor 13 stuck again");
    progress($sformatf("sensor 13 stuck again %0d cycles after the rule came on", env.vif.cycle - t0
             ));

    // A code change clears the stuck state
    progress("sensor 13 moves again");
    t0 = env.vif.cycle;
    env.therm[13].force_code = env.therm[13].code + 3;
    expect_ratio(3, 20, t0, 36 + 2 * lock + 1000, "sensor 13 moving again");
    expect_flags(13, 0, 0, "sensor 13 moving again");
    env.therm[13].force_code = -1;
    env.therm[17].force_code = -1;
    env.therm[25].force_code = -1;
    env.wait_cycles(500);
  endtask
endclass
