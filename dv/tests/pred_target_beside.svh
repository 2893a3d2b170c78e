// Load step on one core while another core of its domain releases a droop

`include "pred_target_common.svh"

class pred_target_beside extends pred_target_base;
  int unsigned busy = 2;            // domain with the droop release
  int unsigned twin = 4;            // quiet domain with the same step
  int unsigned hold = 64;           // HOLD_TIME at reset
  int unsigned stagger = 64;        // RELEASE_STAGGER at reset

  function new(kpc_env env);
    super.new(env, "pred_target_beside");
  endfunction

  virtual task run();
    int unsigned e0[MaxDomains], e1[MaxDomains];
    int unsigned drooped = 4 * busy;
    int unsigned stepped = 4 * busy + 1;
    longint unsigned level2_at, t0;
    longint first_busy, first_twin;
    int unsigned n = 0;
    int unsigned pred_level2 = 10;
    setup_pred();
    set_mode(0, 1'b1);
    read_pred_counters(CntPredEvt, e0);

    // Level 3 droop on one core, then its paced release
    progress($sformatf("core %0d forced to count 2 for 100 cycles", drooped));
    env.det[drooped].force_count = 2;
    env.wait_cycles(100);
    check(env.vif.core_out[drooped].stretch == 2'd3, $sformatf("core %0d stretch %0d during the droop",
                                                               drooped, env.vif.core_out[drooped].stretch));
    env.det[drooped].force_count = -1;
    do begin
      @(negedge env.vif.clk);
      n++;
    end while (env.vif.core_out[drooped].stretch != 2'd2 && n < 1000);
    level2_at = env.vif.cycle;
    check(n < 1000, $sformatf("core %0d never released to stretch 2", drooped));

    // The drooped core takes the first release slot, the three cores at the propagated level the next three
    for (int unsigned c = drooped + 1; c < drooped + 4; c++)
      check(env.vif.core_out[c].stretch == 2'd1, $sformatf("core %0d stretch %0d when core %0d stepped to 2, expected 1",
                                                           c, env.vif.core_out[c].stretch, drooped));

    // The step starts in the cycle the drooped core steps from 2 to 1, due again and after the other three
    t0 = level2_at + ((hold > 4 * stagger) ? hold : 4 * stagger);
    env.core[stepped].load_step(light, full, rise, t0);
    env.core[4 * twin + 1].load_step(light, full, rise, t0);
    progress($sformatf("core %0d at stretch 2 from cycle %0d, cores %0d and %0d step from %0d to %0d slots from cycle %0d",
                       drooped, level2_at, stepped, 4 * twin + 1, light, full, t0));
    while (env.vif.cycle < t0) @(negedge env.vif.clk);
    check(env.vif.core_out[drooped].stretch == 2'd1, $sformatf("core %0d stretch %0d in cycle %0d, expected the step to 1",
                                                               drooped, env.vif.core_out[drooped].stretch, t0));
    watch_limit(busy, twin, pred_level2, 200, first_busy, first_twin);
    progress($sformatf("prediction limit %0d at the pins: domain %0d in cycle %0d, domain %0d in cycle %0d", pred_level2,
                       busy, first_busy, twin, first_twin));
    check(first_twin >= 0, $sformatf("the step on the quiet domain %0d was not predicted", twin));
    check(first_busy >= 0, $sformatf("the step beside the droop release in domain %0d was not predicted", busy));
    check(first_busy == first_twin, $sformatf("the step beside the release was predicted in cycle %0d, the quiet one in cycle %0d",
                                              first_busy, first_twin));
    env.wait_cycles(1000);
    expect_free("after the releases");
    settle_counters();
    read_pred_counters(CntPredEvt, e1);
    for (int d = 0; d < int'(MaxDomains); d++) begin
      int unsigned expected = (d == busy || d == twin) ? 1 : 0;
      check(e1[d] - e0[d] == expected, $sformatf("domain %0d: %0d prediction events, expected %0d", d, e1[d] - e0[d],
                                                 expected));
    end
  endtask
endclass
