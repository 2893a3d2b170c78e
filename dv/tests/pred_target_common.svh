// Droop prediction target helpers

`ifndef PRED_TARGET_COMMON_SVH
`define PRED_TARGET_COMMON_SVH

// Result of one load step on the PDN plant
typedef struct {
  string           name;
  real             v_pre[MaxDomains];      // mean of the quiet cycles before the traffic, volts
  real             v_min[MaxDomains];      // lowest in the window
  real             v_settle[MaxDomains];   // plant level at the final load, v_reg - R * I
  real             v_end[MaxDomains];      // mean of the last 100 cycles
  real             v_reg_lo[MaxDomains];   // regulator output over the window
  real             v_reg_hi[MaxDomains];
  longint unsigned slots;                  // slots dispatched in the window
  longint unsigned limited;                // core-cycles with dispatch below 15
  longint unsigned stretched;              // core-cycles with stretch above 0
  longint unsigned pre_limited;            // the same in the traffic and the gap before the step
  longint unsigned pre_stretched;
  int              first_limit[MaxDomains];  // cycles from the step to the first limit, -1 for none
  int              first_stretch[MaxDomains];
  int              last_stretch[MaxDomains];
  int              droops[MaxDomains];       // cycles in which the domain's stretch rose from 0
  int              worst_at[MaxDomains];     // cycles from the step to the lowest voltage
  bit              free_at_end;            // every pin at 15 and stretch 0 after the window
} pred_step_rec_t;

