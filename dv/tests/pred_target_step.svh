// All-core load step with prediction off and on: droop depth and lost slots

`include "pred_target_common.svh"

class pred_target_step extends pred_target_base;
  real max_depth_ratio = 0.70;
  real max_loss = 0.10;

  function new(kpc_env env, string name = "pred_target_step", real res_mhz = 20.0);
    super.new(env, name);
    this.res_mhz = res_mhz;
  endfunction

  virtual task run();
    pred_step_rec_t off, on;
    int unsigned events_before[MaxDomains], events_after[MaxDomains];
    real depth_ratio, total_ratio, loss;
    setup_pred();

    // Prediction off, before the first boundary
    check(pins_free(), "pins limited before the step with prediction off");
    step_phase("prediction off", off);
    check(off.limited == 0, $sformatf("%0d limited core-cycles with prediction off", off.limited));
    back_to_light();

    // Prediction on from the first boundary, the averages long settled at light load
    set_mode(0, 1'b1);
    read_pred_counters(CntPredEvt, events_before);
    check(pins_free(), "pins limited before the step with prediction on");
    step_phase("prediction on", on);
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

    // Figures
    check(off.slots > 0 && worst_depth(off) > 0.0 && worst_total(off) > 0.0,
          "no slots or no droop with prediction off, no figure can be formed");
    if (off.slots == 0 || worst_depth(off) <= 0.0 || worst_total(off) <= 0.0) return;
    depth_ratio = worst_depth(on) / worst_depth(off);
    total_ratio = worst_total(on) / worst_total(off);
    loss = real'(longint'(off.slots) - longint'(on.slots)) / real'(off.slots);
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
