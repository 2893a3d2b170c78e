// Socket load step on the last domains of a window

class slow_sock_late_step extends slow_test_base;
  slow_est_model est;
  int unsigned window = 400;
  longint unsigned w0;  // first window strobe
  int unsigned vcode[MaxDomains];
  int unsigned plat_limit = 4000;
  int unsigned hyst = 64;
  int unsigned release_limit;
  int unsigned level = 3;  // throttle level in force
  int unsigned deep_level = 3;
  int unsigned shallow_level = 8;
  int unsigned check_episodes = 12;
  int unsigned measure_episodes = 4;
  int unsigned phase_offset = 20;  // core strobes of domain 0 after the window strobe
  longint unsigned last_low = 0;  // last cycle with a dispatch pin below 15

  // Socket windows from the model estimates
  typedef struct {
    longint unsigned strobe;
    longint unsigned sum;
    int unsigned cur[MaxDomains];
    int unsigned phase;  // 0 not counted, 1 checked, 2 measured only
    longint unsigned end0;  // last strobe of domain 0 at or before the window strobe
  } win_t;
  win_t wins[$];
  int unsigned next_win = 0;
  int unsigned win_phase = 0;
  bit prev_over = 1'b0;

  // Dispatch pins at or below the throttle level, per domain and for all 32 cores (index MaxDomains)
  typedef struct {
    longint unsigned first;
    longint unsigned last;
  } interval_t;
  interval_t thr[MaxDomains+1][$];
  bit op_check = 1'b0;

  // Figures of one phase
  typedef struct {
    string what;
    int unsigned level;
    int unsigned episodes;
    longint unsigned windows;
    longint unsigned over;
    longint unsigned pairs;
    longint unsigned holds;
    longint unsigned hold_breaks;
    longint unsigned late;
    int worst_latency;
    int k_step_min, k_step_max, k_first_min, k_first_max;
    longint unsigned iu_min, iu_max, it_min, it_max;
    int unsigned next_over;  // episodes whose window after the first one over L is over L too
    real worst_ratio;  // largest left side of the condition over its right side
  } phase_t;
  phase_t ph;
  phase_t phases[$];

  function new(kpc_env env);
    super.new(env, "slow_sock_late_step");
    est = new(env);
  endfunction

  // Strobe cycles of the core models
  function longint unsigned last_strobe(int unsigned d, longint unsigned at);
    longint unsigned off = env.evt_offset[d];
    return at - ((at - off) % window);
  endfunction

  function longint unsigned next_strobe(int unsigned d, longint unsigned after);
    return last_strobe(d, after) + window;
  endfunction

  // Domain current of the model cores, 2^-6 A, with every core at the given share of full dispatch
  function int unsigned dom_cur(int unsigned d, int unsigned dyn[MaxCores], real share = 1.0);
    longint unsigned p = 0;
    longint unsigned c;
    for (int unsigned n = 4 * d; n < 4 * d + 4; n++)
    p += (share >= 1.0) ? dyn[n] : longint'($floor((real'(dyn[n]) + 0.5) * share));
    c = (25 * p) / (2 * vcode[d]);
    return (c > 65535) ? 65535 : int'(c);
  endfunction

  // Core load of a domain, whole power units per window at full dispatch
  function void set_load(int unsigned d, int unsigned dyn[MaxCores]);
    for (int unsigned c = 4 * d; c < 4 * d + 4; c++)
    env.core[c].set_direct((real'(dyn[c]) + 0.5) / 1024.0, window);
  endfunction

  // Smallest core power that gives the domain at least the current
  function int unsigned dyn_for(int unsigned d, real cur);
    return int'($ceil(cur * real'(vcode[d]) / 50.0));
  endfunction

  function void add_interval(int unsigned i, longint unsigned t);
    if (thr[i].size() > 0 && thr[i][$].last + 1 == t) thr[i][$].last = t;
    else begin
      interval_t iv;
      iv.first = t;
      iv.last  = t;
      thr[i].push_back(iv);
    end
  endfunction

  // Watch the dispatch pins between the edges
  task automatic watch_pins();
    virtual kpc_tb_if vif = env.vif;
    forever begin
      bit all_thr = 1'b1;
      @(negedge env.vif.clk);
      if (env.in_reset()) continue;
      for (int unsigned d = 0; d < MaxDomains; d++) begin
        bit t = 1'b1;
        for (int unsigned c = 4 * d; c < 4 * d + 4; c++) begin
          if (vif.core_out[c].dispatch > level) t = 1'b0;
          if (vif.core_out[c].dispatch < 15) last_low = vif.cycle;
        end
        if (t) add_interval(d, vif.cycle);
        else all_thr = 1'b0;
        if (op_check) begin
          checks++;
          if (!(!vif.vr_req[d].req && !vif.cg_req[d].req))
            error($sformatf("domain %0d operating point moved during the test", d));
        end
      end
      if (all_thr) add_interval(MaxDomains, vif.cycle);
    end
  endtask

  // Throttle seen in the cycle range, and the first such cycle
  function bit thr_seen(int unsigned i, longint unsigned from, longint unsigned upto,
                        output longint unsigned at);
    at = 0;
    foreach (thr[i][n]) begin
      if (thr[i][n].last >= from && thr[i][n].first <= upto) begin
        at = (thr[i][n].first > from) ? thr[i][n].first : from;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Throttle in every cycle of the range, else the first cycle without it
  function bit thr_all(int unsigned i, longint unsigned from, longint unsigned upto,
                       output longint unsigned gap);
    gap = from;
    foreach (thr[i][n]) if (thr[i][n].first <= gap && thr[i][n].last >= gap) gap = thr[i][n].last + 1;
    return gap > upto;
  endfunction

  // Socket current of every window at its strobe, from the model estimates and the acknowledged codes
  task automatic watch_windows();
    longint unsigned k = 1;
    forever begin
      win_t w;
      w.strobe = w0 + k * window;
      while (env.vif.cycle < w.strobe) @(posedge env.vif.clk);
      w.sum = 0;
      foreach (vcode[d]) begin
        longint unsigned p = est.dom_pwr(d);
        longint unsigned c = (25 * p) / (2 * vcode[d]);
        if (c > 65535) c = 65535;
        w.cur[d] = int'(c);
        w.sum += c;
      end
      w.phase = win_phase;
      w.end0  = last_strobe(0, w.strobe);
      wins.push_back(w);
      k++;
    end
  endtask

  // Apply the window rules to every window whose next window has ended
  function void process_windows();
    while (next_win < wins.size() && wins[next_win].strobe + window + 8 < env.vif.cycle) begin
      win_t w = wins[next_win];
      bit over = w.sum > plat_limit;
      bit chk = (w.phase == 1);
      next_win++;
      if (w.phase == 0) begin
        prev_over = 1'b0;
        continue;
      end
      ph.windows++;
      if (over) ph.over++;

      // Never two windows in a row above the limit
      if (over && prev_over) begin
        ph.pairs++;
        if (chk)
          error($sformatf(
                "socket current %0d and %0d above the platform limit %0d in consecutive windows ending at %0d and %0d",
                wins[next_win-2].sum, w.sum, plat_limit, w.strobe - window, w.strobe));
      end
      prev_over = over;
      if (chk) checks++;
      if (!over) continue;

      // The flag holds from the close through the next close, one cycle later at the pins
      ph.holds++;
      for (int unsigned d = 0; d < MaxDomains; d++) begin
        longint unsigned gap;
        if (!thr_all(d, w.strobe + 5, w.strobe + window + 5, gap)) begin
          ph.hold_breaks++;
          if (chk)
            error($sformatf(
                  "socket %0d above the platform limit %0d in the window ending at %0d, domain %0d dispatch above the throttle level %0d in cycle %0d, before cycle %0d",
                  w.sum, plat_limit, w.strobe, d, level, gap, w.strobe + window + 5));
          break;
        end
      end
      if (chk) checks++;

      // Throttle within one window plus 4 cycles of the end of the core window that the records report
      for (int unsigned d = 0; d < MaxDomains; d++) begin
        longint unsigned at;
        if (thr_seen(d, w.end0 - window, w.end0 + window + 4, at)) begin
          int lat = int'(at) - int'(w.end0);
          if (lat > ph.worst_latency) ph.worst_latency = lat;
        end else begin
          ph.late++;
          if (chk)
            error($sformatf(
                  "socket %0d above the platform limit %0d in the window ending at %0d (core window ending at %0d), domain %0d not throttled by cycle %0d",
                  w.sum, plat_limit, w.strobe, w.end0, d, w.end0 + window + 4));
        end
      end
      if (chk) checks++;
    end
  endfunction

  // Move the core strobes by the given number of cycles, one window shorter than usual
  task automatic hop(int unsigned cycles);
    longint unsigned t7 = next_strobe(7, env.vif.cycle);
    while (env.vif.cycle != t7) @(negedge env.vif.clk);
    @(posedge env.vif.clk);
    for (int unsigned d = 0; d < MaxDomains; d++)
    env.evt_offset[d] = int'((t7 - 3 * (7 - d) + cycles) % window);
  endtask

  // Place the core strobes of domain 0 the given number of cycles after the window strobe,
  // in hops of 200 to 399 cycles so that no core window is shorter than 200 cycles
  task automatic set_phase(int unsigned offset);
    int unsigned diff = (offset + window - phase_offset) % window;
    if (diff >= 200) hop(diff);
    else if (diff > 0) begin
      int unsigned first = (diff + window) / 2;
      hop(first);
      hop(diff + window - first);
    end
    phase_offset = offset;
  endtask

  // Change the load of the domains at the core strobes of one round, the next round if none is given
  task automatic step_load(int unsigned doms[$], int unsigned dyn[MaxCores], longint unsigned at,
                           output longint unsigned t7);
    t7 = (at != 0) ? at : next_strobe(7, env.vif.cycle + 8);
    foreach (doms[i]) begin
      longint unsigned t = t7 - 3 * (7 - doms[i]);
      while (env.vif.cycle != t) @(negedge env.vif.clk);
      @(posedge env.vif.clk);
      set_load(doms[i], dyn);
    end
  endtask

  // Wait until every dispatch pin has been at 15 for two windows
  task automatic wait_quiet(string what);
    longint unsigned t0 = env.vif.cycle;
    while (env.vif.cycle < last_low + 2 * window + 1) begin
      env.wait_cycles(50);
      if (env.vif.cycle - t0 > 24 * window) begin
        error($sformatf("%s: dispatch pins not back at 15 after %0d cycles", what, env.vif.cycle - t0));
        return;
      end
    end
  endtask

  // Compare the CURRENT register of a domain with the model in the middle of a window
  task automatic check_current_reg(int unsigned d);
    logic [31:0] v;
    while (((env.vif.cycle - w0) % window) != 250) @(posedge env.vif.clk);
    rd(dom_addr(d, DomCurrent), v);
    check(v[15:0] == wins[$].cur[d], $sformatf("domain %0d CURRENT %0d after the window ending at %0d, model %0d",
                                               d, v[15:0], wins[$].strobe, wins[$].cur[d]));
  endtask

  function void phase_begin(string what, int unsigned lvl);
    ph.what = what;
    ph.level = lvl;
    ph.episodes = 0;
    ph.windows = 0;
    ph.over = 0;
    ph.pairs = 0;
    ph.holds = 0;
    ph.hold_breaks = 0;
    ph.late = 0;
    ph.worst_latency = -100000;
    ph.k_step_min = 100000;
    ph.k_step_max = -100000;
    ph.k_first_min = 100000;
    ph.k_first_max = -100000;
    ph.iu_min = '1;
    ph.iu_max = 0;
    ph.it_min = '1;
    ph.it_max = 0;
    ph.next_over = 0;
    ph.worst_ratio = 0.0;
  endfunction

  // One episode: steady load, a step on the last cores at their core strobes, three windows, back to base
  task automatic episode(int unsigned index, bit chk, int unsigned cores[$], string what, real s0_frac, real r);
    real base_cur = s0_frac * real'(plat_limit) / 8.0;
    int unsigned base_dyn[MaxCores];
    int unsigned high_dyn[MaxCores];
    int unsigned doms[$];
    int unsigned extra, top_dyn = 0;
    int unsigned offset = $urandom_range(20, 240);
    longint unsigned s0 = 0, s1 = 0, t7, tb7, x, iu = 0, it = 0, ws_j, sum_j, sum_j1, sum_before;
    longint unsigned t_a[MaxDomains];
    int k[MaxDomains];
    int j = -1;
    real pred = 0.0, lhs, rhs;
    string where = $sformatf("measure episode %0d", index);
    string verdict = "at or below L";

    if (chk) where = $sformatf("check episode %0d", index);

    // Steady load below the limit, the stepped cores sharing the rest of the target
    foreach (base_dyn[c]) begin
      base_dyn[c] = dyn_for(c / 4, base_cur);
      high_dyn[c] = base_dyn[c];
    end
    foreach (vcode[d]) begin
      set_load(d, base_dyn);
      s0 += dom_cur(d, base_dyn);
    end
    foreach (cores[i]) begin
      int unsigned d = cores[i] / 4;
      extra = int'($ceil((r * real'(plat_limit) - real'(s0)) / real'(cores.size()) * 2.0 * real'(vcode[d]) / 25.0));
      high_dyn[cores[i]] += extra;
      if (high_dyn[cores[i]] > top_dyn) top_dyn = high_dyn[cores[i]];
      if (doms.size() == 0 || doms[$] != d) doms.push_back(d);
    end
    foreach (vcode[d]) s1 += dom_cur(d, high_dyn);

    // New strobe phase, then settle at the base load
    set_phase(offset);
    env.wait_cycles(3 * window);
    wait_quiet(where);
    progress($sformatf(
             "%s: core strobes %0d cycles after the window strobe, base socket %0d (%0.2f L), %s stepped, domain 7 from %0d to %0d, socket %0d (%0.2f L)",
             where, offset, s0, real'(s0) / real'(plat_limit), what, dom_cur(7, base_dyn), dom_cur(7, high_dyn), s1,
             real'(s1) / real'(plat_limit)));
    check(dom_cur(7, high_dyn) < plat_limit && s0 <= release_limit && s1 > plat_limit && top_dyn <= 65535,
          $sformatf("%s setup: stepped domain %0d, base socket %0d, stepped socket %0d, limit %0d, release %0d, core power %0d",
                    where, dom_cur(7, high_dyn), s0, s1, plat_limit, release_limit, top_dyn));

    // Step, hold three core windows, back to the base load
    step_load(doms, high_dyn, 0, t7);
    foreach (t_a[d]) t_a[d] = t7 - 3 * (7 - d);
    step_load(doms, base_dyn, t7 + 3 * window, tb7);
    env.wait_cycles(6 * window);
    wait_quiet(where);
    check_current_reg(7);
    process_windows();

    // First window above the limit after the step, and the one after it
    foreach (wins[i]) begin
      if (wins[i].strobe > t7 && wins[i].sum > plat_limit) begin
        j = i;
        break;
      end
    end
    if (j < 1 || j + 1 >= wins.size()) begin
      error($sformatf("%s: no window above the platform limit after the step at %0d", where, t7));
      return;
    end
    ws_j = wins[j].strobe;
    sum_j = wins[j].sum;
    sum_j1 = wins[j+1].sum;
    sum_before = wins[j-1].sum;
    check(ws_j > t7 + window && ws_j <= t7 + 2 * window && sum_before <= plat_limit, $sformatf(
          "%s: first window above the limit ends at %0d, expected the one after %0d carrying the step, window before %0d",
          where, ws_j, t7 + window, sum_before));

    // Cycle the pins reach the throttle level in the activity after the step
    if (!thr_seen(MaxDomains, t_a[0] + window + 1, t_a[0] + 2 * window, x)) begin
      error($sformatf("%s: dispatch pins never at the throttle level %0d between %0d and %0d", where, level,
                      t_a[0] + window + 1, t_a[0] + 2 * window));
      return;
    end

    // Condition of the windows over the limit, from the model cores
    foreach (k[d]) begin
      real f;
      k[d] = int'(x) - int'(t_a[d] + window);
      iu += dom_cur(d, high_dyn);
      it += dom_cur(d, high_dyn, real'(level) / 15.0);
      f = (real'(k[d]) + real'(window - k[d]) * real'(level) / 15.0) / real'(window);
      pred += real'(dom_cur(d, high_dyn, f));
    end
    lhs = real'(k[0]) * real'(iu) + real'(window - k[0]) * real'(it);
    rhs = real'(window) * real'(plat_limit);
    progress($sformatf(
             "%s: window %0d over L ending at %0d, throttle at %0d, k %0d from the strobes of domain 7 and %0d from domain 0, Iu %0d, It %0d, L %0d, M %0d",
             where, sum_j, ws_j, x, k[7], k[0], iu, it, plat_limit, release_limit));
    if (sum_j1 > plat_limit) verdict = "over L";
    progress($sformatf("%s: k Iu + (W - k) It = %0.0f against W L = %0.0f (%0.3f), next window %0d, predicted %0.0f, %s",
                       where, lhs, rhs, lhs / rhs, sum_j1, pred, verdict));
    if (chk) begin
      check(lhs <= rhs && it <= release_limit, $sformatf(
            "%s: condition does not hold with the measured k %0d: %0.0f against %0.0f, It %0d, M %0d", where, k[0],
            lhs, rhs, it, release_limit));
      check(sum_j == iu, $sformatf("%s: window over the limit %0d, model Iu %0d", where, sum_j, iu));
    end

    // Figures
    ph.episodes++;
    if (k[7] < ph.k_step_min) ph.k_step_min = k[7];
    if (k[7] > ph.k_step_max) ph.k_step_max = k[7];
    if (k[0] < ph.k_first_min) ph.k_first_min = k[0];
    if (k[0] > ph.k_first_max) ph.k_first_max = k[0];
    if (iu < ph.iu_min) ph.iu_min = iu;
    if (iu > ph.iu_max) ph.iu_max = iu;
    if (it < ph.it_min) ph.it_min = it;
    if (it > ph.it_max) ph.it_max = it;
    if (sum_j1 > plat_limit) ph.next_over++;
    if (lhs / rhs > ph.worst_ratio) ph.worst_ratio = lhs / rhs;
  endtask

  function void phase_report();
    progress($sformatf(
             "%s, throttle level %0d: %0d episodes, %0d windows, %0d over L, %0d consecutive pairs, %0d episodes with the next window over L",
             ph.what, ph.level, ph.episodes, ph.windows, ph.over, ph.pairs, ph.next_over));
    progress($sformatf(
             "%s: k %0d to %0d from the stepped domain's strobes, %0d to %0d from domain 0, Iu %0d to %0d, It %0d to %0d, L %0d, M %0d, largest k Iu + (W - k) It over W L %0.3f",
             ph.what, ph.k_step_min, ph.k_step_max, ph.k_first_min, ph.k_first_max, ph.iu_min, ph.iu_max,
             ph.it_min, ph.it_max, plat_limit, release_limit, ph.worst_ratio));
    progress($sformatf(
             "%s: %0d windows over L followed by the hold check, %0d broken, throttle at most %0d cycles after the core window end (bound %0d), %0d late",
             ph.what, ph.holds, ph.hold_breaks, ph.worst_latency, window + 4, ph.late));
  endfunction

  // Run a phase of episodes, stepping domain 7, domains 6 and 7, and core 31 in turn
  task automatic run_phase(string what, int unsigned lvl, bit chk, int unsigned count, real r_min);
    phase_begin(what, lvl);
    level = lvl;
    wr(RegDispatchLevels, (lvl << 8) | 15);
    win_phase = 0;
    env.wait_cycles(2 * window);
    win_phase = chk ? 1 : 2;
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned cores[$];
      int unsigned doms;
      string what;
      real s0_frac, r_max, r;
      case (i % 3)
        0: begin
          cores = '{28, 29, 30, 31};
          what = "domain 7";
        end
        1: begin
          cores = '{24, 25, 26, 27, 28, 29, 30, 31};
          what = "domains 6 and 7";
        end
        default: begin
          cores = '{31};
          what = "core 31";
        end
      endcase
      doms = (cores.size() + 3) / 4;
      s0_frac = real'($urandom_range(chk ? 50 : 72, 78)) / 100.0;
      // Keep each stepped rail at 0.95 L so that only the socket check acts
      r_max = s0_frac * real'(8 - doms) / 8.0 + 0.95 * real'(doms);
      if (r_max > 1.8) r_max = 1.8;
      r = r_min + (r_max - r_min) * real'($urandom_range(0, 100)) / 100.0;
      episode(i, chk, cores, what, s0_frac, r);
    end
    env.wait_cycles(2 * window);
    process_windows();
    win_phase = 0;
    phase_report();
    phases.push_back(ph);
  endtask

  virtual task run();
    int unsigned target[MaxDomains];

    progress("reset, weights 1024 with shift 10, idle detection off, sensors masked, ratio held at the boot ratio");
    start();
    fork
      est.run();
    join_none
    wr(RegIdleThr, 0);
    set_weights(est, 1024, 10);
    for (int s = 0; s < 32; s++) wr(16'(SensorBase + 4 * s), 32'h8E00_0C00);
    wr(RegRatioLimits, (KpcDefaultCfg.BootRatio << 8) | KpcDefaultCfg.BootRatio);
    wr(RegPeakHyst, hyst);
    wr(RegDispatchLevels, (deep_level << 8) | 15);
    enable_dvfs();
    foreach (target[d]) target[d] = KpcDefaultCfg.BootRatio;
    wait_settled(target, 20000, "every domain at the boot ratio");
    foreach (vcode[d]) vcode[d] = seq.vc[d];

    // Window strobes from the timebase at reset values, rails unlimited, only the platform limit
    w0 = env.release_cycle + window - 1;
    env.evt_window = window;
    release_limit = plat_limit - hyst;
    foreach (vcode[d]) begin
      int unsigned dyn[MaxCores];
      foreach (dyn[c]) dyn[c] = dyn_for(c / 4, 0.06 * real'(plat_limit));
      wr(dom_addr(d, DomPeakLimit), 16'hFFFF);
      set_load(d, dyn);
    end
    foreach (env.evt_offset[d]) env.evt_offset[d] = int'((w0 + phase_offset + 3 * d) % window);
    env.platform.set_limits('1, cur_t'(plat_limit));
    progress($sformatf("platform current limit L %0d, release limit M %0d, window %0d cycles, code %0d", plat_limit,
                       release_limit, window, vcode[7]));
    fork
      watch_pins();
      watch_windows();
    join_none
    env.wait_cycles(4 * window);
    op_check = 1'b1;

    progress($sformatf("check phase: throttle level %0d, %0d load steps", deep_level, check_episodes));
    run_phase("check phase", deep_level, 1'b1, check_episodes, 1.1);
    progress($sformatf("measure-only phase: throttle level %0d, %0d load steps, no checks", shallow_level,
                       measure_episodes));
    run_phase("measure-only phase", shallow_level, 1'b0, measure_episodes, 1.55);
    op_check = 1'b0;

    check(phases[0].episodes == check_episodes, $sformatf("only %0d of %0d episodes analysed", phases[0].episodes,
                                                          check_episodes));
    check(phases[0].over >= check_episodes, $sformatf("only %0d windows above the platform limit", phases[0].over));
    check(phases[0].holds == phases[0].over, $sformatf("%0d windows above the limit, %0d hold checks",
                                                       phases[0].over, phases[0].holds));
    foreach (phases[i])
    $display("SOCKET LATE STEP %s: level %0d, %0d episodes, %0d windows, %0d over L, %0d consecutive pairs, k %0d..%0d (domain 0 %0d..%0d), Iu %0d..%0d, It %0d..%0d, L %0d, M %0d",
             phases[i].what, phases[i].level, phases[i].episodes, phases[i].windows, phases[i].over,
             phases[i].pairs, phases[i].k_step_min, phases[i].k_step_max, phases[i].k_first_min,
             phases[i].k_first_max, phases[i].iu_min, phases[i].iu_max, phases[i].it_min, phases[i].it_max,
             plat_limit, release_limit);
  endtask
endclass
