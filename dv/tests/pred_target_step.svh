// All-core load step with prediction off and on: droop depth and lost slots

`include "pred_target_common.svh"

class pred_target_step extends pred_target_base;
  real max_depth_ratio = 0.70;
  real max_loss = 0.10;

  // Detectors placed so that the step crosses the level 1 entry in both runs. With prediction the
  // step falls only about 1.3 mV below the full-load level, which puts that level closer to the
  // entry than the ring of a stretch release, so the droop path is expected to cycle at full load.
  bit          droop_cal = 1'b0;
  int unsigned enter_count = 12;   // level 1 entry at the reset DROOP_THR and baseline 0
  real         droop_margin_mv = 1.0;

  function new(kpc_env env, string name = "pred_target_step", real res_mhz = 20.0, bit droop_cal = 1'b0);
    super.new(env, name);
    this.res_mhz = res_mhz;
    this.droop_cal = droop_cal;
    void'($value$plusargs("DROOP_MARGIN_MV=%f", droop_margin_mv));
  endfunction

  // Move the level 1 entry of every detector to a margin below the settled level at full load
  function void calibrate_below_full();
    foreach (env.det[c]) begin
      int unsigned d = c / KpcDefaultCfg.CoresPerDomain;
      int unsigned r = env.cg[d].ratio_now;
      real entry_mv = 1000.0 * settled_level(d, full) - droop_margin_mv;
      env.det[c].zero_mv_offset = entry_mv - 5.0 * real'(env.vf_mon.vf_table[r])
                                  - real'(int'(enter_count) - env.det[c].zero_count[r/4]) * env.det[c].mv_per_tap;
    end
    progress($sformatf("detectors: level 1 entered %0.2f mV below the level settled at %0d slots (%0.2f mV per count), %s",
                       droop_margin_mv, full, env.det[0].mv_per_tap, rail_text()));
  endfunction

  virtual task run();
    pred_step_rec_t off, on;
    int unsigned events_before[MaxDomains], events_after[MaxDomains];
    real depth_ratio, total_ratio, loss;
    setup_pred();
    if (droop_cal) calibrate_below_full();
    draw_stimulus();

    // Prediction off, before the first boundary
    check(pins_free(), "pins limited before the step with prediction off");
    step_phase("prediction off", off);
    check(off.limited == 0, $sformatf("%0d limited core-cycles with prediction off", off.limited));
    check_before_step(off);
    back_to_light();

    // Prediction on from the first boundary, the averages long settled at light load
    set_mode(0, 1'b1);
    read_pred_counters(CntPredEvt, events_before);
    check(pins_free(), "pins limited before the step with prediction on");
    step_phase("prediction on", on);
    check_before_step(on);
    settle_counters();
    read_pred_counters(CntPredEvt, events_after);
    foreach (on.first_limit[d]) begin
      check(on.first_limit[d] >= 0, $sformatf("domain %0d: the step was not predicted", d));
      check(events_after[d] - events_before[d] >= 1, $sformatf("domain %0d: %0d prediction events", d,
                                                               events_after[d] - events_before[d]));
      progress($sformatf("domain %0d: limited %0d cycles after the step, %0d prediction events, lowest voltage %0d cycles after the step (off: %0d)",
                         d, on.first_limit[d], events_after[d] - events_before[d], on.worst_at[d],
                         off.worst_at[d]));
    end

    // The settled level holds only for a steady regulator and a plant that has come to rest on it
    progress($sformatf("settled level from v_reg - R * I at %0d slots per core: plant %0.3f mV off it (off), %0.3f mV (on), regulator swing %0.3f mV (off), %0.3f mV (on)",
                       full, 1000.0 * worst_settle_error(off), 1000.0 * worst_settle_error(on),
                       1000.0 * worst_reg_swing(off), 1000.0 * worst_reg_swing(on)));
    check(worst_reg_swing(off) == 0.0 && worst_reg_swing(on) == 0.0,
          "the regulator output moved in a window, no settled level can be formed");
    check(worst_settle_error(off) < 0.5e-3, $sformatf("the plant ends %0.3f mV off the settled level with prediction off",
                                                      1000.0 * worst_settle_error(off)));
    check(on.free_at_end, "pins still limited or stretched at the end of the window with prediction on");
    check(off.free_at_end, "pins still stretched at the end of the window with prediction off");

    // The droop path acts in both runs of the droop variant and in neither of the others
    progress($sformatf("droop path: %0d droops and %0d stretched core-cycles with prediction off, %0d and %0d on",
                       total_droops(off), off.stretched, total_droops(on), on.stretched));
    foreach (off.droops[d])
      progress($sformatf("domain %0d: first stretch %0d and last %0d cycles after the step, %0d droops (off), %0d, %0d, %0d (on)",
                         d, off.first_stretch[d], off.last_stretch[d], off.droops[d], on.first_stretch[d],
                         on.last_stretch[d], on.droops[d]));
    if (droop_cal) begin
      foreach (off.droops[d]) begin
        check(off.droops[d] > 0, $sformatf("domain %0d: the droop path did not act with prediction off", d));
        check(on.droops[d] > 0, $sformatf("domain %0d: the droop path did not act with prediction on", d));
      end
    end else begin
      check(off.stretched == 0 && on.stretched == 0, "the droop path acted with the detectors calibrated at light load");
    end

    // Figures
    check(off.slots > 0 && worst_depth(off) > 0.0 && worst_total(off) > 0.0,
          "no slots or no droop with prediction off, no figure can be formed");
    if (off.slots == 0 || worst_depth(off) <= 0.0 || worst_total(off) <= 0.0) return;
    depth_ratio = worst_depth(on) / worst_depth(off);
    total_ratio = worst_total(on) / worst_total(off);
    loss = real'(longint'(off.slots) - longint'(on.slots)) / real'(off.slots);
    report_domains(off, on);
    progress($sformatf("FIGURE resonance %0.0f MHz seed %0d: droop depth below the settled level %0.2f mV on, %0.2f mV off, ratio %0.3f (target at most %0.2f)",
                       res_mhz, seed, 1000.0 * worst_depth(on), 1000.0 * worst_depth(off), depth_ratio,
                       max_depth_ratio));
    progress($sformatf("FIGURE resonance %0.0f MHz seed %0d: total drop from the level before the step %0.2f mV on, %0.2f mV off, ratio %0.3f (not a target)",
                       res_mhz, seed, 1000.0 * worst_total(on), 1000.0 * worst_total(off), total_ratio));
    progress($sformatf("FIGURE resonance %0.0f MHz seed %0d: slots in %0d cycles %0d on, %0d off, lost %0.2f%% (target at most %0.0f%%)",
                       res_mhz, seed, window, on.slots, off.slots, 100.0 * loss, 100.0 * max_loss));
    check(depth_ratio <= max_depth_ratio, $sformatf("droop depth with prediction %0.3f of the depth without, target at most %0.2f",
                                                    depth_ratio, max_depth_ratio));
    check(loss <= max_loss, $sformatf("%0.2f%% of the slots lost to prediction, target at most %0.0f%%",
                                      100.0 * loss, 100.0 * max_loss));
  endtask

  // No limit and no stretch from the traffic or the gap before the step
  function void check_before_step(pred_step_rec_t r);
    check(r.pre_limited == 0 && r.pre_stretched == 0,
          $sformatf("%s: %0d limited and %0d stretched core-cycles before the step", r.name, r.pre_limited,
                    r.pre_stretched));
  endfunction

  // Spread of the depth ratio over the domains, for information
  function void report_domains(pred_step_rec_t off, pred_step_rec_t on);
    real lo = 1.0e9, hi = -1.0e9;
    foreach (off.v_min[d]) begin
      real x = domain_depth(on, d) / domain_depth(off, d);
      if (x < lo) lo = x;
      if (x > hi) hi = x;
      progress($sformatf("domain %0d: depth %0.2f mV on, %0.2f mV off, %0d and %0d cycles after the step", d,
                         1000.0 * domain_depth(on, d), 1000.0 * domain_depth(off, d), on.worst_at[d],
                         off.worst_at[d]));
    end
    progress($sformatf("depth ratio of single domains from %0.3f to %0.3f", lo, hi));
  endfunction
endclass

class pred_target_step_20 extends pred_target_step;
  function new(kpc_env env);
    super.new(env, "pred_target_step_20", 20.0);
  endfunction
endclass

class pred_target_step_40 extends pred_target_step;
  function new(kpc_env env);
    super.new(env, "pred_target_step_40", 40.0);
  endfunction
endclass

class pred_target_step_droop_20 extends pred_target_step;
  function new(kpc_env env);
    super.new(env, "pred_target_step_droop_20", 20.0, 1'b1);
  endfunction
endclass

class pred_target_step_droop_40 extends pred_target_step;
  function new(kpc_env env);
    super.new(env, "pred_target_step_droop_40", 40.0, 1'b1);
  endfunction
endclass
