// Droop response tests against the PDN plant and the droop reference model

`ifndef KPC_DROOP_TEST_SVH
`define KPC_DROOP_TEST_SVH

// Paced release of one domain by the release rule, every target at 0 from one cycle on.
// Cycles are pin cycles: a step granted in cycle t shows at the stretch pin from t + 1.
class kpc_release_rule;
  int unsigned     hold;
  int unsigned     stagger;
  int              pointer = 3;         // position of the last grant, -1 while unknown
  bit              granted = 1'b0;      // a grant since reset
  longint unsigned last_grant = 0;
  longint unsigned step_at[4][$];       // pin cycles of each position's steps

  // Release slot free in cycle t
  function bit slot_free(longint unsigned t);
    return stagger == 0 || !granted || t >= last_grant + longint'(stagger);
  endfunction

  // Longest time between two steps of one core with its target below its level throughout
  function longint unsigned bound();
    longint unsigned h = (hold == 0) ? 1 : hold;
    longint unsigned a = h + 3 * longint'(stagger), b = 4 * longint'(stagger);
    return (a > b) ? a : b;
  endfunction

  // Step every position down from its level, the targets at 0 from cycle t0 with K at 0
  function void run(longint unsigned t0, int unsigned level[4]);
    int unsigned l[4];
    longint unsigned zero_at[4];
    int unsigned h = (hold == 0) ? 1 : hold;
    int unsigned left = 0;
    longint unsigned t = t0;
    foreach (l[k]) begin
      l[k] = level[k];
      left += level[k];
      zero_at[k] = t0;
      step_at[k].delete();
    end
    while (left > 0) begin
      bit due[4];
      int unsigned n = 0;
      int from = pointer;
      foreach (due[k]) due[k] = l[k] > 0 && t - zero_at[k] + 1 >= longint'(h);

      // Every due core without the stagger, else the first due after the pointer
      for (int i = 1; i <= 4; i++) begin
        int k = (from < 0) ? i - 1 : (from + i) % 4;
        if (!due[k] || (stagger != 0 && (n > 0 || !slot_free(t)))) continue;
        l[k]--;
        left--;
        zero_at[k] = t + 1;
        step_at[k].push_back(t + 1);
        n++;
        if (n == 1) pointer = k;
      end
      if (n > 0) begin
        granted = 1'b1;
        last_grant = t;
      end
      if (n > 1) pointer = -1;
      t++;
    end
  endfunction

  // First difference between seen and expected steps, empty if none
  function string compare(longint unsigned seen[4][$]);
    for (int k = 0; k < 4; k++) begin
      if (seen[k].size() != step_at[k].size())
        return $sformatf("position %0d took %0d steps, expected %0d at %s", k, seen[k].size(), step_at[k].size(),
                         cycles_text(step_at[k]));
      foreach (seen[k][i])
        if (seen[k][i] != step_at[k][i])
          return $sformatf("position %0d step %0d in cycle %0d, expected %0d (expected steps %s, seen %s)", k, i + 1,
                           seen[k][i], step_at[k][i], cycles_text(step_at[k]), cycles_text(seen[k]));
    end
    return "";
  endfunction

  // Spacing rules on seen steps: a core at least H apart and within the bound, the domain S apart
  function string spacing(longint unsigned seen[4][$]);
    longint unsigned all[$];
    longint unsigned h = (hold == 0) ? 1 : hold;
    for (int k = 0; k < 4; k++) begin
      for (int i = 1; i < seen[k].size(); i++) begin
        if (seen[k][i] - seen[k][i-1] < h)
          return $sformatf("position %0d steps %0d cycles apart, hold %0d", k, seen[k][i] - seen[k][i-1], h);
        if (stagger != 0 && seen[k][i] - seen[k][i-1] > bound())
          return $sformatf("position %0d steps %0d cycles apart, bound %0d", k, seen[k][i] - seen[k][i-1], bound());
      end
      foreach (seen[k][i]) all.push_back(seen[k][i]);
    end
    all.sort();
    for (int i = 1; i < all.size() && stagger != 0; i++)
      if (all[i] - all[i-1] < longint'(stagger))
        return $sformatf("domain steps in cycles %0d and %0d, stagger %0d", all[i-1], all[i], stagger);
    return "";
  endfunction

  static function string cycles_text(longint unsigned q[$]);
    string s = "";
    foreach (q[i]) s = {s, (i == 0) ? "" : " ", $sformatf("%0d", q[i])};
    return (s == "") ? "none" : s;
  endfunction
endclass

class kpc_droop_base extends kpc_test_base;
  int unsigned base_count = 24;           // baseline ones count of every entry
  int unsigned thr[3] = '{12, 8, 4};      // margin of levels 1, 2, 3
  int unsigned hyst = 2;
  int unsigned nominal = 40;              // detector count at light load
  longint unsigned first_boundary;
  int unsigned period_cycles = 4000;
  bit          program_domains = 1'b1;   // clear to run on the reset values of the domain registers

  function new(kpc_env env, string name);
    super.new(env, name);
    env.add_droop_model();
  endfunction

  // Count that requests exactly this level with the thresholds above
  function int unsigned count_for_level(int unsigned level, int unsigned b = 0);
    if (b == 0) b = base_count;
    case (level)
      0: return b + thr[0] + hyst + 2;
      1: return b + thr[1] + 1;
      2: return b + thr[2] + 1;
      default: return b + thr[2] - 2;
    endcase
  endfunction

  function logic [31:0] droop_thr_value();
    return {2'b0, 6'(hyst), 2'b0, 6'(thr[2]), 2'b0, 6'(thr[1]), 2'b0, 6'(thr[0])};
  endfunction

  // Next period boundary at or after a cycle, with the short timebase active
  function longint unsigned next_boundary(longint unsigned after);
    longint unsigned b = first_boundary;
    while (b < after) b += period_cycles;
    return b;
  endfunction

  // Reset, shorten the timebase and program the droop path
  task automatic setup_droop(int unsigned action = 0, bit wait_boundary = 1'b1);
    env.set_activity(0, MaxCores - 1, 0.1);
    foreach (env.det[c]) env.det[c].zero_count = '{default: base_count};
    start();
    first_boundary = env.release_cycle + 39999;
    short_timebase(200, 20);
    wr(RegIdleThr, 0);
    wr(RegRampInterval, 0);
    wr(RegStaggerInterval, 0);
    for (int d = 0; d < MaxDomains && program_domains; d++) begin
      wr(dom_addr(d, DomDroopThr), droop_thr_value());
      wr(dom_addr(d, DomHoldTime), 16);
      for (int i = 0; i < BaselineEntries; i++) wr(baseline_addr(d, i), base_count);
    end
    wr(RegMode, 32'h100 | (action << 4));
    env.wait_cycles(300);
    env.calibrate_detectors(nominal);
    foreach (env.det[c]) env.det[c].bubble_pct = 10;
    wr(RegCtrl, 32'h1);
    env.wait_cycles(50);
    env.droop.exact_from = env.vif.cycle;
    if (wait_boundary) begin
      progress($sformatf("waiting for the first boundary at cycle %0d", first_boundary));
      while (env.vif.cycle < first_boundary + 10) env.wait_cycles(100);
    end
    progress("droop path configured");
  endtask

  // Drive a forced count on a set of cores
  function void force_cores(int unsigned first, int unsigned last, int count);
    for (int unsigned c = first; c <= last; c++) env.det[c].force_count = count;
  endfunction

  // Wait until every core is back at stretch 0
  task automatic wait_quiet(int unsigned limit);
    int unsigned n = 0;
    bit busy;
    do begin
      busy = 1'b0;
      foreach (env.vif.core_out[c]) if (env.vif.core_out[c].stretch != 0) busy = 1'b1;
      env.wait_cycles(1);
      n++;
    end while (busy && n < limit);
    check(!busy, $sformatf("stretch still active %0d cycles after the droop ended", limit));
  endtask

  // The stimulus must have exercised the path
  function void check_activity(int unsigned min_onsets, int unsigned min_level);
    env.flush();
    check(env.droop.crossings >= min_onsets, $sformatf("only %0d stretch onsets seen, expected at least %0d",
                                                       env.droop.crossings, min_onsets));
    check(env.droop.max_level_seen >= min_level, $sformatf("highest level %0d, expected at least %0d",
                                                           env.droop.max_level_seen, min_level));
  endfunction
endclass

// Random load steps on the PDN plant, including all 32 cores at once
class kpc_droop_step_test extends kpc_droop_base;
  function new(kpc_env env);
    super.new(env, "kpc_droop_step_test");
  endfunction

  virtual task run();
    int unsigned rounds = 40;
    void'($value$plusargs("ROUNDS=%d", rounds));
    setup_droop(0);
    for (int round = 0; round < int'(rounds); round++) begin
      int unsigned scope = $urandom_range(0, 3);
      real a = 0.6 + 0.4 * real'($urandom_range(0, 100)) / 100.0;
      int unsigned first, last;

      // Change action, hold times, propagation and limits now and then
      if (round % 8 == 7) begin
        int unsigned act = $urandom_range(0, 2);
        wr(RegMode, 32'h100 | (act << 4));
        wr(RegDroopDisp, {16'h0, 4'($urandom_range(1, 6)), 4'($urandom_range(5, 10)), 4'($urandom_range(9, 14)), 4'hF});
        for (int d = 0; d < MaxDomains; d++) begin
          wr(dom_addr(d, DomHoldTime), $urandom_range(0, 120));
          wr(dom_addr(d, DomPropCeil), $urandom_range(0, 3));
        end
        progress($sformatf("action %0d from the next boundary", act));
      end

      case (scope)
        0: begin
          first = $urandom_range(0, MaxCores - 1);
          last = first;
        end
        1: begin
          first = 4 * $urandom_range(0, MaxDomains - 1);
          last = first + 3;
        end
        2: begin
          first = 0;
          last = MaxCores - 1;
        end
        default: begin
          first = $urandom_range(0, 15);
          last = first + $urandom_range(4, 16);
        end
      endcase
      progress($sformatf("round %0d: cores %0d to %0d step to activity %0.2f", round, first, last, a));
      env.set_activity(first, last, a);
      env.wait_cycles($urandom_range(50, 1500));
      env.set_activity(first, last, 0.1);
      env.wait_cycles($urandom_range(100, 1200));
    end
    check_activity(rounds / 2, 2);
  endtask
endclass

// Load steps and directed droops on the reset values of the domain registers
class kpc_droop_reset_regs_test extends kpc_droop_base;
  function new(kpc_env env);
    super.new(env, "kpc_droop_reset_regs_test");
    program_domains = 1'b0;
    base_count = 0;
    thr = '{12, 8, 4};
    nominal = 22;
  endfunction

  virtual task run();
    setup_droop(0, 1'b0);
    for (int round = 0; round < 30; round++) begin
      int unsigned c = $urandom_range(0, MaxCores - 1);
      if (round % 3 == 0) begin
        progress($sformatf("round %0d: all cores step", round));
        env.set_activity(0, MaxCores - 1, 1.0);
        env.wait_cycles($urandom_range(30, 600));
        env.set_activity(0, MaxCores - 1, 0.1);
      end else begin
        int unsigned n = $urandom_range(0, 11);
        progress($sformatf("round %0d: core %0d forced to count %0d", round, c, n));
        force_cores(c, c, n);
        env.wait_cycles($urandom_range(2, 300));
        force_cores(c, c, -1);
      end
      env.wait_cycles($urandom_range(200, 800));
    end
    check_activity(20, 3);
  endtask
endclass

// Droop-action change at a boundary during a sustained droop
class kpc_droop_action_test extends kpc_droop_base;
  function new(kpc_env env);
    super.new(env, "kpc_droop_action_test");
  endfunction

  // Check the pins of the drooping cores against the union of effects
  function void check_union(int unsigned first, int unsigned last, bit stretch_on, bit throttle_on, string what);
    logic [31:0] disp = 32'h36AF;
    for (int unsigned c = first; c <= last; c++) begin
      check(env.vif.core_out[c].stretch == (stretch_on ? 2'd3 : 2'd0),
            $sformatf("%s: core %0d stretch %0d, expected %0d", what, c, env.vif.core_out[c].stretch,
                      stretch_on ? 3 : 0));
      check(env.vif.core_out[c].dispatch == (throttle_on ? disp_t'(disp[15:12]) : 4'd15),
            $sformatf("%s: core %0d dispatch %0d, expected %0d", what, c, env.vif.core_out[c].dispatch,
                      throttle_on ? disp[15:12] : 15));
    end
  endfunction

  virtual task run();
    int unsigned pairs[6][2] = '{'{0, 1}, '{1, 0}, '{2, 0}, '{0, 2}, '{1, 2}, '{2, 1}};
    setup_droop(0);
    wr(RegDroopDisp, 32'h36AF);
    for (int d = 0; d < MaxDomains; d++) wr(dom_addr(d, DomPropCeil), 0);
    for (int k = 0; k < 6; k++) begin
      int unsigned from = pairs[k][0], to = pairs[k][1];
      bit [1:0] ef = kpc_droop_model::effects(from), et = kpc_droop_model::effects(to);
      longint unsigned b;
      int unsigned first = 8 * (k % 4), last = 8 * (k % 4) + 5;

      // Start from the old action
      wr(RegMode, 32'h100 | (from << 4));
      b = next_boundary(env.vif.cycle + 64);
      while (env.vif.cycle < b + 20) env.wait_cycles(1);
      progress($sformatf("sustained droop on cores %0d to %0d, action %0d to %0d", first, last, from, to));
      force_cores(first, last, count_for_level(3));
      env.wait_cycles(20);
      check_union(first, last, ef[0], ef[1], "before the change");

      // Change at the next boundary while the droop lasts
      wr(RegMode, 32'h100 | (to << 4));
      b = next_boundary(env.vif.cycle + 64);
      while (env.vif.cycle < b + 8) env.wait_cycles(1);
      check_union(first, last, ef[0] | et[0], ef[1] | et[1], "after the change, droop sustained");

      // A core that starts its droop after the change takes the new action alone
      force_cores(last + 1, last + 1, count_for_level(3));
      env.wait_cycles(10);
      check_union(last + 1, last + 1, et[0], et[1], "droop started after the change");
      env.wait_cycles(200);
      check_union(first, last, ef[0] | et[0], ef[1] | et[1], "200 cycles after the change");

      // Release, then a fresh droop shows the new action alone
      force_cores(first, last + 1, -1);
      wait_quiet(2000);
      env.wait_cycles(20);
      force_cores(first, last, count_for_level(3));
      env.wait_cycles(10);
      check_union(first, last, et[0], et[1], "new droop after the release");
      force_cores(first, last, -1);
      wait_quiet(2000);
    end
    check_activity(12, 3);
  endtask
endclass

// Propagation across a domain on and off
class kpc_droop_prop_test extends kpc_droop_base;
  int unsigned propagated = 0;

  function new(kpc_env env);
    super.new(env, "kpc_droop_prop_test");
  endfunction

  virtual task run();
    setup_droop(0, 1'b0);
    foreach (env.det[c]) env.det[c].bubble_pct = 0;
    for (int round = 0; round < 24; round++) begin
      int unsigned d = $urandom_range(0, MaxDomains - 1);
      int unsigned c = 4 * d + $urandom_range(0, 3);
      int unsigned level = $urandom_range(1, 3);
      int unsigned ceil = round % 4;
      wr(dom_addr(d, DomPropCeil), ceil);
      wr(dom_addr(d, DomHoldTime), $urandom_range(4, 40));
      progress($sformatf("core %0d at level %0d, domain %0d ceiling %0d", c, level, d, ceil));
      force_cores(c, c, count_for_level(level));
      env.wait_cycles(8);
      foreach (env.vif.core_out[k]) begin
        int unsigned expect_level = (k == c) ? level : ((k / 4 == d) ? ((level < ceil) ? level : ceil) : 0);
        check(env.vif.core_out[k].stretch == level_t'(expect_level),
              $sformatf("core %0d stretch %0d, expected %0d", k, env.vif.core_out[k].stretch, expect_level));
        if (k != c && expect_level > 0) propagated++;
      end

      // Turn propagation off during the droop on odd rounds
      if (round % 2 == 1) wr(dom_addr(d, DomPropCeil), 0);
      env.wait_cycles($urandom_range(20, 200));
      force_cores(c, c, -1);
      wait_quiet(1000);
    end
    check(propagated >= 20, $sformatf("only %0d propagated stretches seen", propagated));
    check_activity(24, 3);
  endtask
endclass

// Hold-time extremes, the release stagger and a hold-time change during release
class kpc_droop_hold_test extends kpc_droop_base;
  int unsigned     stagger_reset = 64;
  kpc_release_rule rule[MaxDomains];

  function new(kpc_env env);
    super.new(env, "kpc_droop_hold_test");
    foreach (rule[d]) rule[d] = new();
  endfunction

  // Drive core c to level 3, release it and compare the steps of its domain with the release rule
  task automatic release_steps(int unsigned c, int unsigned hold, int unsigned stagger);
    int unsigned d = c / 4;
    int unsigned h = (hold == 0) ? 1 : hold;
    int unsigned level[4];
    int unsigned left = 0;
    level_t last[4];
    longint unsigned seen[4][$];
    longint unsigned t_rel, t_first, limit;
    string what = $sformatf("hold %0d stagger %0d core %0d", hold, stagger, c);
    kpc_release_rule r = rule[d];
    r.hold = hold;
    r.stagger = stagger;

    force_cores(c, c, count_for_level(3));
    env.wait_cycles(10);
    check(env.vif.core_out[c].stretch == 3, $sformatf("%s: not at level 3", what));
    for (int k = 0; k < 4; k++) begin
      level[k] = env.vif.core_out[4*d+k].stretch;
      last[k] = level_t'(level[k]);
      left += level[k];
    end
    force_cores(c, c, -1);
    t_rel = env.vif.cycle;
    limit = t_rel + 4 + h + longint'(left) * ((stagger == 0) ? longint'(h) : r.bound());

    // Follow every position of the domain down to 0
    while (left > 0 && env.vif.cycle < limit) begin
      @(posedge env.vif.clk);
      for (int k = 0; k < 4; k++) begin
        level_t now = env.vif.core_out[4*d+k].stretch;
        if (now == last[k]) continue;
        check(now + 1 == last[k], $sformatf("%s: core %0d stretch %0d after %0d", what, 4 * d + k, now, last[k]));
        seen[k].push_back(env.vif.cycle);
        if (now < last[k]) left -= int'(last[k] - now);
        last[k] = now;
      end
    end
    check(left == 0, $sformatf("%s: %0d levels left %0d cycles after the release", what, left, limit - t_rel));

    // The first step of the domain fixes the cycle the targets fell
    t_first = limit;
    foreach (seen[k]) if (seen[k].size() > 0 && seen[k][0] < t_first) t_first = seen[k][0];
    check(t_first >= t_rel + h && t_first <= t_rel + h + 4,
          $sformatf("%s: first step %0d cycles after the release, expected %0d to %0d", what, t_first - t_rel, h, h + 4));
    check(r.slot_free(t_first - 1), $sformatf("%s: release slot of domain %0d still taken at the first step", what, d));
    if (r.pointer < 0)
      foreach (seen[k]) if (seen[k].size() > 0 && seen[k][0] == t_first) r.pointer = (k + 3) % 4;
    r.run(t_first - h, level);
    check(r.compare(seen) == "", $sformatf("%s: %s", what, r.compare(seen)));
    check(r.spacing(seen) == "", $sformatf("%s: %s", what, r.spacing(seen)));
    for (int k = 0; k < 4; k++)
      if (seen[k].size() > 0)
        progress($sformatf("%s: core %0d from level %0d, steps at +%s", what, 4 * d + k, level[k],
                           offsets_text(seen[k], t_rel)));
  endtask

  function string offsets_text(longint unsigned q[$], longint unsigned from);
    string s = "";
    foreach (q[i]) s = {s, (i == 0) ? "" : ", +", $sformatf("%0d", q[i] - from)};
    return s;
  endfunction

  // The rule's own example: H of 100, S of 200, four cores due in cycle 0 with the pointer at 3
  function void check_rule_example();
    kpc_release_rule r = new();
    int unsigned level[4] = '{2, 1, 1, 1};
    longint unsigned grants[5] = '{0, 200, 400, 600, 800};
    r.hold = 100;
    r.stagger = 200;
    r.run(1000 - 99, level);
    check(r.step_at[0].size() == 2 && r.step_at[0][0] == 1000 + 1 + grants[0] && r.step_at[0][1] == 1000 + 1 + grants[4]
          && r.step_at[1][0] == 1000 + 1 + grants[1] && r.step_at[2][0] == 1000 + 1 + grants[2]
          && r.step_at[3][0] == 1000 + 1 + grants[3],
          $sformatf("release rule gives core 0 at %s, cores 1 to 3 at %s %s %s, expected grants 0, 800 and 200, 400, 600",
                    kpc_release_rule::cycles_text(r.step_at[0]), kpc_release_rule::cycles_text(r.step_at[1]),
                    kpc_release_rule::cycles_text(r.step_at[2]), kpc_release_rule::cycles_text(r.step_at[3])));
  endfunction

  virtual task run();
    int unsigned holds[7] = '{0, 1, 2, 3, 17, 1000, 65535};
    int unsigned stagger_holds[3] = '{1, 17, 100};
    check_rule_example();
    setup_droop(0, 1'b0);
    foreach (env.det[c]) env.det[c].bubble_pct = 0;
    for (int d = 0; d < MaxDomains; d++) wr(dom_addr(d, DomPropCeil), 0);

    // One core alone without the stagger steps exactly H apart
    wr(RegReleaseStagger, 0);
    foreach (holds[i]) begin
      int unsigned c = 4 * (i % MaxDomains) + (i % 4);
      wr(dom_addr(c / 4, DomHoldTime), holds[i]);
      release_steps(c, holds[i], 0);
    end

    // With the stagger its own last step holds the slot, so it steps max(H, S) apart
    wr(RegReleaseStagger, stagger_reset);
    foreach (stagger_holds[i]) begin
      int unsigned c = 4 * i + 3 - i;
      wr(dom_addr(c / 4, DomHoldTime), stagger_holds[i]);
      release_steps(c, stagger_holds[i], stagger_reset);
    end

    // Propagation brings the domain to level 3, its cores take the slot in turn
    progress("four cores of a domain released together under the stagger");
    wr(dom_addr(7, DomPropCeil), 3);
    wr(dom_addr(7, DomHoldTime), 17);
    release_steps(29, 17, stagger_reset);
    wr(dom_addr(6, DomPropCeil), 3);
    wr(dom_addr(6, DomHoldTime), 100);
    release_steps(24, 100, stagger_reset);
    wr(dom_addr(6, DomPropCeil), 0);
    wr(dom_addr(7, DomPropCeil), 0);

    // A shorter hold written during a release ends the running hold
    progress("hold time lowered during a release");
    wr(dom_addr(2, DomHoldTime), 1000);
    force_cores(8, 8, count_for_level(3));
    env.wait_cycles(10);
    force_cores(8, 8, -1);
    env.wait_cycles(400);
    check(env.vif.core_out[8].stretch == 3, "level left before the hold time");
    wr(dom_addr(2, DomHoldTime), 100);
    env.wait_cycles(10);
    check(env.vif.core_out[8].stretch == 2, $sformatf("stretch %0d after lowering the hold time, expected 2",
                                                      env.vif.core_out[8].stretch));
    wait_quiet(1000);

    // A target back at the level at the moment the hold expires restarts it
    progress("droop returns during a release");
    wr(dom_addr(3, DomHoldTime), 50);
    for (int n = 0; n < 20; n++) begin
      force_cores(12, 12, count_for_level(3));
      env.wait_cycles(6);
      force_cores(12, 12, count_for_level($urandom_range(0, 2)));
      env.wait_cycles($urandom_range(30, 120));
    end
    force_cores(12, 12, -1);
    wait_quiet(1000);
    check_activity(20, 3);
  endtask
endclass

// Staggered wake of every core of a domain leaving idle together
class kpc_droop_wake_test extends kpc_droop_base;
  function new(kpc_env env);
    super.new(env, "kpc_droop_wake_test");
  endfunction

  // First requesting position after p, wrapping
  function int next_turn(int p, bit [3:0] pending);
    for (int i = 1; i <= 4; i++) if (pending[(p + i) % 4]) return (p + i) % 4;
    return -1;
  endfunction

  // Wake one lead core per domain, then the other three of its domain together
  task automatic wake_after_lead(int unsigned stagger, int unsigned wake);
    longint unsigned first_rise[MaxCores];
    disp_t last[MaxCores];
    longint unsigned t0;
    bit all_full, all_idle;
    int unsigned n = 0;

    // Send every core idle
    wr(RegStaggerInterval, stagger);
    env.set_activity(0, MaxCores - 1, 0.0);
    do begin
      env.wait_cycles(1);
      n++;
      all_idle = 1'b1;
      foreach (env.vif.core_out[c]) if (env.vif.core_out[c].dispatch != disp_t'(wake)) all_idle = 1'b0;
    end while (!all_idle && n < 3000);
    check(all_idle, "not every core back at the wake level within 3,000 cycles");
    progress($sformatf("all cores idle, stagger %0d", stagger));

    // Wake the lead at position d % 4 of every domain
    foreach (first_rise[c]) begin
      first_rise[c] = 0;
      last[c] = disp_t'(wake);
    end
    for (int d = 0; d < MaxDomains; d++) env.set_activity(4 * d + d % 4, 4 * d + d % 4, 1.0);
    t0 = env.vif.cycle;

    // Wake the other three of a domain once its lead is granted
    do begin
      @(posedge env.vif.clk);
      all_full = 1'b1;
      foreach (env.vif.core_out[c]) begin
        disp_t v = env.vif.core_out[c].dispatch;
        if (v != last[c]) begin
          check(v == last[c] + 1, $sformatf("core %0d dispatch %0d after %0d", c, v, last[c]));
          if (first_rise[c] == 0) begin
            first_rise[c] = env.vif.cycle;
            if (c % 4 == (c / 4) % 4) begin
              for (int k = 0; k < 4; k++) if (k != c % 4) env.set_activity(c - c % 4 + k, c - c % 4 + k, 1.0);
            end
          end
          last[c] = v;
        end
        if (v != 15) all_full = 1'b0;
      end
    end while (!all_full && env.vif.cycle < t0 + longint'(6 * stagger + 4000));
    check(all_full, $sformatf("not every core reached dispatch 15 within %0d cycles", 6 * stagger + 4000));

    // Check the round-robin order from the lead
    for (int d = 0; d < MaxDomains; d++) begin
      int p = d % 4;
      bit [3:0] pending = 4'hF & ~(4'h1 << p);
      int order[$];
      longint unsigned prev = first_rise[4*d+p];
      for (int k = 0; k < 4; k++) if (pending[k]) order.push_back(k);
      order.sort() with (first_rise[4*d+item]);
      for (int i = 0; i < 3; i++) begin
        int expect_pos = next_turn(p, pending);
        longint unsigned t = first_rise[4*d+order[i]];
        check(order[i] == expect_pos,
              $sformatf("domain %0d: turn %0d after the lead at %0d went to position %0d, expected %0d", d, i + 1,
                        d % 4, order[i], expect_pos));
        check(t >= prev + longint'(stagger),
              $sformatf("domain %0d: position %0d started %0d cycles after the previous turn, stagger %0d", d,
                        order[i], int'(t - prev), stagger));
        pending[expect_pos] = 1'b0;
        p = expect_pos;
        prev = t;
      end
      progress($sformatf("domain %0d lead %0d at +%0d, then %0d +%0d, %0d +%0d, %0d +%0d", d, d % 4,
                         int'(first_rise[4*d+d%4] - t0), order[0], int'(first_rise[4*d+order[0]] - t0), order[1],
                         int'(first_rise[4*d+order[1]] - t0), order[2], int'(first_rise[4*d+order[2]] - t0)));
    end
  endtask

  virtual task run();
    int unsigned ramp = 20, stagger = 50, wake = 4;
    longint unsigned first_rise[MaxCores];
    longint unsigned last_step[MaxCores];
    disp_t last[MaxCores];
    longint unsigned t0;
    bit all_full;
    setup_droop(0, 1'b0);
    foreach (env.det[c]) env.det[c].force_count = 63;

    // Idle cores: no events with non-zero weights
    env.set_activity(0, MaxCores - 1, 0.0);
    for (int e = 0; e < NumEventsFixed; e++) wr(weight_addr(e), 2000);
    wr(RegIdleThr, 32'h100);
    wr(RegRampInterval, ramp);
    wr(RegStaggerInterval, stagger);
    wr(RegDispatchLevels, 32'h0400 | wake);
    env.droop.exact_from = 64'hFFFF_FFFF_FFFF_FFFF;
    env.wait_cycles(3 * 400);
    foreach (env.vif.core_out[c])
      check(env.vif.core_out[c].dispatch == disp_t'(wake), $sformatf("idle core %0d dispatch %0d, expected %0d", c,
                                                                    env.vif.core_out[c].dispatch, wake));

    // Every core of every domain leaves idle at the same window
    progress("all cores leave idle");
    env.set_activity(0, MaxCores - 1, 1.0);
    t0 = env.vif.cycle;
    foreach (first_rise[c]) begin
      first_rise[c] = 0;
      last_step[c] = 0;
      last[c] = disp_t'(wake);
    end
    do begin
      @(posedge env.vif.clk);
      all_full = 1'b1;
      foreach (env.vif.core_out[c]) begin
        disp_t v = env.vif.core_out[c].dispatch;
        if (v != last[c]) begin
          check(v == last[c] + 1, $sformatf("core %0d dispatch %0d after %0d", c, v, last[c]));
          if (first_rise[c] == 0) first_rise[c] = env.vif.cycle;
          else check(env.vif.cycle - last_step[c] == ramp,
                     $sformatf("core %0d ramp step %0d cycles after the previous one", c,
                               int'(env.vif.cycle - last_step[c])));
          last_step[c] = env.vif.cycle;
          last[c] = v;
        end
        if (v != 15) all_full = 1'b0;
      end
    end while (!all_full && env.vif.cycle < t0 + 3000);
    check(all_full, "not every core reached dispatch 15 within 3,000 cycles");

    // Wake starts within a domain are a stagger interval apart
    for (int d = 0; d < MaxDomains; d++) begin
      longint unsigned t[$];
      for (int k = 0; k < 4; k++) t.push_back(first_rise[4*d+k]);
      t.sort();
      for (int k = 1; k < 4; k++)
        check(t[k] - t[k-1] >= stagger, $sformatf("domain %0d: wake ramps %0d cycles apart, stagger %0d", d,
                                                 int'(t[k] - t[k-1]), stagger));
      progress($sformatf("domain %0d wake ramps start at +%0d +%0d +%0d +%0d", d, int'(t[0] - t0), int'(t[1] - t0),
                         int'(t[2] - t0), int'(t[3] - t0)));
    end

    // Contended turns after a lead at each position
    progress("lead core per domain, then the rest of the domain");
    wake_after_lead(1500, wake);
  endtask
endclass

// Droop during voltage and frequency transitions
class kpc_droop_dvfs_test extends kpc_droop_base;
  bit freq_mode;
  int unsigned during_v = 0, during_f = 0, baseline_probe = 0;

  function new(kpc_env env, bit freq_mode = 1'b0);
    super.new(env, "kpc_droop_vtrans_test");
    this.freq_mode = freq_mode;
    if (freq_mode) name = "kpc_droop_ftrans_test";
  endfunction

  // Baseline entry i of every domain rises with the ratio
  function int unsigned band_base(int unsigned i);
    return 16 + i;
  endfunction

  // Inject short droops while a handshake is open
  task automatic inject_during_transitions(longint unsigned end_cycle);
    while (env.vif.cycle < end_cycle) begin
      int unsigned d = $urandom_range(0, MaxDomains - 1);
      int unsigned c = 4 * d + $urandom_range(0, 3);
      bit v_open = env.vif.vr_req[d].req, f_open = env.vif.cg_req[d].req;
      if (f_open) begin
        int unsigned b_old = band_base(env.cg[d].ratio_now / 4);
        int unsigned b_new = band_base(env.vif.cg_req[d].ratio / 4);
        int unsigned b_max = (b_old > b_new) ? b_old : b_new;
        // A count between the two baselines' level-1 thresholds separates the two rules
        force_cores(c, c, b_max + thr[0] - 1);
        during_f++;
        if (b_old != b_new) baseline_probe++;
      end else if (v_open) begin
        force_cores(c, c, count_for_level($urandom_range(1, 3), band_base(env.cg[d].ratio_now / 4)));
        during_v++;
      end
      env.wait_cycles($urandom_range(3, 40));
      force_cores(c, c, -1);
      env.wait_cycles($urandom_range(1, 30));
    end
  endtask

  virtual task run();
    int unsigned ceilings[$] = '{40, 12, 36, 20, 63, 8, 28};
    setup_droop(0, 1'b0);
    foreach (env.vr[d]) env.vr[d].slew_cycles = 6;
    foreach (env.cg[d]) env.cg[d].lock_cycles = freq_mode ? 600 : 60;
    for (int d = 0; d < MaxDomains; d++)
      for (int i = 0; i < BaselineEntries; i++) wr(baseline_addr(d, i), band_base(i));
    foreach (env.det[c]) begin
      foreach (env.det[c].zero_count[i]) env.det[c].zero_count[i] = band_base(i);
      env.det[c].mv_per_tap = 1.0;
      env.det[c].zero_mv_offset = -26.0;
    end
    env.droop.exact_from = 64'hFFFF_FFFF_FFFF_FFFF;
    wr(RegCtrl, 32'h5);
    progress("resynchronization with droops");
    fork
      inject_during_transitions(env.vif.cycle + 6000);
      begin
        env.set_activity(0, 15, 0.9);
        env.wait_cycles(3000);
        env.set_activity(0, 15, 0.1);
      end
    join
    while (env.vif.cycle < first_boundary + 10) env.wait_cycles(100);
    foreach (ceilings[i]) begin
      longint unsigned b;
      wr(RegRatioLimits, {18'h0, 6'(ceilings[i]), 2'b0, 6'd8});
      b = next_boundary(env.vif.cycle + 64);
      progress($sformatf("ceiling ratio %0d from the boundary at cycle %0d", ceilings[i], b));
      fork
        inject_during_transitions(b + 3900);
        begin
          env.wait_cycles($urandom_range(100, 800));
          env.set_activity(0, MaxCores - 1, 0.9);
          env.wait_cycles($urandom_range(100, 800));
          env.set_activity(0, MaxCores - 1, 0.1);
        end
      join
    end
    progress($sformatf("%0d droops during voltage handshakes, %0d during clock handshakes (%0d across baselines)",
                       during_v, during_f, baseline_probe));
    foreach (env.cg[d]) check(env.cg[d].requests >= 4, $sformatf("domain %0d: only %0d clock handshakes", d,
                                                               env.cg[d].requests));
    if (freq_mode) check(baseline_probe >= 20, "too few droops during clock handshakes between baseline entries");
    else check(during_v >= 20, "too few droops during voltage handshakes");
    check_activity(20, 1);
  endtask
endclass

class kpc_droop_vtrans_test extends kpc_droop_dvfs_test;
  function new(kpc_env env);
    super.new(env, 1'b0);
  endfunction
endclass

class kpc_droop_ftrans_test extends kpc_droop_dvfs_test;
  function new(kpc_env env);
    super.new(env, 1'b1);
  endfunction
endclass

`endif
