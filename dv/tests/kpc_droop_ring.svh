// Plant ring of each stretch release step at full load, with and without the release stagger

`include "kpc_droop_test.svh"

// One release step of a domain: the cores that stepped in one cycle and the plant after it
typedef struct {
  longint unsigned cycle;
  int unsigned     cores;
  int unsigned     from;       // level the step left
  real             v_before;   // static level before and after the step
  real             v_after;
  real             v_pre;      // plant in the cycle of the step
  real             v_min;      // lowest plant value until the next step of the domain
} ring_step_t;

class kpc_droop_ring extends kpc_test_base;
  int unsigned full = 15;
  int unsigned current_delay = 4;
  int unsigned entry_cycles = 600;     // level 3 held until the plant rests at its slot count
  int unsigned tail = 600;             // cycles after the last step
  int unsigned hold_reset = 64;
  int unsigned stagger_reset = 64;
  int unsigned long_hold = 1000;       // lets each ring die out before the next step
  real         res_mhz[2] = '{20.0, 40.0};
  real         margin_mv = 1.0;        // level 1 entry below the full-load level in the droop step variant
  real         tolerance = 0.05;       // of the static step, measured ring against the plant's step response
  real         max_ring_ratio = 0.40;  // ring with the stagger against the ring without it
  int          fails_margin = 0;
  int          runs = 0;
  int unsigned settle_limit = 4000;
  kpc_release_rule rule[MaxDomains];

  function new(kpc_env env);
    super.new(env, "kpc_droop_ring");
    env.add_droop_model();
    foreach (rule[d]) rule[d] = new();
  endfunction

  // Static level of a domain with each core at a slot count
  function real level_of(int unsigned d, int unsigned slots[4]);
    real i_sum = 0.0;
    real ratio = real'(env.cg[d].ratio_now);
    for (int unsigned k = 0; k < 4; k++)
      i_sum += env.core[4*d+k].i_leak + env.core[4*d+k].i_dyn_max * real'(slots[k]) / 15.0 * ratio / 40.0;
    return env.vr[d].volts() - env.pdn[d].r_ohm * i_sum;
  endfunction

  function real level_at(int unsigned d, int unsigned slots_per_core);
    int unsigned slots[4] = '{default: slots_per_core};
    return level_of(d, slots);
  endfunction

  // Static level of a domain at the stretch levels of its cores
  function real level_stretched(int unsigned d, int unsigned stretch[4]);
    int unsigned slots[4];
    foreach (slots[k]) slots[k] = slots_at(stretch[k]);
    return level_of(d, slots);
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

  // Level 3 on every core, then a release with the codes at no droop; returns the largest ring
  task automatic release_run(real mhz, int unsigned hold, int unsigned stagger, output real worst, output real least);
    longint unsigned t_free, t_stop;
    ring_step_t ring_steps[MaxDomains][$];
    longint unsigned seen[MaxDomains][4][$];
    int unsigned stretch_now[MaxDomains][4];
    int unsigned code_before[MaxDomains];
    int unsigned level[4] = '{default: 3};
    bit pins_ok = 1'b1;
    string what = $sformatf("%0.0f MHz hold %0d stagger %0d", mhz, hold, stagger);
    longint unsigned span = longint'(hold);

    foreach (env.pdn[d]) env.pdn[d].f_res_hz = mhz * 1.0e6;
    for (int d = 0; d < MaxDomains; d++) begin
      wr(dom_addr(d, DomHoldTime), hold);
      rule[d].hold = hold;
      rule[d].stagger = stagger;
    end
    wr(RegReleaseStagger, stagger);
    if (stagger != 0) span = rule[0].bound();
    progress($sformatf("%s: every core to level 3", what));

    // Enter level 3 and let the plant settle at the stretched slot count
    foreach (env.det[c]) env.det[c].force_count = 0;
    env.wait_cycles(entry_cycles);
    foreach (env.vif.core_out[c])
      check(env.vif.core_out[c].stretch == 2'd3 && env.vif.core_out[c].dispatch == 4'd15,
            $sformatf("%s: core %0d at stretch %0d dispatch %0d before the release, expected 3 and 15", what, c,
                      env.vif.core_out[c].stretch, env.vif.core_out[c].dispatch));
    foreach (code_before[d]) begin
      code_before[d] = env.vr[d].code_now;
      foreach (stretch_now[d][k]) stretch_now[d][k] = 3;
    end

    // Release every request at once and follow the steps of each domain
    foreach (env.det[c]) env.det[c].force_count = 63;
    @(env.sampled);
    t_free = env.snap.cycle;
    t_stop = t_free + 4 + longint'(hold) + 3 * longint'(stagger) + 2 * span + longint'(tail);
    while (env.snap.cycle < t_stop) begin
      @(env.sampled);
      foreach (env.pdn[d]) begin
        real v = env.pdn[d].v_out;
        int unsigned moved = 0;
        int unsigned from = 0;
        real v_before = level_stretched(d, stretch_now[d]);
        for (int unsigned k = 0; k < 4; k++) begin
          int unsigned s = env.snap.core_out[4*d+k].stretch;
          if (env.snap.core_out[4*d+k].dispatch != 4'd15) begin
            if (pins_ok) error($sformatf("%s cycle %0d core %0d: dispatch %0d, the release must be the stretch alone",
                                         what, env.snap.cycle, 4 * d + k, env.snap.core_out[4*d+k].dispatch));
            pins_ok = 1'b0;
          end
          if (s == stretch_now[d][k]) continue;
          checks++;
          if (s + 1 != stretch_now[d][k])
            error($sformatf("%s: core %0d stretch from %0d to %0d", what, 4 * d + k, stretch_now[d][k], s));
          seen[d][k].push_back(env.snap.cycle);
          from = stretch_now[d][k];
          stretch_now[d][k] = s;
          moved++;
        end

        // A new step ends the plant record of the one before
        if (moved > 0) begin
          ring_step_t r;
          r.cycle = env.snap.cycle;
          r.cores = moved;
          r.from = from;
          r.v_before = v_before;
          r.v_after = level_stretched(d, stretch_now[d]);
          r.v_pre = v;
          r.v_min = v;
          ring_steps[d].push_back(r);
        end else if (ring_steps[d].size() > 0 && v < ring_steps[d][$].v_min) begin
          ring_steps[d][$].v_min = v;
        end
      end
    end

    // Release rule: the first step of a domain fixes the cycle its targets fell
    foreach (seen[d]) begin
      longint unsigned t_first = t_stop;
      string diff;
      foreach (seen[d][k]) if (seen[d][k].size() > 0 && seen[d][k][0] < t_first) t_first = seen[d][k][0];
      checks++;
      if (t_first < t_free + hold || t_first > t_free + hold + 4) begin
        error($sformatf("%s: domain %0d first step %0d cycles after the codes rose, expected %0d to %0d", what, d,
                        t_first - t_free, hold, hold + 4));
        continue;
      end
      checks++;
      if (!rule[d].slot_free(t_first - 1))
        error($sformatf("%s: domain %0d release slot still taken at the first step", what, d));
      if (rule[d].pointer < 0)
        foreach (seen[d][k]) if (seen[d][k].size() > 0 && seen[d][k][0] == t_first) rule[d].pointer = (k + 3) % 4;
      rule[d].run(t_first - hold, level);
      diff = rule[d].compare(seen[d]);
      checks++;
      if (diff != "") error($sformatf("%s: domain %0d %s", what, d, diff));
      diff = rule[d].spacing(seen[d]);
      checks++;
      if (diff != "") error($sformatf("%s: domain %0d %s", what, d, diff));
      checks++;
      if (ring_steps[d].size() != ((stagger == 0) ? 3 : 12))
        error($sformatf("%s: domain %0d made %0d release steps, expected %0d", what, d, ring_steps[d].size(),
                        (stagger == 0) ? 3 : 12));
      checks++;
      if (env.vr[d].code_now != int'(code_before[d]))
        error($sformatf("%s: domain %0d regulator code moved from %0d to %0d, no static level can be formed", what,
                        d, code_before[d], env.vr[d].code_now));
      if (d == 0)
        for (int k = 0; k < 4; k++)
          progress($sformatf("%s: core %0d steps at %s cycles after the codes rose", what, k,
                             offsets_text(seen[d][k], t_free)));
    end
    report_steps(what, hold, stagger, ring_steps, worst, least);
  endtask

  function string offsets_text(longint unsigned q[$], longint unsigned from);
    string s = "";
    foreach (q[i]) s = {s, (i == 0) ? "+" : ", +", $sformatf("%0d", q[i] - from)};
    return s;
  endfunction

  // Ring of each step below its new static level, against the plant's step response and the full-load level
  function void report_steps(string what, int unsigned hold, int unsigned stagger, ring_step_t ring_steps[MaxDomains][$],
                             output real worst, output real least);
    int unsigned n = (stagger == 0) ? 3 : 12;
    worst = -1.0e9;
    least = 1.0e9;
    for (int k = 0; k < int'(n); k++) begin
      real ring_lo = 1.0e9, ring_hi = -1.0e9, full_worst = -1.0e9, rest_worst = 0.0;
      real dv = 0.0, expect_ring = 0.0;
      int unsigned from = 0, cores = 0;
      foreach (ring_steps[d]) begin
        real ring, below_full, rest;
        ring_step_t r;
        if (ring_steps[d].size() != n) continue;
        r = ring_steps[d][k];
        from = r.from;
        cores = r.cores;
        dv = r.v_before - r.v_after;
        expect_ring = overshoot(d) * dv;
        ring = r.v_after - r.v_min;
        below_full = level_at(d, full) - r.v_min;
        rest = r.v_pre - r.v_before;
        if (rest < 0.0) rest = -rest;
        if (ring < ring_lo) ring_lo = ring;
        if (ring > ring_hi) ring_hi = ring;
        if (below_full > full_worst) full_worst = below_full;
        if (rest > rest_worst) rest_worst = rest;

        // A plant at rest answers a one-cycle step with its step response
        if (hold == long_hold) begin
          checks++;
          if (ring - expect_ring > tolerance * dv || expect_ring - ring > tolerance * dv)
            error($sformatf("%s: domain %0d step %0d to %0d rings %0.3f mV, the plant's step response gives %0.3f mV",
                            what, d, r.from, r.from - 1, 1000.0 * ring, 1000.0 * expect_ring));
        end
      end
      if (ring_hi > worst) worst = ring_hi;
      if (ring_lo < least) least = ring_lo;
      progress($sformatf("FIGURE %s: step %0d, %0d %s from stretch %0d to %0d, static step %0.2f mV, ring %0.2f to %0.2f mV below the new level (%0.2f to %0.2f of the step, step response %0.2f mV), lowest point %0.2f mV %s the full-load level (margin %0.2f mV), plant %0.3f mV off rest before the step",
                         what, k + 1, cores, (cores == 1) ? "core" : "cores", from, from - 1, 1000.0 * dv, 1000.0 * ring_lo,
                         1000.0 * ring_hi, ring_lo / dv, ring_hi / dv, 1000.0 * expect_ring,
                         (full_worst < 0.0) ? -1000.0 * full_worst : 1000.0 * full_worst,
                         (full_worst < 0.0) ? "above" : "below", margin_mv, 1000.0 * rest_worst));
      if (full_worst > 1.0e-3 * margin_mv) fails_margin++;
      runs++;
    end
  endfunction

  virtual task run();
    real ring_on[2], ring_off[2], least_on[2], least_off[2], worst_long, least_long;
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

    // Each frequency at the reset stagger, without it, and without it at a hold that lets each ring die out
    foreach (res_mhz[i]) begin
      release_run(res_mhz[i], hold_reset, stagger_reset, ring_on[i], least_on[i]);
      release_run(res_mhz[i], hold_reset, 0, ring_off[i], least_off[i]);
      release_run(res_mhz[i], long_hold, 0, worst_long, least_long);
    end
    foreach (res_mhz[i]) begin
      real ratio = ring_on[i] / ring_off[i];
      progress($sformatf("FIGURE %0.0f MHz hold %0d: largest ring %0.2f mV with the stagger at %0d, %0.2f mV without, ratio %0.3f (target at most %0.2f), against the smallest ring without %0.3f",
                         res_mhz[i], hold_reset, 1000.0 * ring_on[i], stagger_reset, 1000.0 * ring_off[i], ratio,
                         max_ring_ratio, ring_on[i] / least_off[i]));
      check(ring_off[i] > 0.0 && ratio <= max_ring_ratio,
            $sformatf("%0.0f MHz: ring with the stagger %0.3f of the ring without it, target at most %0.2f", res_mhz[i],
                      ratio, max_ring_ratio));
    end
    progress($sformatf("%0d of %0d release steps ring below the full-load level by more than %0.2f mV", fails_margin,
                       runs, margin_mv));
    env.flush();
    check(env.droop.release_steps > 0, "the droop reference model saw no release step");
  endtask
endclass
