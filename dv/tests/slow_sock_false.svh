// False socket throttles under random load below the platform limit

`include "ind_common.svh"
`include "ind_sock_model.svh"

class slow_sock_false extends ind_test_base;
  ind_sock_model sock;
  int unsigned windows = 250;      // measured windows per phase
  int unsigned calib_windows = 100;
  real max_rate = 0.01;

  // Figures of one measured phase
  typedef struct {
    string what;
    longint unsigned limit;
    int unsigned windows;
    int unsigned under;            // windows with Sw at or below 90 % of the limit
    int unsigned rose;             // of those, windows in which the socket flag rose
    int unsigned rose_proj;        // of those, rises by the projection alone
    int unsigned throttled;        // of those, windows with the flag high in some cycle
    int unsigned over;             // windows above 90 % of the limit
    int unsigned rose_over;        // of those, windows in which the socket flag rose
    longint unsigned max_sum;
    longint unsigned sum_total;
  } phase_t;
  phase_t phases[$];

  function new(kpc_env env);
    super.new(env, "slow_sock_false");
    sock = new(env.reg_ref, cap);
    env.add_ref_model(sock);
  endfunction

  // Wait until the model has closed the given number of windows
  task automatic wait_windows(longint unsigned count);
    forever begin
      env.flush();
      if (sock.strobes >= count) break;
      env.wait_cycles(100);
    end
  endtask

  // Largest window socket current of windows first to last
  function longint unsigned max_window(longint unsigned first, longint unsigned last);
    longint unsigned m = 0;
    for (longint unsigned k = first; k <= last; k++)
      if (sock.wins.exists(k) && sock.wins[k].sum > m) m = sock.wins[k].sum;
    return m;
  endfunction

  // Run windows at one platform limit and count the windows in which the socket flag rose
  task automatic measure(string what, longint unsigned limit);
    phase_t ph;
    longint unsigned first;
    ph.what = what;
    ph.limit = limit;
    ph.windows = windows;
    ph.under = 0;
    ph.rose = 0;
    ph.rose_proj = 0;
    ph.throttled = 0;
    ph.over = 0;
    ph.rose_over = 0;
    ph.max_sum = 0;
    ph.sum_total = 0;
    progress($sformatf("%s: platform current limit %0d, 90 %% is %0d", what, limit, (9 * limit) / 10));
    env.platform.set_limits('1, cur_t'(limit));

    // Skip two windows so that every measured evaluation sees the new limit
    env.flush();
    first = sock.strobes + 2;
    wait_windows(first + windows);
    env.wait_cycles(300);
    env.flush();

    for (longint unsigned k = first; k < first + windows; k++) begin
      ind_sock_model::win_t w;
      if (!sock.wins.exists(k) || !sock.wins[k].closed) begin
        error($sformatf("%s: window %0d missing in the model", what, k));
        continue;
      end
      w = sock.wins[k];
      check(w.limit == limit, $sformatf("%s: window %0d ends with limit %0d, expected %0d", what, k, w.limit,
                                        limit));
      if (w.sum > ph.max_sum) ph.max_sum = w.sum;
      ph.sum_total += w.sum;
      // Name each window with a rise, with its base and largest sum
      if (w.rises > 0 && sock.wins.exists(k - 1))
        progress($sformatf("%s: window %0d ending at %0d, rise by %s, base %0d (%0.1f %%), largest sum %0d, window %0d (%0.1f %%)",
                           what, k, w.strobe, (w.proj_rises == w.rises) ? "projection" : "sum",
                           sock.wins[k-1].sum, 100.0 * real'(sock.wins[k-1].sum) / real'(limit), w.peak_sum, w.sum,
                           100.0 * real'(w.sum) / real'(limit)));
      if (10 * w.sum <= 9 * limit) begin
        ph.under++;
        if (w.rises > 0) ph.rose++;
        if (w.rises > 0 && w.proj_rises == w.rises) ph.rose_proj++;
        if (w.throttled) ph.throttled++;
      end else begin
        ph.over++;
        if (w.rises > 0) ph.rose_over++;
      end
    end
    progress($sformatf(
             "%s: %0d of %0d windows at or below 90 %% of the limit, socket flag rose in %0d of them (rate %0.2f %%), %0d by the projection alone, flag high in %0d",
             what, ph.under, ph.windows, ph.rose, (ph.under == 0) ? 0.0 : 100.0 * real'(ph.rose) / real'(ph.under),
             ph.rose_proj, ph.throttled));
    progress($sformatf("%s: window socket current largest %0d (%0.1f %% of the limit), mean %0.0f; %0d windows above 90 %% (%0d with a rise), not in the rate",
                       what, ph.max_sum, 100.0 * real'(ph.max_sum) / real'(limit),
                       real'(ph.sum_total) / real'(ph.windows), ph.over, ph.rose_over));
    phases.push_back(ph);
  endtask

  virtual task run();
    int unsigned target[MaxDomains];
    real full_cur[MaxDomains];
    real sum_full = 0.0;
    longint unsigned worst_limit, tight_limit, calib_first, calib_max;
    void'($value$plusargs("WINDOWS=%d", windows));

    progress("reset, weights 1024 with shift 10, sensors masked, ratio floor and ceiling at the boot ratio");
    ind_start();
    wr(RegIdleThr, 0);
    set_weights(null, 1024, 10);
    for (int s = 0; s < 32; s++) wr(16'(SensorBase + 4 * s), 32'h8E00_0C00);
    wr(RegRatioLimits, (KpcDefaultCfg.BootRatio << 8) | KpcDefaultCfg.BootRatio);
    enable_dvfs();
    foreach (target[d]) target[d] = KpcDefaultCfg.BootRatio;
    wait_settled(target, 20000, "every domain at the boot ratio");

    // Window current of each domain at full activity and dispatch, the most the load can draw
    foreach (full_cur[d]) begin
      real p = 0.0;
      for (int c = 4 * d; c < 4 * d + 4; c++)
        foreach (env.core[c].evt_rate[e])
          p += env.core[c].evt_rate[e] * real'(KpcDefaultCfg.BootRatio) / 4.0 * real'(env.evt_window);
      full_cur[d] = 25.0 * p / (2.0 * real'(seq.vc[d]));
      sum_full += full_cur[d];
    end
    worst_limit = longint'($ceil(sum_full / 0.9)) + 1;
    progress($sformatf("socket current at full load %0.0f (domain 0 code %0d)", sum_full, seq.vc[0]));

    // Random load steps on every core
    foreach (env.core[c]) begin
      env.core[c].random_steps = 1'b1;
      env.core[c].step_min = 150;
      env.core[c].step_max = 1500;
    end

    // Phase 1: limit from the full-load socket current
    measure("limit from full load", worst_limit);

    // Phase 2: limit from the largest window of an unthrottled run
    env.platform.set_limits('1, '1);
    env.flush();
    calib_first = sock.strobes + 2;
    wait_windows(calib_first + calib_windows);
    calib_max = max_window(calib_first, calib_first + calib_windows - 1);
    tight_limit = (10 * calib_max + 8) / 9 + 1;
    progress($sformatf("largest window socket current of %0d unthrottled windows %0d", calib_windows, calib_max));
    measure("limit from the largest window", tight_limit);
    env.platform.set_limits('1, '1);
    env.wait_cycles(800);
    env.flush();

    // Results and the requirement
    foreach (phases[i]) begin
      real rate = (phases[i].under == 0) ? 1.0 : real'(phases[i].rose) / real'(phases[i].under);
      $display("SOCKET FALSE THROTTLE %s: %0d of %0d windows, rate %0.2f %% (limit %0d)", phases[i].what,
               phases[i].rose, phases[i].under, 100.0 * rate, phases[i].limit);
      check(phases[i].under >= 200, $sformatf("%s: only %0d windows at or below 90 %% of the limit",
                                              phases[i].what, phases[i].under));
      check(rate <= max_rate, $sformatf("%s: socket flag rose in %0d of %0d windows below 90 %% of the limit, %0.2f %% above %0.0f %%",
                                        phases[i].what, phases[i].rose, phases[i].under, 100.0 * rate,
                                        100.0 * max_rate));
    end

    // Only the socket flag acts: no rail crosses its limit and every rise is all domains at once
    check(sock.rail_sets == 0, $sformatf("%0d rail evaluations above the rail limit", sock.rail_sets));
    check(sock.partial_rises == 0, $sformatf("%0d throttle rises on part of the domains", sock.partial_rises));
    check(sock.lone_rises == 0, $sformatf("%0d socket rises without an evaluation four cycles before",
                                          sock.lone_rises));
    check(sock.evaluations > 32 * 2 * windows, $sformatf("only %0d evaluations", sock.evaluations));
    progress($sformatf("%0d evaluations, %0d socket rises in all, %0d rail evaluations over, %0d partial rises",
                       sock.evaluations, sock.all_rises, sock.rail_sets, sock.partial_rises));
    span_report();
  endtask
endclass
