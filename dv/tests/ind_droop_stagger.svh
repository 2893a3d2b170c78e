// Release stagger of the droop response at the pins

`include "ind_droop_common.svh"

class ind_droop_stagger extends ind_droop_base;
  localparam int unsigned Period = 4000;
  localparam int unsigned ResetLevel1Count = 10;  // requests level 1 at the reset thresholds and baseline

  typedef struct {
    int unsigned core;
    longint unsigned offset;
    int unsigned level;
  } step_t;

  longint unsigned first_boundary;
  bit running = 1'b0;
  bit forced[MaxDomains];
  int unsigned random_droops = 0, setting_changes = 0;
  int unsigned schedules = 0, first_cycle_accesses = 0, action_checks = 0;

  function new(kpc_env env);
    super.new(env, "ind_droop_stagger", 1'b0);
  endfunction

  // Stretch pins of the cycle just sampled
  function int unsigned stretch_now(int unsigned c);
    return env.snap.core_out[c].stretch;
  endfunction

  // Wait until every core of a domain shows a level at the pins
  task automatic wait_domain_level(int unsigned d, int unsigned level, int unsigned limit, string what);
    int unsigned n = 0;
    bit done;
    do begin
      @(env.sampled);
      n++;
      done = 1'b1;
      for (int c = 4 * d; c < 4 * d + 4; c++) if (stretch_now(c) != level) done = 1'b0;
    end while (!done && n < limit);
    check(done, $sformatf("%s: domain %0d not at level %0d within %0d cycles", what, d, level, limit));
  endtask

  // Wait until no core of the listed domains is stretched
  task automatic wait_quiet(int unsigned first, int unsigned last, int unsigned limit, string what);
    int unsigned n = 0;
    bit busy;
    do begin
      @(env.sampled);
      n++;
      busy = 1'b0;
      for (int c = 4 * first; c < 4 * last + 4; c++) if (stretch_now(c) != 0) busy = 1'b1;
    end while (busy && n < limit);
    check(!busy, $sformatf("%s: still stretched %0d cycles later", what, limit));
  endtask

  // Thresholds, baselines, hold times and ceilings of every domain
  task automatic program_domains(int unsigned hold_time, int unsigned ceiling);
    for (int d = 0; d < int'(MaxDomains); d++) begin
      wr(dom_addr(d, DomDroopThr), droop_thr_value());
      wr(dom_addr(d, DomHoldTime), hold_time);
      wr(dom_addr(d, DomPropCeil), ceiling);
      for (int i = 0; i < int'(BaselineEntries); i++) wr(baseline_addr(d, i), base_count);
    end
  endtask

  // Release steps of a domain recorded from a cycle on, against a list relative to the first step
  function void check_schedule(string what, int unsigned d, longint unsigned since, step_t want[$],
                               output longint unsigned first);
    ind_release_check::change_t got[$];
    first = 0;
    // Take the steps in order of cycle, then core
    foreach (rc.changes[i]) begin
      ind_release_check::change_t ch = rc.changes[i];
      int pos;
      if (ch.core / 4 != d || ch.cycle < since || ch.to >= ch.from) continue;
      pos = got.size();
      while (pos > 0 && (got[pos-1].cycle > ch.cycle || (got[pos-1].cycle == ch.cycle && got[pos-1].core > ch.core)))
        pos--;
      got.insert(pos, ch);
    end
    schedules++;
    check(got.size() == want.size(), $sformatf("%s: %0d release steps in domain %0d, expected %0d", what,
                                               got.size(), d, want.size()));
    if (got.size() == 0) return;
    first = got[0].cycle;
    for (int i = 0; i < want.size() && i < got.size(); i++)
      check(got[i].core == want[i].core && got[i].cycle - first == want[i].offset && got[i].to == want[i].level,
            $sformatf("%s: step %0d is core %0d to level %0d at +%0d, expected core %0d to level %0d at +%0d", what,
                      i, got[i].core, got[i].to, got[i].cycle - first, want[i].core, want[i].level,
                      want[i].offset));
  endfunction

  function step_t step(int unsigned core, longint unsigned offset, int unsigned level);
    step_t s;
    s.core = core;
    s.offset = offset;
    s.level = level;
    return s;
  endfunction

  // Four cores of a fresh domain due together: with p at 3 the positions take the slot in order
  function void staggered_list(int unsigned d, int unsigned level, int unsigned hold_time, int unsigned stagger,
                               ref step_t want[$]);
    int unsigned h = (hold_time == 0) ? 1 : hold_time;
    want.delete();
    if (stagger == 0) begin
      for (int m = 0; m < int'(level); m++)
        for (int k = 0; k < 4; k++) want.push_back(step(4 * d + k, m * h, level - 1 - m));
    end else begin
      for (int j = 0; j < 4 * int'(level); j++)
        want.push_back(step(4 * d + j % 4, longint'(j) * stagger, level - 1 - j / 4));
    end
  endfunction

  // Whole domain to a level and released, steps against the release rule
  task automatic domain_release(string what, int unsigned d, int unsigned level, int unsigned hold_time,
                                int unsigned stagger);
    step_t want[$];
    longint unsigned since, released, first;
    int unsigned span = (stagger == 0) ? level * ((hold_time == 0) ? 1 : hold_time)
                                       : (4 * level - 1) * stagger + hold_time;
    progress($sformatf("%s: domain %0d from level %0d, hold time %0d, release stagger %0d", what, d, level,
                       hold_time, stagger));
    wr(RegReleaseStagger, stagger);
    wr(dom_addr(d, DomHoldTime), hold_time);
    wr(dom_addr(d, DomPropCeil), 3);
    since = env.vif.cycle;
    rc.set_quiet(d, 1'b0, env.vif.cycle);
    force_cores(4 * d, 4 * d + 3, count_for_level(level));
    wait_domain_level(d, level, 10, what);
    env.wait_cycles(5);
    force_cores(4 * d, 4 * d + 3, 63);
    released = env.vif.cycle;
    rc.set_quiet(d, 1'b1, env.vif.cycle);
    env.wait_cycles(span + 40);
    env.flush();
    staggered_list(d, level, hold_time, stagger, want);
    check_schedule(what, d, since, want, first);
    check(first >= released + hold_time && first <= released + hold_time + 6, $sformatf(
          "%s: first release step %0d cycles after the codes returned, hold time %0d, the slot must be free",
          what, first - released, hold_time));
    progress($sformatf("%s: %0d release steps from cycle %0d, first %0d cycles after the codes returned", what,
                       want.size(), first, first - released));
  endtask

  // A waiting core rises again: it loses its turn and counts its hold time anew
  task automatic raise_while_waiting();
    step_t want[$];
    longint unsigned since, t0 = 0, first;
    int unsigned d = 3;
    progress("raise while waiting: domain 3 from level 2 without propagation, hold time 20, release stagger 200");
    wr(RegReleaseStagger, 200);
    wr(dom_addr(d, DomHoldTime), 20);
    wr(dom_addr(d, DomPropCeil), 0);
    since = env.vif.cycle;
    rc.set_quiet(d, 1'b0, env.vif.cycle);
    force_cores(12, 15, count_for_level(2));
    wait_domain_level(d, 2, 10, "raise while waiting");
    env.wait_cycles(5);
    force_cores(12, 15, 63);

    // First step of core 12, then core 14 raised to level 3 while it waits
    for (int n = 0; n < 100 && t0 == 0; n++) begin
      @(env.sampled);
      if (stretch_now(12) == 1) t0 = env.snap.cycle;
    end
    check(t0 != 0, "raise while waiting: core 12 did not step");
    while (env.snap.cycle < t0 + 50) @(env.sampled);
    check(stretch_now(13) == 2 && stretch_now(14) == 2 && stretch_now(15) == 2,
          $sformatf("raise while waiting: cores 13 to 15 at %0d %0d %0d 50 cycles after the first step, expected 2 waiting",
                    stretch_now(13), stretch_now(14), stretch_now(15)));
    force_core(14, count_for_level(3));
    for (int n = 0; n < 10 && stretch_now(14) != 3; n++) @(env.sampled);
    check(stretch_now(14) == 3, "raise while waiting: core 14 did not rise to level 3 at once");
    while (env.snap.cycle < t0 + 420) @(env.sampled);
    force_core(14, 63);
    while (env.snap.cycle < t0 + 1700) @(env.sampled);
    env.flush();

    // Core 15 takes the turn core 14 lost; core 14 steps from 3 when its turn comes again
    want = '{step(12, 0, 1), step(13, 200, 1), step(15, 400, 1), step(12, 600, 0), step(13, 800, 0),
             step(14, 1000, 2), step(15, 1200, 0), step(14, 1400, 1), step(14, 1600, 0)};
    check_schedule("raise while waiting", d, since, want, first);
    wr(dom_addr(d, DomPropCeil), 3);
  endtask

  // Random droops on one domain, each ended by a release of the whole domain
  task automatic droop_gen(int unsigned d);
    while (running) begin
      int unsigned n = $urandom_range(1, 4);
      int unsigned offset = $urandom_range(0, 3);
      rc.set_quiet(d, 1'b0, env.vif.cycle);
      forced[d] = 1'b1;
      for (int k = 0; k < int'(n); k++) force_core(4 * d + (k + offset) % 4, count_for_level($urandom_range(1, 3)));
      random_droops++;
      env.wait_cycles($urandom_range(5, 200));
      force_cores(4 * d, 4 * d + 3, 63);
      forced[d] = 1'b0;
      rc.set_quiet(d, 1'b1, env.vif.cycle);
      env.wait_cycles($urandom_range(20, 2500));
    end
  endtask

  // Hold times, ceilings and stagger changed now and then, quiet spans restarted after each change
  task automatic settings_gen(int unsigned skip_domain);
    while (running) begin
      int unsigned holds[MaxDomains];
      env.wait_cycles($urandom_range(2000, 5000));
      if (!running) break;

      // End the open quiet spans, so that no checked gap holds a change
      foreach (holds[d]) rc.set_quiet(d, 1'b0, env.vif.cycle);
      foreach (holds[d]) begin
        holds[d] = $urandom_range(0, 120);
        if (d == skip_domain) continue;
        wr(dom_addr(d, DomHoldTime), holds[d]);
        wr(dom_addr(d, DomPropCeil), $urandom_range(0, 3));
      end
      random_stagger(holds[$urandom_range(0, MaxDomains - 1)]);
      setting_changes++;
      foreach (holds[d]) begin
        rc.set_quiet(d, 1'b0, env.vif.cycle);
        if (!forced[d] && d != skip_domain) rc.set_quiet(d, 1'b1, env.vif.cycle);
      end
    end
  endtask

  // Action changed at a period boundary while the cores of domain 4 wait
  task automatic action_while_waiting();
    int unsigned d = 4;
    logic [31:0] disp = env.reg_ref.get(RegDroopDisp);
    longint unsigned b = first_boundary + Period;
    longint unsigned since, released, first;
    int unsigned level_prev[4];
    step_t want[$];
    while (b < env.vif.cycle + 600) b += Period;
    progress($sformatf("action change while waiting: domain 4 from level 3, hold time 20, release stagger 200, throttle from the boundary at cycle %0d",
                       b));
    wr(RegReleaseStagger, 200);
    wr(dom_addr(d, DomHoldTime), 20);
    wr(dom_addr(d, DomPropCeil), 3);
    wr(RegMode, 32'h110);
    while (env.vif.cycle < b - 300) @(env.sampled);
    since = env.vif.cycle;
    rc.set_quiet(d, 1'b0, env.vif.cycle);
    force_cores(16, 19, count_for_level(3));
    wait_domain_level(d, 3, 10, "action change while waiting");
    env.wait_cycles(5);
    force_cores(16, 19, 63);
    released = env.vif.cycle;
    rc.set_quiet(d, 1'b1, env.vif.cycle);

    // Stretch alone before the boundary, stretch and the droop limit after it while the levels last
    while (env.snap.cycle < b - 20) @(env.sampled);
    for (int c = 16; c < 20; c++) begin
      action_checks++;
      check(stretch_now(c) > 0 && env.snap.core_out[c].dispatch == 15, $sformatf(
            "action change while waiting: core %0d stretch %0d dispatch %0d before the boundary, expected a level and 15",
            c, stretch_now(c), env.snap.core_out[c].dispatch));
    end
    // Dispatch follows the level of the cycle before
    foreach (level_prev[c]) level_prev[c] = stretch_now(16 + c);
    for (int n = 0; n < 2000; n++) begin
      @(env.sampled);
      for (int c = 16; c < 20; c++) begin
        int unsigned level = level_prev[c-16];
        int unsigned limit = (disp >> (4 * level)) & 4'hF;
        level_prev[c-16] = stretch_now(c);
        if (level == 0 || env.snap.cycle < b + 10) continue;
        action_checks++;
        check(env.snap.core_out[c].dispatch == limit, $sformatf(
              "action change while waiting: cycle %0d core %0d at level %0d in the cycle before with dispatch %0d, expected the throttle limit %0d of the new action",
              env.snap.cycle, c, level, env.snap.core_out[c].dispatch, limit));
      end
    end
    env.wait_cycles(300);
    for (int c = 16; c < 20; c++)
      check(env.vif.core_out[c].stretch == 0 && env.vif.core_out[c].dispatch == disp[3:0], $sformatf(
            "action change while waiting: core %0d stretch %0d dispatch %0d after the release, expected 0 and %0d",
            c, env.vif.core_out[c].stretch, env.vif.core_out[c].dispatch, disp[3:0]));
    env.flush();
    staggered_list(d, 3, 20, 200, want);
    check_schedule("action change while waiting", d, since, want, first);
    progress($sformatf("action change while waiting: %0d pin checks of the union of both actions, first step at cycle %0d, %0d cycles before the boundary",
                       action_checks, first, b - first));
    check(first < b && b < first + 11 * 200, "action change while waiting: the boundary did not fall while cores waited");
  endtask

  // Assert the reset pin between edges and release it at a falling edge
  task automatic block_reset(int unsigned cycles);
    @(negedge env.vif.clk);
    #($urandom_range(50, 2400));
    env.vif.rst_n = 1'b0;
    env.resets++;
    env.axi.epoch++;
    env.axi.bus_idle();
    env.vf_mon.block_reset();
    repeat (cycles) @(negedge env.vif.clk);
    env.vif.rst_n = 1'b1;
  endtask

  // Droop enable and a stagger read with their handshakes in the first cycle after release
  task automatic first_cycle_traffic(int unsigned resets_before);
    axi_status_e wst, rst;
    logic [31:0] v;
    int unsigned delay_max = env.axi.valid_delay_max;
    while (env.resets == resets_before) @(env.sampled);
    @(env.sampled);
    while (env.released_cycles < env.rst_sync_stages) @(env.sampled);
    env.axi.valid_delay_max = 0;
    fork
      env.axi.write(RegCtrl, 32'h1, wst, 4'hF, RequesterMgmt, 2);
      env.axi.read(RegReleaseStagger, v, rst, RequesterMgmt);
    join
    env.axi.valid_delay_max = delay_max;
    first_cycle_accesses++;
    check(wst == AxiOkay && rst == AxiOkay, $sformatf("accesses right after reset: write %s, read %s",
                                                      env.axi.status_name(wst), env.axi.status_name(rst)));
    check(v == 64, $sformatf("RELEASE_STAGGER read %0d in the first cycle after reset, expected 64", v));
    check(env.axi.last_write.hs_cycle == env.release_cycle + 1 && env.axi.last_read.hs_cycle == env.release_cycle + 1,
          $sformatf("handshakes in cycles %0d (write) and %0d (read), the first cycle after release is %0d",
                    env.axi.last_write.hs_cycle, env.axi.last_read.hs_cycle, env.release_cycle + 1));
    progress($sformatf("first cycle after release %0d: write and read handshakes in cycles %0d and %0d",
                       env.release_cycle + 1, env.axi.last_write.hs_cycle, env.axi.last_read.hs_cycle));
  endtask

  // Reset while cores wait, then the first release after reset finds the slot free
  task automatic reset_while_waiting();
    step_t want[$];
    longint unsigned since, released, first, t0 = 0;
    int unsigned at2 = 0, at3 = 0;
    int unsigned d = 6;
    longint unsigned b = first_boundary + Period;

    // Stretch action back from the next boundary, so that the levels show at the stretch pins
    wr(RegMode, 32'h100);
    while (b < env.vif.cycle + 10) b += Period;
    while (env.vif.cycle < b + 10) @(env.sampled);
    progress("reset while waiting: domain 6 from level 3, hold time 20, release stagger 200");
    wr(RegReleaseStagger, 200);
    wr(dom_addr(d, DomHoldTime), 20);
    wr(dom_addr(d, DomPropCeil), 3);
    rc.set_quiet(d, 1'b0, env.vif.cycle);
    force_cores(24, 27, count_for_level(3));
    wait_domain_level(d, 3, 10, "reset while waiting");
    env.wait_cycles(5);
    force_cores(24, 27, 63);
    for (int n = 0; n < 100 && t0 == 0; n++) begin
      @(env.sampled);
      for (int c = 24; c < 28; c++) if (stretch_now(c) == 2) t0 = env.snap.cycle;
    end
    while (env.snap.cycle < t0 + 60) @(env.sampled);
    for (int c = 24; c < 28; c++) begin
      if (stretch_now(c) == 2) at2++;
      if (stretch_now(c) == 3) at3++;
    end
    check(t0 != 0 && at2 == 1 && at3 == 3, $sformatf(
          "reset while waiting: %0d cores at level 2 and %0d at level 3 60 cycles after the first step, expected 1 and 3",
          at2, at3));

    // Domain 5 asks for level 1 at the reset thresholds from the first cycle droop is enabled
    rc.set_quiet(5, 1'b0, env.vif.cycle);
    force_cores(20, 23, ResetLevel1Count);
    fork
      block_reset($urandom_range(1, 6));
      first_cycle_traffic(env.resets);
    join
    for (int c = 0; c < int'(MaxCores); c++)
      check(env.vif.core_out[c].stretch == 0 || c / 4 == 5, $sformatf(
            "reset while waiting: core %0d stretch %0d after the reset", c, env.vif.core_out[c].stretch));

    // Stagger above the reset hold time: a slot that were not free would hold the first step
    since = env.vif.cycle;
    wr(RegReleaseStagger, 300);
    wait_domain_level(5, 1, 20, "after the reset");
    env.wait_cycles(5);
    force_cores(20, 23, 63);
    released = env.vif.cycle;
    rc.set_quiet(5, 1'b1, env.vif.cycle);
    env.wait_cycles(3 * 300 + 64 + 40);
    env.flush();
    staggered_list(5, 1, 64, 300, want);
    check_schedule("first release after reset", 5, since, want, first);
    check(first >= released + 64 && first <= released + 64 + 6, $sformatf(
          "first release after reset: first step %0d cycles after the codes returned, hold time 64, the slot must be free",
          first - released));
    progress($sformatf("first release after reset: 4 steps 300 cycles apart from cycle %0d, %0d cycles after the codes returned",
                       first, first - released));
  endtask

  virtual task run();
    progress("reset, every detector at the full count");
    droop_start();
    first_boundary = env.release_cycle + 39999;
    rc.record = 1'b1;
    rd_check(RegReleaseStagger, 64, "RELEASE_STAGGER after reset");
    short_timebase(200, 20);
    wr(RegIdleThr, 0);
    program_domains(16, 3);
    wr(RegCtrl, 32'h1);
    env.wait_cycles(20);

    // Directed release episodes on fresh domains
    domain_release("reset stagger", 0, 3, 16, 64);
    domain_release("hold time shorter than the stagger", 1, 3, 100, 200);
    domain_release("stagger off", 2, 3, 30, 0);
    raise_while_waiting();

    // Random droops, hold times and staggers until the action episode
    progress("random droops on domains 0 to 3 and 5 to 7, settings changed every few thousand cycles");
    running = 1'b1;
    fork
      droop_gen(0);
      droop_gen(1);
      droop_gen(2);
      droop_gen(3);
      droop_gen(5);
      droop_gen(6);
      droop_gen(7);
      settings_gen(4);
      begin
        while (env.vif.cycle < first_boundary + 2000) begin
          env.wait_cycles(5000);
          env.flush();
          progress($sformatf("%0d random droops, %0d setting changes, %0d release steps in the model, %0d waits, %0d errors",
                             random_droops, setting_changes, dm.release_steps, dm.wait_starts, env.errors()));
        end
        running = 1'b0;
      end
    join
    force_cores(0, MaxCores - 1, 63);
    wait_quiet(0, MaxDomains - 1, 8000, "random droops");

    action_while_waiting();
    reset_while_waiting();

    env.wait_cycles(200);
    release_report();
    check(schedules == 6 && first_cycle_accesses == 1, $sformatf("%0d step schedules checked, %0d first-cycle accesses",
                                                                schedules, first_cycle_accesses));
    check(dm.wait_starts >= 50 && dm.unstaggered_steps >= 12, $sformatf(
          "only %0d waits and %0d steps with the stagger off", dm.wait_starts, dm.unstaggered_steps));
    for (int k = 0; k < 4; k++)
      check(dm.grants_at[k] >= 10 && rc.steps_at[k] >= 10, $sformatf(
            "position %0d took the slot %0d times in the model and %0d at the pins", k, dm.grants_at[k], rc.steps_at[k]));
    check(rc.hold_checks >= 100 && rc.spacing_checks >= 100 && rc.bound_checks >= 50, $sformatf(
          "%0d hold checks, %0d spacing checks, %0d gaps within the bound", rc.hold_checks, rc.spacing_checks,
          rc.bound_checks));
    progress($sformatf("longest gap between steps of one core %0d cycles, bound %0d", rc.max_gap, rc.max_gap_bound));
    span_report();
  endtask
endclass
