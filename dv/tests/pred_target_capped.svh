// Load step on a core of a steadily peak-throttled domain, beside the same step on a free domain

`include "pred_target_common.svh"

class pred_target_capped extends pred_target_base;
  int unsigned capped = 2;          // domain held at the throttle level
  int unsigned twin = 4;            // free domain with the same slot trajectory
  int unsigned throttle = 12;

  function new(kpc_env env);
    super.new(env, "pred_target_capped");
  endfunction

  virtual task run();
    int unsigned e0[MaxDomains], e1[MaxDomains];
    longint unsigned t0;
    longint first_capped, first_twin;
    int unsigned pred_level2 = 10;  // PRED_DISP level 2 at reset
    setup_pred();

    // Power estimates above 0 hold the rail flag of a domain whose peak limit is 0
    for (int e = 0; e < NumEventsFixed; e++) wr(weight_addr(e), 1024);
    wr(RegWeightShift, 10);
    wr(RegDispatchLevels, (throttle << 8) | 4);
    wr(dom_addr(capped, DomPeakLimit), 0);
    set_mode(0, 1'b1, 1000);
    for (int c = 0; c < int'(MaxCores); c++) begin
      int unsigned expected = (c / 4 == capped) ? throttle : 15;
      check(env.vif.core_out[c].dispatch == disp_t'(expected),
            $sformatf("core %0d dispatch %0d before the step, expected %0d", c, env.vif.core_out[c].dispatch, expected));
    end
    progress($sformatf("domain %0d held at dispatch %0d by its peak throttle", capped, throttle));

    // Same slots on both cores: 3 + floor(3k / 4) up to 12, capped on one, demanded on the other
    read_pred_counters(CntPredEvt, e0);
    t0 = env.vif.cycle + 10;
    env.core[4 * capped].load_step(light, full, 16, t0);
    env.core[4 * twin].load_step(light, throttle, 12, t0);
    progress($sformatf("core %0d steps from %0d to %0d slots under the throttle, core %0d from %0d to %0d slots, from cycle %0d",
                       4 * capped, light, full, 4 * twin, light, throttle, t0));
    watch_limit(capped, twin, pred_level2, 200, first_capped, first_twin);
    progress($sformatf("prediction limit %0d at the pins: domain %0d in cycle %0d, domain %0d in cycle %0d", pred_level2,
                       capped, first_capped, twin, first_twin));
    check(first_twin >= 0, $sformatf("the step on the free domain %0d was not predicted", twin));
    check(first_capped >= 0, $sformatf("the step under the peak throttle of domain %0d was not predicted", capped));
    check(first_capped == first_twin, $sformatf("the step under the throttle was predicted in cycle %0d, the free one in cycle %0d",
                                                first_capped, first_twin));

    // The throttle holds after the release, no other domain predicts
    env.wait_cycles(1000);
    for (int c = 0; c < int'(MaxCores); c++) begin
      int unsigned expected = (c / 4 == capped) ? throttle : 15;
      check(env.vif.core_out[c].dispatch == disp_t'(expected),
            $sformatf("core %0d dispatch %0d after the release, expected %0d", c, env.vif.core_out[c].dispatch, expected));
    end
    settle_counters();
    read_pred_counters(CntPredEvt, e1);
    for (int d = 0; d < int'(MaxDomains); d++) begin
      int unsigned expected = (d == capped || d == twin) ? 1 : 0;
      check(e1[d] - e0[d] == expected, $sformatf("domain %0d: %0d prediction events, expected %0d", d, e1[d] - e0[d],
                                                 expected));
    end
  endtask
endclass
