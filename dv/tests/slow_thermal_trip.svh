// Thermal RC plant to trip, floor state, warn ceiling and hysteresis

class slow_thermal_trip extends slow_test_base;
  int unsigned dom = 2;
  int unsigned warn_thr = 1850;
  int unsigned trip_thr = 1950;
  int unsigned hyst = 16;
  int unsigned lock = 80;
  int unsigned period_cycles = 40000;  // one control period at the reset timebase

  // Sensor flags modelled from the codes at the pins
  bit warn[4], trip[4];
  bit dom_warn = 1'b0, dom_trip = 1'b0;
  longint unsigned warn_clear_last = 0, trip_clear_last = 0;
  longint unsigned trip_set_first = 0;
  longint unsigned launches = 0, launches_checked = 0;
  bit creq_prev = 1'b0;

  function new(kpc_env env);
    super.new(env, "slow_thermal_trip");
  endfunction

  task automatic watch_sensors();
    foreach (warn[i]) begin
      warn[i] = 1'b0;
      trip[i] = 1'b0;
    end
    forever begin
      @(posedge env.vif.clk);
      dom_warn = 1'b0;
      dom_trip = 1'b0;
      foreach (warn[i]) begin
        int unsigned x = env.vif.sensor[4*dom+i];
        if (x >= warn_thr) warn[i] = 1'b1;
        else if (x + hyst < warn_thr) warn[i] = 1'b0;
        if (x >= trip_thr) trip[i] = 1'b1;
        else if (x + hyst < trip_thr) trip[i] = 1'b0;
        dom_warn |= warn[i];
        dom_trip |= trip[i];
      end
      if (!dom_warn) warn_clear_last = env.vif.cycle;
      if (!dom_trip) trip_clear_last = env.vif.cycle;
      if (dom_trip && trip_set_first == 0) trip_set_first = env.vif.cycle;
    end
  endtask

  // Clock launches of the heated domain against the modelled flags
  task automatic watch_launches();
    forever begin
      @(negedge env.vif.clk);
      if (env.vif.cg_req[dom].req && !creq_prev) begin
        int unsigned x = env.vif.cg_req[dom].ratio;
        longint unsigned t = env.vif.cycle;
        launches++;
        // Flags held for a whole screening round must be seen by the sequencer
        if (t > 40 && trip_clear_last < t - 40) begin
          launches_checked++;
          check(x == 8, $sformatf(
                "cycle %0d: clock launch to %0d while trip held since cycle %0d",
                t,
                x,
                trip_clear_last + 1
                ));
        end else if (t > 40 && warn_clear_last < t - 40) begin
          launches_checked++;
          check(x <= 16, $sformatf(
                "cycle %0d: clock launch to %0d above the ceiling 16 while warn held since cycle %0d",
                t,
                x,
                warn_clear_last + 1
                ));
        end
      end
      creq_prev = env.vif.cg_req[dom].req;
    end
  endtask

  virtual task run();
    int unsigned target[MaxDomains];
    logic [31:0] v;
    longint unsigned t0, t_floor = 0;
    int unsigned bound;

    progress("reset, thresholds of domain 2 at warn 1850 and trip 1950, wake level 15");
    start();
    wr(RegDispatchLevels, (4 << 8) | 15);
    for (int s = 4 * dom; s < 4 * dom + 4; s++) begin
      wr(sensor_addr(s), (trip_thr << 16) | warn_thr);
      env.therm[s].tau_cycles = 4000.0;
    end
    foreach (env.cg[d]) env.cg[d].lock_cycles = lock;
    fork
      watch_sensors();
      watch_launches();
    join_none
    enable_dvfs();
    foreach (target[d]) target[d] = KpcDefaultCfg.BootRatio;
    wait_settled(target, 20000, "every domain at the boot ratio");

    // Heat domain 2
    progress($sformatf(
             "full activity on domain 2, sensor %0d at code %0d", 4 * dom, env.therm[4*dom].code));
    env.set_activity(4 * dom, 4 * dom + 3, 1.0);
    t0 = env.vif.cycle;
    while (!dom_warn && env.vif.cycle - t0 < 200000) env.wait_cycles(10);
    check(dom_warn, "domain 2 never reached the warn threshold");
    progress("warn threshold crossed, expecting the ceiling ratio 16");
    target[dom] = 16;
    wait_settled(target, 35 + 2 * lock + 2000, "domain 2 at the thermal ceiling 16");
    rd(RegSensorWarn, v);
    check(v[4*dom+:4] != 0, $sformatf("SENSOR_WARN 0x%08h without a domain 2 bit", v));

    while (trip_set_first == 0 && env.vif.cycle - t0 < 400000) env.wait_cycles(1);
    check(trip_set_first != 0, "domain 2 never reached the trip threshold");
    progress($sformatf(
             "trip threshold crossed at cycle %0d, expecting the floor ratio 8", trip_set_first));
    while (env.cg[dom].ratio_now != 8 && env.vif.cycle - trip_set_first < period_cycles + 100)
      env.wait_cycles(1);
    t_floor = env.vif.cycle;
    bound   = 35 + 2 * lock + 8;
    check(env.cg[dom].ratio_now == 8, "domain 2 never reached the floor ratio");
    check(t_floor - trip_set_first <= period_cycles, $sformatf(
          "floor reached %0d cycles after the trip, one control period is %0d",
          t_floor - trip_set_first,
          period_cycles
          ));
    check(t_floor - trip_set_first <= bound, $sformatf(
          "floor reached %0d cycles after the trip, detection plus two lock times is %0d",
          t_floor - trip_set_first,
          bound
          ));
    progress($sformatf(
             "floor ratio reached %0d cycles after the trip (control period %0d, detection plus two lock times %0d)",
             t_floor - trip_set_first,
             period_cycles,
             bound
             ));
    rd(RegSensorTrip, v);
    check(v[4*dom+:4] != 0, $sformatf("SENSOR_TRIP 0x%08h without a domain 2 bit", v));
    rd(RegIrqStatus, v);
    check(v[IrqWarn] && v[IrqTrip], $sformatf("IRQ_STATUS 0x%03h without warn and trip", v));

    // Cool down and check the hysteresis band
    progress("activity 0.3 on domain 2, cooling through the trip hysteresis band");
    env.set_activity(4 * dom, 4 * dom + 3, 0.3);
    begin
      bit in_band = 1'b0;
      longint unsigned t1 = env.vif.cycle;
      while (!in_band && env.vif.cycle - t1 < 200000) begin
        env.wait_cycles(1);
        in_band = 1'b1;
        for (int i = 0; i < 4; i++) begin
          int unsigned x = env.vif.sensor[4*dom+i];
          if (!(x < trip_thr && x + hyst >= trip_thr + 4)) in_band = 1'b0;
        end
      end
      check(in_band, "sensors never all inside the trip hysteresis band");
      env.wait_cycles(40);
      rd(RegSensorTrip, v);
      check(v[4*dom+:4] != 0, $sformatf(
            "trip released inside the hysteresis band (SENSOR_TRIP 0x%08h, codes %0d %0d %0d %0d)",
            v,
            env.vif.sensor[8],
            env.vif.sensor[9],
            env.vif.sensor[10],
            env.vif.sensor[11]
            ));
      check(env.cg[dom].ratio_now == 8, $sformatf(
            "domain 2 left the floor inside the hysteresis band (ratio %0d)", env.cg[dom].ratio_now
            ));
      progress("trip held inside the hysteresis band");
    end
    while (dom_trip) env.wait_cycles(10);
    progress("trip released by hysteresis, expecting the ceiling 16 under warn");
    if (dom_warn) begin
      target[dom] = 16;
      wait_settled(target, 35 + 2 * lock + 2000, "domain 2 back at the ceiling 16");
    end
    while (dom_warn) env.wait_cycles(10);
    progress("warn released, expecting the PI request 20");
    target[dom] = 20;
    wait_settled(target, 35 + 2 * lock + 2000, "domain 2 back at the PI request 20");
    rd(RegSensorWarn, v);
    check(v[4*dom+:4] == 0, $sformatf("SENSOR_WARN 0x%08h still set after cooling", v));
    env.flush();
    check(launches_checked >= 2, $sformatf(
          "only %0d clock launches checked against held flags", launches_checked));
    progress(
        $sformatf(
        "%0d clock launches of domain 2, %0d checked against held flags", launches, launches_checked
        ));
  endtask
endclass
