// Release of a prediction and of a droop in every droop action under constant full demand

`include "pred_target_common.svh"

class pred_target_release extends pred_target_base;
  int unsigned stay = 2000;          // cycles the pins must stay free after the release
  int unsigned droop_cycles = 150;   // forced droop length
  int unsigned release_limit = 1000; // cycles allowed for the release
  int unsigned ramp_interval = 100;  // RAMP_INTERVAL at reset

  function new(kpc_env env);
    super.new(env, "pred_target_release");
  endfunction

  // Wait for every pin to be free, then require it to stay free. With paced set, every
  // rise of a dispatch pin must be one slot and come at least ramp_interval cycles after
  // the pin last changed, because the ramp count restarts at every change.
  task automatic release_and_stay(string what, longint unsigned from, bit paced = 1'b0);
    int unsigned n = 0;
    int unsigned bad = 0;
    int unsigned fast_rises = 0;
    int unsigned rises = 0;
    int last[MaxCores];
    longint last_change[MaxCores];
    string profile = "";
    foreach (last[c]) begin
      last[c] = int'(env.vif.core_out[c].dispatch);
      last_change[c] = -1;
    end
    while (!pins_free() && n < release_limit) begin
      env.wait_cycles(1);
      n++;
      foreach (last[c]) begin
        int now = int'(env.vif.core_out[c].dispatch);
        longint gap = longint'(env.vif.cycle) - last_change[c];
        if (now > last[c]) begin
          bit fast = (now != last[c] + 1) || (last_change[c] >= 0 && gap < longint'(ramp_interval));
          rises++;
          if (fast) fast_rises++;
          if (paced && fast_rises <= 3)
            check(!fast, $sformatf("%s: core %0d dispatch rose from %0d to %0d in cycle %0d, %0d cycles after its last change",
                                   what, c, last[c], now, env.vif.cycle, gap));
          if (c == 0) profile = {profile, (profile == "") ? "" : ", ", $sformatf("%0d at %0d", now, env.vif.cycle - from)};
        end
        if (now != last[c]) last_change[c] = longint'(env.vif.cycle);
        last[c] = now;
      end
    end
    check(pins_free(), $sformatf("%s: pins not free %0d cycles after the release started", what, release_limit));
    progress($sformatf("%s: every pin at dispatch 15 and stretch 0 %0d cycles after cycle %0d", what,
                       env.vif.cycle - from, from));
    if (profile == "") profile = "none";
    progress($sformatf("%s: dispatch rises of core 0 (value at cycles after %0d): %s; %0d rises over all cores, %0d faster than one slot per %0d cycles",
                       what, from, profile, rises, fast_rises, ramp_interval));
    if (paced) check(fast_rises == 0 && rises > 0, $sformatf("%s: %0d rises, %0d of them unpaced", what, rises, fast_rises));
    for (int k = 0; k < int'(stay); k++) begin
      env.wait_cycles(1);
      if (!pins_free()) bad++;
    end
    check(bad == 0, $sformatf("%s: pins limited or stretched again in %0d of the %0d cycles after the release", what,
                              bad, stay));
  endtask

  // Events and prediction cycles of a span, per domain
  task automatic pred_counts(output int unsigned events[MaxDomains], output int unsigned cycles[MaxDomains]);
    read_pred_counters(CntPredEvt, events);
    read_pred_counters(CntPredDom, cycles);
  endtask

  function void expect_events(string what, int unsigned e0[MaxDomains], int unsigned e1[MaxDomains],
                              int unsigned c0[MaxDomains], int unsigned c1[MaxDomains], int unsigned expected);
    for (int d = 0; d < int'(MaxDomains); d++) begin
      check(e1[d] - e0[d] == expected, $sformatf("%s: domain %0d %0d prediction events, expected %0d", what, d,
                                                 e1[d] - e0[d], expected));
      if (expected == 0)
        check(c1[d] == c0[d], $sformatf("%s: domain %0d %0d cycles at a prediction level", what, d, c1[d] - c0[d]));
    end
    progress($sformatf("%s: domain 0 %0d prediction events and %0d prediction cycles", what, e1[0] - e0[0],
                       c1[0] - c0[0]));
  endfunction

  // Forced level 3 droop on every core, then the release at full demand
  task automatic droop_release(int unsigned action);
    string names[3] = '{"stretch", "throttle", "both"};
    string what = $sformatf("droop release in %s", names[action]);
    int unsigned e0[MaxDomains], e1[MaxDomains], c0[MaxDomains], c1[MaxDomains];
    longint unsigned from;
    set_mode(action, 1'b1);
    expect_free($sformatf("%s, before the droop", what));
    pred_counts(e0, c0);
    progress($sformatf("%s: every core forced to count 2 for %0d cycles", what, droop_cycles));
    foreach (env.det[c]) env.det[c].force_count = 2;
    env.wait_cycles(droop_cycles);
    for (int c = 0; c < int'(MaxCores); c++)
      check(env.vif.core_out[c].stretch == ((action == 1) ? 2'd0 : 2'd3) &&
            env.vif.core_out[c].dispatch == ((action == 0) ? 4'd15 : 4'd4),
            $sformatf("%s: core %0d stretch %0d dispatch %0d during the droop", what, c,
                      env.vif.core_out[c].stretch, env.vif.core_out[c].dispatch));
    foreach (env.det[c]) env.det[c].force_count = -1;
    from = env.vif.cycle;
    release_and_stay(what, from);
    settle_counters();
    pred_counts(e1, c1);
    expect_events(what, e0, e1, c0, c1, 0);
  endtask

  virtual task run();
    int unsigned e0[MaxDomains], e1[MaxDomains], c0[MaxDomains], c1[MaxDomains];
    longint unsigned from;
    setup_pred();
    set_mode(0, 1'b1);

    // Prediction release: the step is predicted once, then the level falls to 0 under full demand
    pred_counts(e0, c0);
    from = env.vif.cycle + 20;
    foreach (env.core[c]) env.core[c].load_step(light, full, rise, from);
    progress($sformatf("prediction release: every core from %0d to %0d slots over %0d cycles, then held at %0d",
                       light, full, rise, full));
    env.wait_cycles(60);
    check(!pins_free(), "prediction release: the step was not predicted");
    release_and_stay("prediction release", from, 1'b1);
    settle_counters();
    pred_counts(e1, c1);
    expect_events("prediction release", e0, e1, c0, c1, 1);

    // Droop release in each action, every core still at full demand
    for (int action = 0; action < 3; action++) droop_release(action);
  endtask
endclass
