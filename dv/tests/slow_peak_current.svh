// Peak rail current and socket current limits under random traffic

class slow_peak_current extends slow_test_base;
  slow_est_model est;
  int unsigned window = 400;
  int unsigned throttle_level = 3;
  longint unsigned w0;  // first window strobe
  int unsigned vcode[MaxDomains];
  int unsigned rail_limit[MaxDomains];  // effective limit per domain
  int unsigned plat_limit = 65535;
  real full_cur[MaxDomains];  // current at full activity, 2^-6 A

  // Per-window results
  bit exceed_prev[MaxDomains];
  bit sock_prev = 1'b0;
  longint unsigned windows = 0, rail_exceed = 0, rail_double = 0, sock_exceed = 0, sock_double = 0, cur_reads = 0;
  longint unsigned sock_windows = 0, sock_held = 0;
  int land_max = -100000;  // throttle cycle minus violating window end, worst case
  int sock_land_max = -100000;
  bit checking = 1'b0;
  bit socket_phase = 1'b0;

  // Throttle intervals seen at the pins, per domain
  typedef struct {
    longint unsigned first;
    longint unsigned last;
  } interval_t;
  interval_t thr[MaxDomains][$];

  // Domain currents of the last window, for the CURRENT register
  int unsigned cur_last[MaxDomains];
  longint unsigned cur_window = 0;

  function new(kpc_env env);
    super.new(env, "slow_peak_current");
    est = new(env);
  endfunction

  function longint unsigned wstrobe(longint unsigned k);
    return w0 + k * window;
  endfunction

  // Watch the dispatch pins between the edges
  task automatic watch_dispatch();
    virtual kpc_tb_if vif = env.vif;
    forever begin
      @(negedge env.vif.clk);
      foreach (thr[d]) begin
        bit t = 1'b1;
        for (int c = 4 * d; c < 4 * d + 4; c++)
        if (vif.core_out[c].dispatch > throttle_level) t = 1'b0;
        if (t) begin
          if (thr[d].size() > 0 && thr[d][$].last + 1 == vif.cycle)
            thr[d][$].last = vif.cycle;
          else begin
            interval_t iv;
            iv.first = vif.cycle;
            iv.last  = vif.cycle;
            thr[d].push_back(iv);
            if (thr[d].size() > 64) void'(thr[d].pop_front());
          end
        end
        if (checking) begin
          checks++;
          if (!(!vif.vr_req[d].req && !vif.cg_req[d].req))
            error($sformatf("domain %0d operating point moved during the current test", d));
        end
      end
    end
  endtask

  // Throttle seen in the cycle range, and the first such cycle
  function bit thr_seen(int unsigned d, longint unsigned from, longint unsigned upto,
                        output longint unsigned at);
    at = 0;
    foreach (thr[d][i]) begin
      if (thr[d][i].last >= from && thr[d][i].first <= upto) begin
        at = (thr[d][i].first > from) ? thr[d][i].first : from;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Throttle active in one cycle
  function bit thr_at(int unsigned d, longint unsigned t);
    foreach (thr[d][i]) if (thr[d][i].first <= t && thr[d][i].last >= t) return 1'b1;
    return 1'b0;
  endfunction

  // Throttle active in every cycle of the range, else the first cycle without it
  function bit thr_all(int unsigned d, longint unsigned from, longint unsigned upto, output longint unsigned gap);
    gap = from;
    foreach (thr[d][i]) begin
      if (thr[d][i].first <= gap && thr[d][i].last >= gap) gap = thr[d][i].last + 1;
    end
    return gap > upto;
  endfunction

  // Evaluate every window at its strobe, check throttles one window plus 4 cycles later
  task automatic watch_windows();
    longint unsigned k = 1;
    bit pend_rail[MaxDomains];
    bit pend_sock = 1'b0;
    bit pend_hold = 1'b0;
    longint unsigned pend_end = 0;
    foreach (pend_rail[d]) pend_rail[d] = 1'b0;
    foreach (exceed_prev[d]) exceed_prev[d] = 1'b0;
    forever begin
      longint unsigned ws = wstrobe(k);
      longint unsigned sock = 0;
      bit sock_over;
      while (env.vif.cycle < ws) @(posedge env.vif.clk);

      // Throttle of the violations of the previous window
      if (pend_end != 0) begin
        while (env.vif.cycle < pend_end + window + 4 + 2) @(posedge env.vif.clk);
        foreach (pend_rail[d]) begin
          longint unsigned at;
          if (!pend_rail[d]) continue;
          // Every record of the window is evaluated by its middle, so look from there
          if (thr_seen(d, pend_end - window / 2, pend_end + window + 4, at)) begin
            int lat = int'(at) - int'(pend_end);
            if (lat > land_max) land_max = lat;
            // The flag of the last evaluation holds until the next window's first record
            check(thr_at(d, pend_end), $sformatf(
                  "domain %0d above its peak limit in the window ending at cycle %0d, not throttled at the window end",
                  d,
                  pend_end
                  ));
          end else begin
            error($sformatf(
                  "domain %0d above its peak limit in the window ending at cycle %0d, no throttle by cycle %0d",
                  d,
                  pend_end,
                  pend_end + window + 4
                  ));
          end
        end
      end

      // Window current per domain, from the model estimates and the acknowledged code
      if (checking) begin
        windows++;
        foreach (vcode[d]) begin
          longint unsigned p = est.dom_pwr(d);
          longint unsigned c = (vcode[d] == 0) ? 0 : (25 * p) / (2 * vcode[d]);
          bit over = (25 * p > 2 * longint'(rail_limit[d]) * vcode[d]);
          if (c > 65535) c = 65535;
          cur_last[d] = c;
          sock += c;
          if (over) rail_exceed++;
          if (over && exceed_prev[d]) rail_double++;
          check(!(over && exceed_prev[d]), $sformatf(
                "domain %0d: current %0d above the peak limit %0d for two consecutive windows (ending %0d and %0d)",
                d,
                c,
                rail_limit[d],
                ws - window,
                ws
                ));
          exceed_prev[d] = over;
          pend_rail[d]   = over;
        end
        cur_window = ws;
        // The socket obeys the rule of the rails in every window, whatever the phase
        sock_over  = sock > plat_limit;
        if (sock_over) sock_exceed++;
        if (sock_over && sock_prev) sock_double++;
        sock_windows++;
        check(!(sock_over && sock_prev), $sformatf(
              "socket current %0d above the platform limit %0d for two consecutive windows (ending %0d and %0d)",
              sock,
              plat_limit,
              ws - window,
              ws
              ));
        sock_prev = sock_over;
        pend_sock = socket_phase && sock_over;
        pend_hold = sock_over;
        pend_end  = ws;
      end else begin
        pend_end = 0;
        sock_prev = 1'b0;
      end

      // Socket throttle on every domain
      if (pend_sock || pend_hold) while (env.vif.cycle < pend_end + window + 4 + 2) @(posedge env.vif.clk);

      // A window over the platform limit keeps the socket flag from its close in cycle s+4 to the next
      // close, so every dispatch pin stays at the throttle level from s+5 to one window later
      if (pend_hold) begin
        sock_held++;
        foreach (thr[d]) begin
          longint unsigned gap;
          check(thr_all(d, pend_end + 5, pend_end + window + 5, gap), $sformatf(
                "socket %0d above the platform limit %0d in the window ending at cycle %0d, domain %0d dispatch above the throttle level in cycle %0d, before the next close at %0d",
                sock,
                plat_limit,
                pend_end,
                d,
                gap,
                pend_end + window + 4
                ));
        end
        pend_hold = 1'b0;
      end
      if (pend_sock) begin
        foreach (thr[d]) begin
          longint unsigned at;
          if (thr_seen(d, pend_end, pend_end + window + 4, at)) begin
            if (int'(at) - int'(pend_end) > sock_land_max)
              sock_land_max = int'(at) - int'(pend_end);
            // The flag of the window's last evaluation holds until the next window's first record
            check(thr_at(d, pend_end), $sformatf(
                  "socket above the platform limit in the window ending at cycle %0d, domain %0d not throttled at the window end",
                  pend_end,
                  d
                  ));
          end else begin
            error($sformatf(
                  "socket above the platform limit in the window ending at cycle %0d, domain %0d not throttled by %0d",
                  pend_end,
                  d,
                  pend_end + window + 4
                  ));
          end
        end
        pend_sock = 1'b0;
      end
      k++;
    end
  endtask

  // Compare the CURRENT register with the model in the middle of a window
  task automatic check_current_reg(int unsigned d);
    logic [31:0] v;
    longint unsigned ws;
    while (((env.vif.cycle - w0) % window) != 250) @(posedge env.vif.clk);
    ws = cur_window;
    rd(dom_addr(d, DomCurrent), v);
    check(v[15:0] == cur_last[d], $sformatf(
          "domain %0d CURRENT %0d after the window ending at %0d, model %0d",
          d,
          v[15:0],
          ws,
          cur_last[d]
          ));
    cur_reads++;
  endtask

  virtual task run();
    int unsigned target[MaxDomains];
    real maxfull = 0.0, sumfull = 0.0;

    progress("reset, weights, throttle level 3, wake level 15");
    start();
    fork
      est.run();
    join_none
    set_weights(est, 1024, 10);
    wr(RegDispatchLevels, (throttle_level << 8) | 15);
    enable_dvfs();
    foreach (target[d]) target[d] = KpcDefaultCfg.BootRatio;
    wait_settled(target, 20000, "every domain at the boot ratio");
    foreach (vcode[d]) vcode[d] = seq.vc[d];

    // Window strobes from the timebase at reset values, core strobes 20 cycles after them
    w0 = env.release_cycle + window - 1;
    env.evt_window = window;
    foreach (env.evt_offset[d]) env.evt_offset[d] = int'((w0 + 20 + 3 * d) % window);

    // Peak limit at 0.6 of the current at full activity
    foreach (full_cur[d]) begin
      real p = 0.0;
      for (int c = 4 * d; c < 4 * d + 4; c++)
      foreach (env.core[c].evt_rate[e])
      p += env.core[c].evt_rate[e] * real'(KpcDefaultCfg.BootRatio) / 4.0 * window;
      full_cur[d]   = 25.0 * p / (2.0 * vcode[d]);
      rail_limit[d] = int'(0.6 * full_cur[d]);
      if (full_cur[d] > maxfull) maxfull = full_cur[d];
      sumfull += full_cur[d];
      wr(dom_addr(d, DomPeakLimit), rail_limit[d]);
      progress($sformatf(
               "domain %0d: code %0d, full-activity current %0.0f, peak limit %0d",
               d,
               vcode[d],
               full_cur[d],
               rail_limit[d]
               ));
    end
    foreach (env.core[c]) begin
      env.core[c].random_steps = 1'b1;
      env.core[c].step_min = 300;
      env.core[c].step_max = 3000;
    end
    fork
      watch_dispatch();
      watch_windows();
    join_none
    env.wait_cycles(3 * window);
    checking = 1'b1;
    progress("rail phase: random load steps on every core");
    for (int i = 0; i < 12; i++) begin
      env.wait_cycles(10 * window);
      check_current_reg(i % 8);
      progress($sformatf(
               "%0d windows, %0d domain-windows above the peak limit, worst throttle %0d cycles after the window end",
               windows,
               rail_exceed,
               land_max
               ));
    end
    check(rail_exceed >= 20, $sformatf(
          "only %0d domain-windows above the peak limit, traffic too weak", rail_exceed));

    // Socket limit with every rail below its own limit
    progress("socket phase: every rail below its limit, the sum above the platform limit");
    checking = 1'b0;
    env.wait_cycles(window);
    plat_limit = int'(1.5 * maxfull);
    if (plat_limit > 65535) plat_limit = 65535;
    foreach (rail_limit[d]) begin
      wr(dom_addr(d, DomPeakLimit), 16'hFFFF);
      rail_limit[d] = plat_limit;
    end
    env.platform.set_limits('1, cur_t'(plat_limit));
    foreach (env.core[c]) begin
      env.core[c].random_steps = 1'b0;
      env.core[c].set_activity(0.8);
    end
    check(0.8 * sumfull > real'(plat_limit) * 1.2 && 0.8 * maxfull < real'(plat_limit) * 0.6,
          $sformatf(
          "socket setup: sum %0.0f, largest rail %0.0f, platform limit %0d",
          0.8 * sumfull,
          0.8 * maxfull,
          plat_limit
          ));
    progress(
        $sformatf(
        "platform current limit %0d, socket at full load about %0.0f", plat_limit, 0.8 * sumfull));
    env.wait_cycles(2 * window);
    checking = 1'b1;
    socket_phase = 1'b1;
    for (int i = 0; i < 4; i++) begin
      env.wait_cycles(10 * window);
      check_current_reg(7 - i);
      progress($sformatf(
               "socket: %0d windows above the platform limit, %0d back to back, worst throttle %0d cycles after the window end",
               sock_exceed,
               sock_double,
               sock_land_max
               ));
    end
    foreach (env.core[c]) env.core[c].random_steps = 1'b1;
    for (int i = 0; i < 4; i++) begin
      env.wait_cycles(10 * window);
      check_current_reg(i);
    end
    checking = 1'b0;
    env.wait_cycles(2 * window);
    check(sock_exceed >= 5, $sformatf("only %0d windows above the platform limit", sock_exceed));
    check(sock_windows >= 150, $sformatf("socket rule checked in only %0d windows", sock_windows));
    progress($sformatf(
             "rail: %0d windows, %0d domain-windows above the peak limit, throttle at most %0d cycles after the window end (bound %0d)",
             windows,
             rail_exceed,
             land_max,
             window + 4
             ));
    progress($sformatf(
             "socket: %0d windows above the platform limit (%0d back to back), throttle at most %0d cycles after the window end (bound %0d), %0d CURRENT reads",
             sock_exceed,
             sock_double,
             sock_land_max,
             window + 4,
             cur_reads
             ));
    progress($sformatf(
             "socket: %0d windows above the platform limit followed by a window with every dispatch at the throttle level checked",
             sock_held
             ));
    check(sock_held == sock_exceed, $sformatf(
          "%0d windows above the platform limit, only %0d of them followed by the throttle check", sock_exceed,
          sock_held));
    progress($sformatf("consecutive over-limit pairs: rails %0d, socket %0d", rail_double, sock_double));
  endtask
endclass
