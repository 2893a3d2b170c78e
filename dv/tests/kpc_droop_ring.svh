// Plant ring of each stretch release step at full load

class kpc_droop_ring extends kpc_test_base;
  int unsigned full = 15;
  int unsigned current_delay = 4;
  int unsigned entry_cycles = 600;     // level 3 held until the plant rests at its slot count
  int unsigned tail = 600;             // cycles after the last step
  int unsigned holds[2] = '{1000, 64};  // a hold that lets each ring die out, then the reset value
  real         res_mhz[2] = '{20.0, 40.0};
  real         margin_mv = 1.0;        // level 1 entry below the full-load level in the droop step variant
  real         tolerance = 0.05;       // of the static step, measured ring against the plant's step response
  int          fails_margin = 0;
  int unsigned settle_limit = 4000;

  function new(kpc_env env);
    super.new(env, "kpc_droop_ring");
    env.add_droop_model();
  endfunction

  // Static level of a domain with every core at a slot count
  function real level_at(int unsigned d, int unsigned slots_per_core);
    real i_sum = 0.0;
    real ratio = real'(env.cg[d].ratio_now);
    for (int unsigned c = 4 * d; c < 4 * d + 4; c++)
      i_sum += env.core[c].i_leak + env.core[c].i_dyn_max * real'(slots_per_core) / 15.0 * ratio / 40.0;
    return env.vr[d].volts() - env.pdn[d].r_ohm * i_sum;
  endfunction

  // Peak overshoot of the plant's response to a current step, as a fraction of the static step
  function real overshoot(int unsigned d);
    real z = env.pdn[d].zeta;
    return $exp(-z * 3.14159265358979 / $sqrt(1.0 - z * z));
  endfunction

  function bit all_full();
    foreach (env.vif.core_out[c]) if (env.vif.core_out[c].dispatch != 4'd15) return 1'b0;
    return 1'b1;
  endfunction

  function int unsigned slots_at(int unsigned stretch);
    return kpc_core_model::dispatched(full, 4'd15, level_t'(stretch));
  endfunction

  // Level 3 on every core, then a release through the hold timer with the codes at no droop
  task automatic release_run(real mhz, int unsigned hold);
    longint unsigned t_free, t_stop;
    longint unsigned step_at[MaxDomains][3];
    int unsigned steps[MaxDomains];
    int unsigned stretch_now[MaxDomains];
    real v_min[MaxDomains][3];
    real v_pre[MaxDomains][3];
    int unsigned code_before[MaxDomains];
    bit pins_ok = 1'b1;

    foreach (env.pdn[d]) env.pdn[d].f_res_hz = mhz * 1.0e6;
    for (int d = 0; d < MaxDomains; d++) wr(dom_addr(d, DomHoldTime), hold);

    // Enter level 3 and let the plant settle at the stretched slot count
    foreach (env.det[c]) env.det[c].force_count = 0;
    env.wait_cycles(entry_cycles);
    foreach (env.vif.core_out[c])
      check(env.vif.core_out[c].stretch == 2'd3 && env.vif.core_out[c].dispatch == 4'd15,
            $sformatf("%0.0f MHz hold %0d: core %0d at stretch %0d dispatch %0d before the release, expected 3 and 15",
                      mhz, hold, c, env.vif.core_out[c].stretch, env.vif.core_out[c].dispatch));
    foreach (code_before[d]) begin
      code_before[d] = env.vr[d].code_now;
      steps[d] = 0;
      stretch_now[d] = 3;
    end

    // Release every request at once and follow the steps of each domain
    foreach (env.det[c]) env.det[c].force_count = 63;
    @(env.sampled);
    t_free = env.snap.cycle;
    t_stop = t_free + 3 * longint'(hold) + longint'(tail);
    while (env.snap.cycle < t_stop) begin
      @(env.sampled);
      foreach (env.pdn[d]) begin
        int unsigned s0 = int'(env.snap.core_out[4*d].stretch);
        real v = env.pdn[d].v_out;
        for (int unsigned c = 4 * d; c < 4 * d + 4; c++) begin
          if (env.snap.core_out[c].stretch != level_t'(s0)) begin
            if (pins_ok) error($sformatf("cycle %0d domain %0d: core %0d at stretch %0d, core %0d at %0d", env.snap.cycle,
                                         d, 4 * d, s0, c, env.snap.core_out[c].stretch));
            pins_ok = 1'b0;
          end
          if (env.snap.core_out[c].dispatch != 4'd15) begin
            if (pins_ok) error($sformatf("cycle %0d core %0d: dispatch %0d, the release must be the stretch alone",
                                         env.snap.cycle, c, env.snap.core_out[c].dispatch));
            pins_ok = 1'b0;
          end
        end

        // Record a step and the plant just before it
        if (s0 != stretch_now[d]) begin
          checks++;
          if (s0 + 1 != stretch_now[d] || steps[d] >= 3) begin
            error($sformatf("%0.0f MHz hold %0d: domain %0d stretch from %0d to %0d", mhz, hold, d, stretch_now[d], s0));
          end else begin
            step_at[d][steps[d]] = env.snap.cycle;
            v_min[d][steps[d]] = v;
            v_pre[d][steps[d]] = v;
            steps[d]++;
          end
          stretch_now[d] = s0;
        end
        if (steps[d] > 0 && v < v_min[d][steps[d]-1]) v_min[d][steps[d]-1] = v;
      end
    end

    // Release timing of the specification: one level per hold time, never a skip
    foreach (steps[d]) begin
      checks++;
      if (steps[d] != 3) begin
        error($sformatf("%0.0f MHz hold %0d: domain %0d made %0d release steps, expected 3", mhz, hold, d, steps[d]));
        continue;
      end
      for (int k = 1; k < 3; k++) begin
        checks++;
        if (step_at[d][k] - step_at[d][k-1] != longint'(hold))
          error($sformatf("%0.0f MHz hold %0d: domain %0d steps %0d and %0d are %0d cycles apart, expected %0d", mhz, hold,
                          d, k, k + 1, step_at[d][k] - step_at[d][k-1], hold));
      end
      if (d == 0) progress($sformatf("%0.0f MHz hold %0d: first step %0d cycles after the codes rose, then %0d and %0d",
                                     mhz, hold, step_at[d][0] - t_free, step_at[d][1] - step_at[d][0],
                                     step_at[d][2] - step_at[d][1]));
      checks++;
      if (step_at[d][0] - t_free < longint'(hold) || step_at[d][0] - t_free > longint'(hold) + 4)
        error($sformatf("%0.0f MHz hold %0d: domain %0d first step %0d cycles after the codes rose, expected %0d to %0d",
                        mhz, hold, d, step_at[d][0] - t_free, hold, hold + 4));
      checks++;
      if (env.vr[d].code_now != int'(code_before[d]))
        error($sformatf("domain %0d: regulator code moved from %0d to %0d, no static level can be formed", d,
                        code_before[d], env.vr[d].code_now));
    end
    report_steps(mhz, hold, steps, v_pre, v_min);
  endtask

  // Ring of each step against the new static level, the full-load level and the plant's step response
  function void report_steps(real mhz, int unsigned hold, int unsigned steps[MaxDomains], real v_pre[MaxDomains][3],
                             real v_min[MaxDomains][3]);
    for (int k = 0; k < 3; k++) begin
      real ring_lo = 1.0e9, ring_hi = -1.0e9, full_worst = -1.0e9, rest_worst = 0.0;
      real dv = 0.0, expect_ring = 0.0;
      int unsigned from = 3 - k;
      foreach (steps[d]) begin
        real v_new, v_old, ring, below_full, rest;
        if (steps[d] != 3) continue;
        v_old = level_at(d, slots_at(from));
        v_new = level_at(d, slots_at(from - 1));
        dv = v_old - v_new;
        expect_ring = overshoot(d) * dv;
        ring = v_new - v_min[d][k];
        below_full = level_at(d, full) - v_min[d][k];
        rest = v_pre[d][k] - v_old;
        if (rest < 0.0) rest = -rest;
        if (ring < ring_lo) ring_lo = ring;
        if (ring > ring_hi) ring_hi = ring;
        if (below_full > full_worst) full_worst = below_full;
        if (rest > rest_worst) rest_worst = rest;

        // A plant at rest answers a one-cycle step of the whole domain with its step response
        if (hold == holds[0]) begin
          checks++;
          if (ring - expect_ring > tolerance * dv || expect_ring - ring > tolerance * dv)
            error($sformatf("%0.0f MHz: domain %0d step %0d to %0d rings %0.3f mV, the plant's step response gives %0.3f mV",
                            mhz, d, from, from - 1, 1000.0 * ring, 1000.0 * expect_ring));
        end
      end
      progress($sformatf("FIGURE %0.0f MHz hold %0d: stretch %0d to %0d, %0d to %0d slots per core, static step %0.2f mV, ring %0.2f to %0.2f mV below the new level (step response %0.2f mV), lowest point %0.2f mV %s the full-load level (margin %0.2f mV), plant %0.3f mV off rest before the step",
                         mhz, hold, from, from - 1, slots_at(from), slots_at(from - 1), 1000.0 * dv, 1000.0 * ring_lo,
                         1000.0 * ring_hi, 1000.0 * expect_ring, (full_worst < 0.0) ? -1000.0 * full_worst : 1000.0 * full_worst,
                         (full_worst < 0.0) ? "above" : "below", margin_mv, 1000.0 * rest_worst));
      if (full_worst > 1.0e-3 * margin_mv) fails_margin++;
    end
  endfunction

  virtual task run();
    foreach (env.core[c]) env.core[c].use_slots(full, current_delay);
    foreach (env.det[c]) env.det[c].force_count = 63;
    start();
    short_timebase(200, 20);
    wr(RegIdleThr, 0);
    wr(RegCtrl, 32'h1 << CtrlDroopEn);

    // Wait for the wake ramps of reset to reach full dispatch
    for (int n = 0; n < int'(settle_limit) && !all_full(); n++) env.wait_cycles(1);
    check(all_full(), $sformatf("dispatch still below 15 %0d cycles after setup", settle_limit));
    env.wait_cycles(200);
    progress($sformatf("every core at %0d slots, current %0d cycles behind, droop path at its reset settings",
                       full, current_delay));
    foreach (res_mhz[i]) foreach (holds[j]) release_run(res_mhz[i], holds[j]);
    progress($sformatf("%0d of %0d release steps ring below the full-load level by more than %0.2f mV", fails_margin,
                       3 * $size(res_mhz) * $size(holds), margin_mv));
    env.flush();
    check(env.droop.release_steps > 0, "the droop reference model saw no release step");
  endtask
endclass