class pred_target_base extends kpc_test_base;
  int unsigned     nominal = 28;        // detector count at 3 slots, level 1 leaves at 14
  int unsigned     light = 3;
  int unsigned     full = 15;
  int unsigned     rise = 16;
  int unsigned     current_delay = 4;
  int unsigned     window = 2000;
  real             res_mhz = 20.0;
  int unsigned     seed = 1;
  longint unsigned first_boundary;
  int unsigned     period_cycles = 4000;

  // Stimulus of the seed, replayed in the runs with and without prediction
  int unsigned     background = 256;      // cycles of traffic before the gap
  int unsigned     max_gap = 63;
  int unsigned     quiet = 100;           // cycles at light load that give the level before the step
  int unsigned     start_phase;           // step of the earliest domain, cycles after a strobe window start
  int unsigned     phase[MaxDomains];     // delay of each domain's step
  int unsigned     gap[MaxDomains];       // cycles at light load from the end of the traffic to the step
  int unsigned     traffic[MaxCores][$];  // demand per cycle of each core

  function new(kpc_env env, string name);
    super.new(env, name);
    void'($value$plusargs("SEED=%d", seed));
  endfunction

  function logic [31:0] mode_value(int unsigned action, bit pred_en);
    return 32'h100 | (32'(action) << 4) | (32'(pred_en) << ModePredEn);
  endfunction

  // Next period boundary at or after a cycle, with the short timebase active
  function longint unsigned next_boundary(longint unsigned after);
    longint unsigned b = first_boundary;
    while (b < after) b += period_cycles;
    return b;
  endfunction

  task automatic wait_until(longint unsigned cycle);
    while (env.vif.cycle < cycle) env.wait_cycles(1);
  endtask

  // Write MODE and wait until the next boundary has made it active
  task automatic set_mode(int unsigned action, bit pred_en, int unsigned after = 600);
    longint unsigned b;
    string state = "disabled";
    if (pred_en) state = "enabled";
    wr(RegMode, mode_value(action, pred_en));
    b = next_boundary(env.vif.cycle + 64);
    progress($sformatf("action %0d, prediction %s from the boundary at cycle %0d", action, state, b));
    wait_until(b + after);
  endtask

  // Reset, slot mode at light load, short timebase, droop response at its reset settings
  task automatic setup_pred();
    foreach (env.pdn[d]) env.pdn[d].f_res_hz = res_mhz * 1.0e6;
    foreach (env.core[c]) env.core[c].use_slots(light, current_delay);
    start();
    first_boundary = env.release_cycle + 39999;
    short_timebase(200, 20);
    wr(RegIdleThr, 0);
    env.wait_cycles(400);
    env.calibrate_detectors(nominal);
    wr(RegCtrl, 32'h1 << CtrlDroopEn);
    env.wait_cycles(1500);
    progress($sformatf("PDN resonance %0.0f MHz, every core at %0d slots, current %0d cycles behind, detectors at count %0d",
                       res_mhz, light, current_delay, nominal));
  endtask

  // Every pin at no limit and no stretch
  function bit pins_free(int unsigned first = 0, int unsigned last = MaxCores - 1);
    for (int unsigned c = first; c <= last; c++)
      if (env.vif.core_out[c].dispatch != 4'd15 || env.vif.core_out[c].stretch != 2'd0) return 1'b0;
    return 1'b1;
  endfunction

  function void expect_free(string what, int unsigned first = 0, int unsigned last = MaxCores - 1);
    for (int unsigned c = first; c <= last; c++)
      check(env.vif.core_out[c].dispatch == 4'd15 && env.vif.core_out[c].stretch == 2'd0,
            $sformatf("%s: core %0d dispatch %0d stretch %0d, expected 15 and 0", what, c,
                      env.vif.core_out[c].dispatch, env.vif.core_out[c].stretch));
  endfunction

  // Read the prediction event or cycle counters of every domain
  task automatic read_pred_counters(int unsigned base, output int unsigned v[MaxDomains]);
    for (int d = 0; d < int'(MaxDomains); d++) begin
      logic [31:0] x;
      rd(counter_addr(base + d), x);
      v[d] = x;
    end
  endtask

  // Counters lag by up to a window and the update
  task automatic settle_counters();
    env.wait_cycles(600);
  endtask

  // Static level of a domain with every core at a slot count, from the plant and core models
  function real settled_level(int unsigned d, int unsigned slots_per_core);
    real i_sum = 0.0;
    real ratio = real'(env.cg[d].ratio_now);
    for (int unsigned c = d * KpcDefaultCfg.CoresPerDomain; c < (d + 1) * KpcDefaultCfg.CoresPerDomain; c++)
      i_sum += env.core[c].i_leak + env.core[c].i_dyn_max * real'(slots_per_core) / 15.0 * ratio / 40.0;
    return env.vr[d].volts() - env.pdn[d].r_ohm * i_sum;
  endfunction

  // Draw the stimulus of the seed once, before either run
  function void draw_stimulus();
    void'($urandom(seed));
    start_phase = $urandom_range(0, env.evt_window - 1);
    foreach (phase[d]) phase[d] = $urandom_range(0, rise - 1);
    foreach (gap[d]) gap[d] = $urandom_range(0, max_gap);

    // Give each core 2 or 3 slots, or 3 or 4, at random in every cycle. Its fast average then
    // stays at or below the larger value and its slow average at or above the smaller, so a
    // domain rises by at most 4 slots and never reaches the 5 that the reset threshold needs.
    foreach (traffic[c]) begin
      int unsigned low = $urandom_range(light - 1, light);
      traffic[c].delete();
      repeat (background) traffic[c].push_back(low + $urandom_range(0, 1));
    end
    progress($sformatf("seed %0d: step %0d cycles into a strobe window, %0d cycles of traffic, domain delays %s, gaps %s",
                       seed, start_phase, background, list_text(phase), list_text(gap)));
  endfunction

  function string list_text(int unsigned v[MaxDomains]);
    string s = "";
    foreach (v[d]) s = {s, (d == 0) ? "" : " ", $sformatf("%0d", v[d])};
    return s;
  endfunction

  // Traffic, a gap at light load, then every core from light to full load, and the window that follows
  task automatic step_phase(string name, output pred_step_rec_t r);
    longint unsigned t0, t_traffic, t_quiet, t_end, base;
    real pre_sum[MaxDomains];
    real end_sum[MaxDomains];
    bit  stretch_before[MaxDomains];
    r.name = name;
    r.slots = 0;
    r.limited = 0;
    r.stretched = 0;
    r.pre_limited = 0;
    r.pre_stretched = 0;
    foreach (pre_sum[d]) begin
      pre_sum[d] = 0.0;
      end_sum[d] = 0.0;
      stretch_before[d] = 1'b0;
      r.v_min[d] = 1.0e9;
      r.v_reg_lo[d] = 1.0e9;
      r.v_reg_hi[d] = -1.0e9;
      r.first_limit[d] = -1;
      r.first_stretch[d] = -1;
      r.last_stretch[d] = -1;
      r.droops[d] = 0;
      r.worst_at[d] = 0;
    end

    // Place the step at the same point of the strobe window in both runs
    base = env.vif.cycle + 2 + quiet + background + max_gap;
    base += (env.evt_window - base % env.evt_window) % env.evt_window;
    t0 = base + start_phase;
    t_traffic = t0 - background - max_gap;
    t_quiet = t_traffic - quiet;
    t_end = t0 + rise + window;
    foreach (env.core[c]) begin
      int unsigned d = c / KpcDefaultCfg.CoresPerDomain;
      longint unsigned t_step = t0 + phase[d];
      env.core[c].load_step(light, full, rise, t_step);
      env.core[c].play(traffic[c], t_step - gap[d] - background);
    end
    progress($sformatf("%s: traffic from cycle %0d, every core from %0d to %0d slots over %0d cycles from cycle %0d plus the domain delay, %s",
                       name, t_traffic, light, full, rise, t0, rail_text()));

    // Sample every cycle from the quiet stretch to the end of the last domain window
    while (env.snap.cycle + 1 < t_quiet) @(env.sampled);
    while (env.snap.cycle + 1 < t_end) begin
      @(env.sampled);
      foreach (env.pdn[d]) begin
        longint k = longint'(env.snap.cycle) - longint'(t0 + phase[d]);
        real v = env.pdn[d].v_out;
        real v_reg = env.vr[d].volts();
        int unsigned first_core = d * KpcDefaultCfg.CoresPerDomain;
        bit stretch_now = 1'b0;
        for (int unsigned c = first_core; c < first_core + KpcDefaultCfg.CoresPerDomain; c++)
          if (env.snap.core_out[c].stretch != 2'd0) stretch_now = 1'b1;

        // Level before the traffic
        if (env.snap.cycle < t_traffic) begin
          pre_sum[d] += v;
          continue;
        end

        // Traffic and gap, no limit expected
        if (k < 0) begin
          for (int unsigned c = first_core; c < first_core + KpcDefaultCfg.CoresPerDomain; c++) begin
            if (env.snap.core_out[c].dispatch != 4'd15) r.pre_limited++;
            if (env.snap.core_out[c].stretch != 2'd0) r.pre_stretched++;
          end
          stretch_before[d] = stretch_now;
          continue;
        end
        if (k >= longint'(window)) continue;

        // Window after the step of the domain
        if (v < r.v_min[d]) begin
          r.v_min[d] = v;
          r.worst_at[d] = int'(k);
        end
        if (v_reg < r.v_reg_lo[d]) r.v_reg_lo[d] = v_reg;
        if (v_reg > r.v_reg_hi[d]) r.v_reg_hi[d] = v_reg;
        if (k >= longint'(window) - 100) end_sum[d] += v;
        if (stretch_now) begin
          if (!stretch_before[d]) r.droops[d]++;
          if (r.first_stretch[d] < 0) r.first_stretch[d] = int'(k);
          r.last_stretch[d] = int'(k);
        end
        stretch_before[d] = stretch_now;
        for (int unsigned c = first_core; c < first_core + KpcDefaultCfg.CoresPerDomain; c++) begin
          r.slots += longint'(env.snap.slots[c]);
          if (env.snap.core_out[c].dispatch != 4'd15) begin
            r.limited++;
            if (r.first_limit[d] < 0) r.first_limit[d] = int'(k);
          end
          if (env.snap.core_out[c].stretch != 2'd0) r.stretched++;
        end
      end
    end
    foreach (end_sum[d]) begin
      r.v_pre[d] = pre_sum[d] / real'(quiet);
      r.v_end[d] = end_sum[d] / 100.0;
      r.v_settle[d] = settled_level(d, full);
    end
    r.free_at_end = pins_free();
    progress($sformatf("%s: droop depth %0.2f mV below the settled level, total drop %0.2f mV from the level before the step, %0d slots, %0d limited and %0d stretched core-cycles, %0d droops",
                       name, 1000.0 * worst_depth(r), 1000.0 * worst_total(r), r.slots, r.limited, r.stretched,
                       total_droops(r)));
  endtask

  // Regulator codes and ratios over the domains
  function string rail_text();
    int lo_code = 1 << 30, hi_code = -1, lo_ratio = 1 << 30, hi_ratio = -1;
    foreach (env.vr[d]) begin
      if (env.vr[d].code_now < lo_code) lo_code = env.vr[d].code_now;
      if (env.vr[d].code_now > hi_code) hi_code = env.vr[d].code_now;
      if (env.cg[d].ratio_now < lo_ratio) lo_ratio = env.cg[d].ratio_now;
      if (env.cg[d].ratio_now > hi_ratio) hi_ratio = env.cg[d].ratio_now;
    end
    return $sformatf("regulator codes %0d to %0d, ratios %0d to %0d", lo_code, hi_code, lo_ratio, hi_ratio);
  endfunction

  function int unsigned total_droops(pred_step_rec_t r);
    int unsigned n = 0;
    foreach (r.droops[d]) n += r.droops[d];
    return n;
  endfunction

  // Depth of one domain below its settled level
  function real domain_depth(pred_step_rec_t r, int unsigned d);
    return r.v_settle[d] - r.v_min[d];
  endfunction

  // Droop depth as measured for prediction: deepest fall below the settled level at the final load
  function real worst_depth(pred_step_rec_t r);
    real w = 0.0;
    foreach (r.v_settle[d]) if (r.v_settle[d] - r.v_min[d] > w) w = r.v_settle[d] - r.v_min[d];
    return w;
  endfunction

  // Deepest fall below the level before the step, static drop included
  function real worst_total(pred_step_rec_t r);
    real w = 0.0;
    foreach (r.v_pre[d]) if (r.v_pre[d] - r.v_min[d] > w) w = r.v_pre[d] - r.v_min[d];
    return w;
  endfunction

  // Largest distance of the settled plant from the static level, over the domains
  function real worst_settle_error(pred_step_rec_t r);
    real w = 0.0;
    foreach (r.v_end[d]) begin
      real e = (r.v_end[d] > r.v_settle[d]) ? r.v_end[d] - r.v_settle[d] : r.v_settle[d] - r.v_end[d];
      if (e > w) w = e;
    end
    return w;
  endfunction

  // Largest swing of a regulator output in the window
  function real worst_reg_swing(pred_step_rec_t r);
    real w = 0.0;
    foreach (r.v_reg_lo[d]) if (r.v_reg_hi[d] - r.v_reg_lo[d] > w) w = r.v_reg_hi[d] - r.v_reg_lo[d];
    return w;
  endfunction

  // First cycle in which every core of a domain shows a dispatch limit, for two domains,
  // watched at the falling edges (-1 if it never came)
  task automatic watch_limit(int unsigned d_a, int unsigned d_b, int unsigned value, int unsigned cycles,
                             output longint first_a, output longint first_b);
    first_a = -1;
    first_b = -1;
    repeat (cycles) begin
      bit hit_a = 1'b1, hit_b = 1'b1;
      @(negedge env.vif.clk);
      for (int k = 0; k < 4; k++) begin
        if (env.vif.core_out[4 * d_a + k].dispatch != disp_t'(value)) hit_a = 1'b0;
        if (env.vif.core_out[4 * d_b + k].dispatch != disp_t'(value)) hit_b = 1'b0;
      end
      if (hit_a && first_a < 0) first_a = longint'(env.vif.cycle);
      if (hit_b && first_b < 0) first_b = longint'(env.vif.cycle);
      if (first_a >= 0 && first_b >= 0) break;
    end
  endtask

  // Back to light load, settled
  task automatic back_to_light(int unsigned cycles = 2000);
    foreach (env.core[c]) env.core[c].set_demand(light);
    env.wait_cycles(cycles);
  endtask
endclass

`endif
