// Thermal screening every cycle

`include "ind_common.svh"
`include "ind_therm_model.svh"

class ind_therm_screen extends ind_test_base;
  ind_therm_model therm;
  bit walking = 1'b0;
  bit frozen[32];
  int unsigned centre[32];
  int unsigned prochot_pulses = 0;
  bit prochot_on = 1'b0;
  int unsigned flag_reads = 0;

  function new(kpc_env env);
    super.new(env, "ind_therm_screen");
    therm = new(env.reg_ref);
    therm.cap = cap;
    env.add_ref_model(therm);
  endfunction

  // Random walk of every sensor code that is not frozen, with jumps out of range
  task automatic walk_codes();
    foreach (env.therm[s]) env.therm[s].force_code = centre[s];
    forever begin
      @(negedge env.vif.clk);
      if (!walking) continue;
      for (int k = 0; k < 4; k++) begin
        int unsigned s = $urandom_range(0, 31);
        int code = env.therm[s].force_code;
        if (frozen[s]) continue;
        case ($urandom_range(0, 99))
          0: code = 0;
          1: code = 4095;
          2, 3, 4: code = int'(centre[s]) + $urandom_range(0, 160) - 80;
          default: code = code + $urandom_range(0, 24) - 12;
        endcase
        if (code < 0) code = 0;
        if (code > 4095) code = 4095;
        env.therm[s].force_code = code;
      end
    end
  endtask

  // PROCHOT pulses of 1 to 8 cycles and longer assertions, placed between the edges
  task automatic pulse_prochot();
    forever begin
      int unsigned width = ($urandom_range(0, 3) == 0) ? $urandom_range(9, 300) : $urandom_range(1, 8);
      env.wait_cycles($urandom_range(10, 400));
      if (!prochot_on) continue;
      // Keep clear of the rising edge 1,250 ps after the falling one
      @(negedge env.vif.clk);
      #($urandom_range(10, 1240) + ($urandom_range(0, 1) ? 1250 : 0));
      env.vif.prochot_n = 1'b0;
      #(2500 * width);
      env.vif.prochot_n = 1'b1;
      prochot_pulses++;
    end
  endtask

  // Thresholds of one sensor around its walk centre, some of them unusual
  task automatic program_sensor(int unsigned s);
    int unsigned w = centre[s] + $urandom_range(0, 80) - 40;
    int unsigned t = w + $urandom_range(0, 120) - 30;
    bit mask = ($urandom_range(0, 7) == 0);
    case ($urandom_range(0, 19))
      0: w = 0;
      1: t = 0;
      2: t = 5;
      default: ;
    endcase
    wr(sensor_addr(s), {mask, 3'b0, 12'(t), 4'b0, 12'(w)});
  endtask

  // Compare SENSOR_WARN, SENSOR_TRIP, SENSOR_FAULT and STATUS.PROCHOT with the model
  task automatic check_flag_regs();
    logic [15:0] addr[4] = '{RegSensorWarn, RegSensorTrip, RegSensorFault, RegStatus};
    foreach (addr[k]) begin
      logic [31:0] v;
      ind_therm_model::flag_view_t m;
      longint unsigned at;
      rd(addr[k], v);
      at = env.axi.last_read.hs_cycle + 1;
      env.flush();
      if (!therm.flags_at(at, m)) begin
        error($sformatf("no model flags for cycle %0d", at));
        continue;
      end
      case (k)
        0: check(v == m.warn, $sformatf("SENSOR_WARN 0x%08h sampled in cycle %0d, model 0x%08h", v, at, m.warn));
        1: check(v == m.trip, $sformatf("SENSOR_TRIP 0x%08h sampled in cycle %0d, model 0x%08h", v, at, m.trip));
        2: check(v == m.fault, $sformatf("SENSOR_FAULT 0x%08h sampled in cycle %0d, model 0x%08h", v, at, m.fault));
        default: check(v[StatusProchot] == m.prochot, $sformatf("STATUS.PROCHOT %0b sampled in cycle %0d, model %0b",
                                                                v[StatusProchot], at, m.prochot));
      endcase
      flag_reads++;
    end
  endtask

  task automatic run_for(int unsigned cycles, string what);
    longint unsigned t_end = env.vif.cycle + cycles;
    while (env.vif.cycle < t_end) begin
      env.wait_cycles($urandom_range(200, 900));
      check_flag_regs();
    end
    env.flush();
    progress($sformatf("%s: %0d screenings, warn sets %0d, trip sets %0d, range faults %0d, stuck %0d, PROCHOT rises %0d, %0d errors",
                       what, therm.screenings, therm.warn_sets, therm.trip_sets, therm.oor_sets, therm.stuck_sets,
                       therm.prochot_rises, therm.errors));
  endtask

  virtual task run();
    int unsigned rounds = 6;
    void'($value$plusargs("ROUNDS=%d", rounds));
    foreach (centre[s]) begin
      centre[s] = $urandom_range(800, 3400);
      frozen[s] = 1'b0;
    end
    progress("reset, 200-cycle windows and buckets of one window from the first boundary");
    ind_start();
    fork
      walk_codes();
      pulse_prochot();
    join_none
    wr(RegPeriodWindows, 20);
    wr(RegWindowCycles, 200);
    wr(RegBucketWindows, 1);
    env.evt_window = 200;
    set_weights(null, 1024, 10);
    foreach (env.core[c]) env.core[c].set_direct(1.0, 200);
    walking = 1'b1;
    prochot_on = 1'b1;

    // Thresholds, masks, hysteresis and range while the codes walk
    for (int k = 0; k < int'(rounds); k++) begin
      wr(RegThermHyst, (k == 2) ? 0 : $urandom_range(1, 64));
      wr(RegSensorRange, {4'h0, 12'($urandom_range(3800, 4094)), 4'h0, 12'($urandom_range(1, 300))});
      for (int s = 0; s < 32; s++) program_sensor(s);
      run_for(4000, $sformatf("round %0d", k));
    end

    // Stuck rule: frozen codes under moving and flat power, the short buckets now in force
    progress("stuck rule: 3 buckets and 0.5 W, sensors 0 to 15 frozen, cores 0 to 7 step their power");
    while (env.reg_ref.win != 200) env.wait_cycles(200);
    wr(RegStuck, (32'h200 << 16) | 3);
    wr(RegSensorRange, 32'h0FFE_0001);
    for (int s = 0; s < 16; s++) frozen[s] = 1'b1;
    for (int r = 0; r < 8; r++) begin
      for (int c = 0; c < 8; c++) env.core[c].set_direct(0.2 + 0.6 * real'($urandom_range(0, 10)), 200);
      if (r % 2 == 1)
        for (int s = 0; s < 16; s += 3) env.therm[s].force_code = env.therm[s].force_code + 1;
      run_for(1500, $sformatf("stuck round %0d", r));
    end

    // Turn the rule off with stuck sensors, then on again while they stay frozen
    begin
      longint unsigned n = therm.stuck_off_clears;
      progress("stuck rule off and on again, sensors 0 to 15 still frozen");
      wr(RegStuck, (32'h200 << 16) | 0);
      run_for(1000, "stuck rule off");
      check(therm.stuck_off_clears > n, "no stuck fault was set when the rule was turned off");
      wr(RegStuck, (32'h200 << 16) | 3);
      for (int r = 0; r < 2; r++) begin
        for (int c = 0; c < 8; c++) env.core[c].set_direct(0.2 + 0.6 * real'($urandom_range(0, 10)), 200);
        run_for(1500, $sformatf("stuck rule on again, round %0d", r));
      end
    end
    for (int s = 0; s < 16; s++) frozen[s] = 1'b0;
    run_for(1000, "sensors moving again");

    // Stuck buckets of 0 turn the rule off
    begin
      longint unsigned n = therm.stuck_sets;
      wr(RegStuck, (32'h200 << 16) | 0);
      for (int s = 0; s < 16; s++) frozen[s] = 1'b1;
      for (int r = 0; r < 3; r++) begin
        for (int c = 0; c < 8; c++) env.core[c].set_direct(0.2 + 0.6 * real'($urandom_range(0, 10)), 200);
        run_for(1500, $sformatf("stuck rule off, round %0d", r));
      end
      check(therm.stuck_sets == n, $sformatf("%0d stuck faults with the rule off", therm.stuck_sets - n));
      for (int s = 0; s < 16; s++) frozen[s] = 1'b0;
    end

    // Reset in the middle of the activity
    progress("reset during the walk and PROCHOT pulses");
    env.reset_dut(3);
    env.wait_release();
    run_for(3000, "after the reset");
    walking = 1'b0;
    prochot_on = 1'b0;
    env.wait_cycles(400);
    env.flush();

    check(therm.warn_sets >= 50 && therm.trip_sets >= 50, "threshold rules exercised too little");
    check(therm.band_holds >= 50, $sformatf("only %0d screenings held a flag in the hysteresis band",
                                            therm.band_holds));
    check(therm.oor_sets >= 20, $sformatf("only %0d out-of-range faults", therm.oor_sets));
    check(therm.stuck_sets >= 4, $sformatf("only %0d stuck faults", therm.stuck_sets));
    check(therm.prochot_rises >= 5 && therm.prochot_falls >= 5, "PROCHOT filter exercised too little");
    check(therm.masked_screens >= 100, "masked sensors exercised too little");
    progress($sformatf("%0d PROCHOT pulses, %0d flag register reads", prochot_pulses, flag_reads));
    span_report();
  endtask
endclass
