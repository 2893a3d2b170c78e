// Healthy sensor under flat power after a range glitch

class slow_hang_leak_fault extends slow_test_base;
  localparam int unsigned StuckBuckets = 10;
  localparam int unsigned StuckDelta = 16'h800;  // 2 W
  localparam int unsigned BucketCycles = 1000;  // 5 windows of 200 cycles
  localparam int unsigned Glitch = 5;  // sensor with the range glitch
  localparam int unsigned Control = 9;  // sensor of a domain without a glitch
  localparam int unsigned RunRatio = 20;
  localparam int unsigned FloorRatio = 8;

  // Leakage per temperature point in 2^-10 W, every voltage point alike
  int unsigned leak_w[8] = '{102, 154, 205, 307, 512, 819, 1434, 3072};

  function new(kpc_env env);
    super.new(env, "slow_hang_leak_fault");
  endfunction

  task automatic read_fault(output bit glitch, output bit control);
    logic [31:0] f;
    rd(RegSensorFault, f);
    glitch  = f[Glitch];
    control = f[Control];
  endtask

  // Put every sensor at the steady temperature of its core's present power
  function void settle_thermal();
    foreach (env.therm[s])
    env.therm[s].temp_c = env.therm[s].amb_c + env.therm[s].rth_c_per_w * env.core[s].power_w;
  endfunction

  task automatic wait_ratio(int unsigned d, int unsigned ratio, int unsigned timeout, string what);
    int unsigned waited = 0;
    while (env.cg[d].ratio_now != ratio && waited < timeout) begin
      env.wait_cycles(10);
      waited += 10;
    end
    check(env.cg[d].ratio_now == ratio, $sformatf(
          "domain %0d at ratio %0d %s, expected %0d", d, env.cg[d].ratio_now, what, ratio));
  endtask

  virtual task run();
    bit f_glitch, f_control;
    int unsigned code_glitch;
    int unsigned false_faults = 0;
    longint unsigned t_first = 0, t_clear;

    progress(
        "reset, 200-cycle windows, 20-window periods, 5-window buckets; stuck rule 10 buckets and 2 W");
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

    // Leakage rises with temperature, 0.4 W near 50 C and 3 W at the top point
    progress("leakage table 0.1 W to 3 W over the eight temperature points");
    for (int v = 0; v < int'(LeakVPoints); v++)
      for (int t = 0; t < int'(LeakTPoints); t++) wr(leak_addr(v, t), leak_w[t]);

    // Every core draws 1 W of dynamic power at ratio 20, in proportion to its ratio
    foreach (env.core[c]) env.core[c].set_direct(1.0, env.evt_window, RunRatio);
    enable_dvfs();
    wait_periods(1);
    wait_ratio(Glitch / 4, RunRatio, 20000, "after the enable");

    // PROCHOT takes every domain to its floor, where the sensors settle
    progress("PROCHOT asserted, every domain to its floor");
    env.platform.set_prochot(1'b1, 300);
    wait_ratio(Glitch / 4, FloorRatio, 20000, "under PROCHOT");
    wait_ratio(Control / 4, FloorRatio, 20000, "under PROCHOT");
    settle_thermal();
    env.wait_cycles(3 * BucketCycles);
    read_fault(f_glitch, f_control);
    check(!f_glitch && !f_control, "a sensor faulted in thermal steady state");
    code_glitch = env.therm[Glitch].code;
    progress($sformatf(
             "sensor %0d steady at code %0d, core %0d at %.2f W",
             Glitch,
             code_glitch,
             Glitch,
             env.core[Glitch].power_w
             ));

    // One out-of-range reading of three windows, then the code it had
    progress($sformatf("sensor %0d reads code 0, below SENSOR_RANGE.MIN, for 600 cycles", Glitch));
    env.therm[Glitch].force_code = 0;
    env.wait_cycles(600);
    read_fault(f_glitch, f_control);
    check(f_glitch, $sformatf("sensor %0d not faulted while out of range", Glitch));
    env.therm[Glitch].force_code = -1;
    env.wait_cycles(100);
    t_clear = env.vif.cycle;

    // Flat code under flat power is a steady state, so no fault may follow
    for (int b = 0; b < 20; b++) begin
      for (int k = 0; k < 4; k++) begin
        env.wait_cycles(BucketCycles / 4);
        read_fault(f_glitch, f_control);
        if (f_glitch) begin
          false_faults++;
          if (t_first == 0) t_first = env.vif.cycle;
        end
      end
      if (b % 5 == 4)
        progress($sformatf(
                 "bucket %0d after the glitch: sensor %0d code %0d, core %0.2f W, %0d fault reads%s",
                 b + 1,
                 Glitch,
                 env.therm[Glitch].code,
                 env.core[Glitch].power_w,
                 false_faults,
                 (t_first == 0) ? "" : $sformatf(
                     ", first %0d cycles after the range fault cleared", t_first - t_clear
                 )
                 ));
    end
    check(env.therm[Glitch].code == code_glitch, $sformatf(
          "sensor %0d code moved from %0d to %0d, the case needs it flat",
          Glitch,
          code_glitch,
          env.therm[Glitch].code
          ));
    check(false_faults == 0, $sformatf(
          "sensor %0d faulted %0d times under a flat code and flat power after its range fault cleared",
          Glitch,
          false_faults
          ));

    // Releasing PROCHOT must return both domains to the running ratio
    progress("PROCHOT released");
    env.platform.set_prochot(1'b0, 300);
    wait_ratio(Control / 4, RunRatio, 20000, "after PROCHOT");
    for (int b = 0; b < 20; b++) begin
      env.wait_cycles(BucketCycles);
      if (b % 5 == 4)
        progress($sformatf(
                 "bucket %0d after PROCHOT: domain %0d at ratio %0d, domain %0d at ratio %0d, sensor %0d code %0d",
                 b + 1,
                 Glitch / 4,
                 env.cg[Glitch/4].ratio_now,
                 Control / 4,
                 env.cg[Control/4].ratio_now,
                 Glitch,
                 env.therm[Glitch].code
                 ));
    end
    read_fault(f_glitch, f_control);
    check(!f_glitch && env.cg[Glitch/4].ratio_now == RunRatio, $sformatf(
          "domain %0d at ratio %0d with sensor %0d fault %0b 20 buckets after PROCHOT, the healthy sensor holds it at the floor",
          Glitch / 4,
          env.cg[Glitch/4].ratio_now,
          Glitch,
          f_glitch
          ));
    check(!f_control && env.cg[Control/4].ratio_now == RunRatio, $sformatf(
          "control domain %0d at ratio %0d 20 buckets after PROCHOT",
          Control / 4,
          env.cg[Control/4].ratio_now
          ));
  endtask
endclass
