// Current limits at voltage code 0

`include "ind_common.svh"
`include "ind_sock_model.svh"

// Code-0 rules seen at the unit outputs
class ind_vzero_mon extends kpc_ref_model;
  ind_capture cap;
  ind_sock_model sock;
  int unsigned sock_dom = 5;       // domain whose rail stays clear, so its throttle is the socket flag

  longint unsigned zero_since[MaxDomains];
  bit zero[MaxDomains];
  bit zero_eval[MaxDomains];
  longint unsigned zero_eval_at[MaxDomains];
  longint unsigned release_at[MaxDomains];
  logic [MaxDomains-1:0] last_thr = '0;
  bit last_sock_rail = 1'b0;
  bit have_last = 1'b0;

  // Figures
  longint unsigned clear_cycles = 0, pwr_cycles = 0, zero_evals = 0, rail_releases = 0;
  longint unsigned sock_sets_zero = 0, sock_releases_zero = 0, sock_changes = 0, sock_falls = 0;

  function new(ind_capture cap, ind_sock_model sock);
    super.new("ind_vzero_mon");
    this.cap = cap;
    this.sock = sock;
    foreach (zero[d]) begin
      zero[d] = 1'b0;
      zero_eval[d] = 1'b0;
      release_at[d] = 0;
    end
  endfunction

  virtual function void cycle(const ref kpc_snap_t s);
    ind_probe_t r = cap.take(s.cycle);
    bit sock_rail_clear;
    if (!r.valid || !r.rst_n) begin
      have_last = 1'b0;
      foreach (zero[d]) begin
        zero[d] = 1'b0;
        zero_eval[d] = 1'b0;
      end
      return;
    end

    // Track how long each domain's check code has been 0, and its first record at code 0
    foreach (zero[d]) begin
      bit now = sock.u_at(d, s.cycle) == 0;
      if (now && !zero[d]) begin
        zero_since[d] = s.cycle;
        zero_eval[d] = 1'b0;
      end
      zero[d] = now;
    end
    if (r.est.valid && r.est.core < MaxCores && zero[r.est.core/4]) begin
      int unsigned d = r.est.core / 4;
      zero_evals++;
      if (!zero_eval[d]) begin
        zero_eval[d] = 1'b1;
        zero_eval_at[d] = s.cycle;
      end
    end

    // Rail flag 0 from four cycles after the first record at code 0, so the throttle is the socket flag
    sock_rail_clear = !sock.rail[sock_dom];
    if (sock_rail_clear)
      foreach (zero[d])
        if (d != sock_dom && zero[d] && zero_eval[d] && s.cycle >= zero_eval_at[d] + 4) begin
          checks++;
          if (!(r.peak_thr[d] == r.peak_thr[sock_dom]))
            error($sformatf(
                  "cycle %0d: domain %0d at code 0 since %0d, first record at code 0 in cycle %0d, throttle %0b with socket flag %0b",
                  s.cycle, d, zero_since[d], zero_eval_at[d], r.peak_thr[d], r.peak_thr[sock_dom]));
          clear_cycles++;
          if (have_last && s.cycle == zero_eval_at[d] + 4 && last_thr[d] && !last_thr[sock_dom] && !r.peak_thr[d]) begin
            rail_releases++;
            release_at[d] = s.cycle;
          end
        end

    // Sustained limit power 0 once the code has been 0 for ND + 2 cycles
    foreach (zero[d])
      if (zero[d] && zero_since[d] + MaxDomains + 2 <= s.cycle) begin
        checks++;
        if (!(r.sust_pwr[d] == 0))
          error($sformatf("cycle %0d: domain %0d at code 0 since %0d, sustained limit power %0d", s.cycle, d,
                          zero_since[d], r.sust_pwr[d]));
        pwr_cycles++;
      end

    // Socket flag: set by evaluations, also at code 0, and released only in the cycle after a window close
    if (have_last && sock_rail_clear && last_sock_rail && r.peak_thr[sock_dom] != last_thr[sock_dom] && s.cycle >= 5)
    begin
      ind_probe_t e = cap.take(s.cycle - 4);
      ind_probe_t w = cap.take(s.cycle - 5);
      sock_changes++;
      if (r.peak_thr[sock_dom]) begin
        if (e.valid && e.est.valid && e.est.core < MaxCores && sock.u_at(e.est.core / 4, s.cycle - 4) == 0)
          sock_sets_zero++;
      end else begin
        bit any_zero = 1'b0;
        sock_falls++;
        check(w.valid && w.tick.window, $sformatf(
              "cycle %0d: socket flag released without a window strobe in cycle %0d", s.cycle, s.cycle - 5));
        foreach (zero[d]) if (sock.u_at(d, s.cycle - 1) == 0) any_zero = 1'b1;
        if (any_zero) sock_releases_zero++;
      end
    end
    last_thr = r.peak_thr;
    last_sock_rail = sock_rail_clear;
    have_last = 1'b1;
  endfunction

  virtual function void report();
    $display("%s: %0d checks, %0d errors, %0d evaluations at code 0, %0d domain-cycles with the rail clear at code 0, %0d of zero limit power",
             name, checks, errors, zero_evals, clear_cycles, pwr_cycles);
    $display("%s: %0d throttled rails released at their first record at code 0; %0d socket flag changes, %0d sets by evaluations at code 0, %0d releases at a window close with a domain at code 0",
             name, rail_releases, sock_changes, sock_sets_zero, sock_releases_zero);
  endfunction
endclass

class ind_lim_vcode0 extends ind_test_base;
  ind_sock_model sock;
  ind_vzero_mon mon;
  localparam int unsigned LowFloor = 4;
  localparam int unsigned HighFloor = 12;
  localparam int unsigned ThrottleLevel = 4;

  function new(kpc_env env);
    super.new(env, "ind_lim_vcode0");
    sock = new(env.reg_ref, cap);
    env.add_ref_model(sock);
    mon = new(cap, sock);
    env.add_ref_model(mon);
  endfunction

  function int unsigned table_code(int unsigned r);
    if (r < 8) return 0;
    if (r >= 59) return 255;
    return (r - 7) * 5;
  endfunction

  // Wait until every domain runs at the code given, or fail
  task automatic wait_codes(int unsigned low, int unsigned high, string what);
    longint unsigned t0 = env.vif.cycle;
    forever begin
      bit ok = 1'b1;
      env.wait_cycles(20);
      for (int unsigned d = 0; d < MaxDomains; d++) begin
        int unsigned want = (d < 4) ? low : high;
        if (kpc_ref_pkg::probe.dom_state[d].vcode != want) ok = 1'b0;
      end
      if (ok) break;
      if (env.vif.cycle - t0 > 60000) begin
        error($sformatf("%s: codes not reached after 60,000 cycles", what));
        break;
      end
    end
    progress($sformatf("%s after %0d cycles", what, env.vif.cycle - t0));
  endtask

  // Read CURRENT and CAP of every domain
  task automatic check_zero_regs(string what);
    logic [31:0] v;
    for (int unsigned d = 0; d < MaxDomains; d++) begin
      rd(dom_addr(d, DomCurrent), v);
      if (d < 4) check(v[15:0] == 0, $sformatf("%s: domain %0d at code 0, CURRENT %0d", what, d, v[15:0]));
      else check(v[15:0] > 0, $sformatf("%s: domain %0d loaded, CURRENT 0", what, d));
      rd(dom_addr(d, DomCap), v);
      if (d < 4) check(v[23:0] == 0, $sformatf("%s: domain %0d at code 0, CAP %0d with CAP_MIN 1000", what, d, v[23:0]));
    end
  endtask

  // Dispatch pins of the cores of one domain, all at or below a level or all at a level
  function bit disp_all(int unsigned d, int unsigned level, bit at_most);
    for (int unsigned c = 4 * d; c < 4 * d + 4; c++) begin
      if (at_most && env.vif.core_out[c].dispatch > level) return 1'b0;
      if (!at_most && env.vif.core_out[c].dispatch != level) return 1'b0;
    end
    return 1'b1;
  endfunction

  function string disp_text(int unsigned d);
    return $sformatf("%0d %0d %0d %0d", env.vif.core_out[4*d].dispatch, env.vif.core_out[4*d+1].dispatch,
                     env.vif.core_out[4*d+2].dispatch, env.vif.core_out[4*d+3].dispatch);
  endfunction

  // Domain 0 released at its first record at code 0, and its dispatch back at 15
  task automatic check_release(string what, longint unsigned since, longint unsigned releases);
    check(mon.rail_releases > releases && mon.release_at[0] > since, $sformatf(
          "%s: throttled rail of domain 0 not released at its first record at code 0 (%0d releases, last in cycle %0d)",
          what, mon.rail_releases, mon.release_at[0]));
    check(kpc_ref_pkg::probe.seq_peak_thr[0] === 1'b0, $sformatf("%s: domain 0 still throttled at code 0", what));
    check(disp_all(0, 15, 1'b0), $sformatf("%s: domain 0 dispatch %s, expected back at 15 after the release", what,
                                           disp_text(0)));
    if (mon.release_at[0] > since)
      progress($sformatf("%s: domain 0 released in cycle %0d, four cycles after its first record at code 0, dispatch %s",
                         what, mon.release_at[0], disp_text(0)));
  endtask

  virtual task run();
    logic [31:0] v;
    longint unsigned s_sum = 0, t0, r0;
    virtual kpc_pwr_probe_if p;

    progress("reset, V/F table 0 below ratio 8, guard 0, floors 4 on domains 0 to 3 and 12 on 4 to 7");
    ind_start();
    p = kpc_ref_pkg::probe;
    wr(RegIdleThr, 0);
    wr(RegDispatchLevels, (ThrottleLevel << 8) | 4);
    set_weights(null, 1024, 10);
    for (int s = 0; s < 32; s++) wr(16'(SensorBase + 4 * s), 32'h8E00_0C00);
    for (int r = 0; r < 64; r++) wr(vf_addr(r), table_code(r));
    wr(RegVfGuard, 0);
    for (int d = 0; d < MaxDomains; d++) begin
      wr(dom_addr(d, DomThermRatio), (((d < 4) ? LowFloor : HighFloor) << 8) | 16);
      wr(dom_addr(d, DomSustLimit), 400);
      if (d < 4) wr(dom_addr(d, DomCapMin), 1000);
    end
    wr(dom_addr(0, DomPeakLimit), 20);

    // Buckets of two 200-cycle windows, active from the first period boundary
    wr(RegWindowCycles, 200);
    wr(RegPeriodWindows, 20);
    wr(RegBucketWindows, 2);
    env.evt_window = 200;
    env.set_activity(0, MaxCores - 1, 0.8);

    // Phase 0: DVFS off, the rail of domain 0 over its limit at the boot code
    progress("phase 0: DVFS off, BOOT_VCODE 60, the rail of domain 0 over its limit of 20");
    env.wait_cycles(2000);
    env.flush();
    check(p.seq_peak_thr == 8'h01, $sformatf("phase 0: peak throttle 0x%02h at the boot code, expected domain 0 only",
                                             p.seq_peak_thr));
    check(disp_all(0, ThrottleLevel, 1'b1), $sformatf("phase 0: domain 0 throttled with dispatch %s, above %0d",
                                                      disp_text(0), ThrottleLevel));

    // BOOT_VCODE 0 on domains 0 to 3 releases domain 0 at its first record at code 0
    progress("phase 0: BOOT_VCODE 0 on domains 0 to 3 and 60 on 4 to 7");
    t0 = env.vif.cycle;
    r0 = mon.rail_releases;
    for (int d = 0; d < 4; d++) wr(dom_addr(d, DomBootVcode), 0);
    env.wait_cycles(3000);
    env.flush();
    check(p.seq_peak_thr == 8'h00, $sformatf("phase 0: peak throttle 0x%02h, expected none at code 0", p.seq_peak_thr));
    check_release("phase 0", t0, r0);
    for (int unsigned d = 0; d < MaxDomains; d++) begin
      rd(dom_addr(d, DomCurrent), v);
      if (d < 4) check(v[15:0] == 0, $sformatf("phase 0: domain %0d at boot code 0, CURRENT %0d", d, v[15:0]));
      else check(v[15:0] > 0, $sformatf("phase 0: domain %0d at boot code 60, CURRENT 0", d));
      if (d < 4) check(p.dom_sust_pwr[d] == 0, $sformatf("phase 0: domain %0d limit power %0d at code 0", d,
                                                         p.dom_sust_pwr[d]));
    end
    progress($sformatf("phase 0: %0d evaluations at code 0, throttle 0x%02h", sock.zero_evals, p.seq_peak_thr));
    enable_dvfs();
    do begin
      env.wait_cycles(100);
      rd(RegStatus, v);
    end while (v[StatusTbPending]);
    progress($sformatf("timebase active, domain 0 code %0d, ratio %0d", p.dom_state[0].vcode, p.dom_state[0].ratio));

    // Phase 1: nonzero codes, the rail of domain 0 over its limit
    env.wait_cycles(2000);
    env.flush();
    check(p.seq_peak_thr == 8'h01, $sformatf("phase 1: peak throttle 0x%02h, expected domain 0 only", p.seq_peak_thr));
    check(disp_all(0, ThrottleLevel, 1'b1), $sformatf("phase 1: domain 0 throttled with dispatch %s, above %0d",
                                                      disp_text(0), ThrottleLevel));

    // Phase 2: PROCHOT takes domains 0 to 3 to code 0 and 4 to 7 to a low code
    progress("phase 2: PROCHOT, floors take domains 0 to 3 to code 0, domain 0 throttled on the way");
    t0 = env.vif.cycle;
    r0 = mon.rail_releases;
    env.platform.set_prochot(1'b1);
    wait_codes(0, table_code(HighFloor), "domains 0 to 3 at code 0");
    env.wait_cycles(20);
    wr(dom_addr(1, DomPeakLimit), 1);
    wr(dom_addr(2, DomPeakLimit), 0);
    env.wait_cycles(3000);
    env.flush();
    check(p.seq_peak_thr[3:0] == 4'b0000, $sformatf(
          "phase 2: peak throttle 0x%02h, expected domain 0 released and 1 to 3 clear at code 0", p.seq_peak_thr));
    check_release("phase 2", t0, r0);
    check_zero_regs("phase 2");
    for (int unsigned d = 0; d < 4; d++)
      check(p.dom_cap[d] == 0 && p.dom_sust_pwr[d] == 0, $sformatf("phase 2: domain %0d cap %0d, limit power %0d at code 0",
                                                                 d, p.dom_cap[d], p.dom_sust_pwr[d]));

    // Phase 3: platform limit moving around the socket current of domains 4 to 7
    for (int unsigned d = 4; d < MaxDomains; d++) begin
      rd(dom_addr(d, DomCurrent), v);
      s_sum += v[15:0];
    end
    progress($sformatf("phase 3: socket current %0d, platform limit moving between half and one and a half of it", s_sum));
    for (int k = 0; k < 60; k++) begin
      env.platform.set_limits('1, cur_t'((k % 2 == 0) ? s_sum / 2 : (3 * s_sum) / 2));
      env.wait_cycles($urandom_range(150, 500));
    end
    env.platform.set_limits('1, '1);
    env.wait_cycles(400);
    env.flush();
    progress($sformatf("phase 3: %0d socket flag changes, %0d sets by code-0 evaluations, %0d releases at a window close with domains at code 0",
                       mon.sock_changes, mon.sock_sets_zero, mon.sock_releases_zero));

    // Phase 4: PROCHOT released; domain 0 is not held at code 0 and raises its voltage
    progress("phase 4: PROCHOT released, domain 0 leaves code 0");
    env.platform.set_prochot(1'b0);
    wait_periods(4);
    env.flush();
    check(p.dom_state[0].vcode != 0, $sformatf(
          "phase 4: domain 0 still at code 0 with throttle %0b, expected its raise no longer held", p.seq_peak_thr[0]));
    for (int unsigned d = 4; d < MaxDomains; d++)
      check(p.dom_state[d].vcode == table_code(KpcDefaultCfg.BootRatio), $sformatf("phase 4: domain %0d at code %0d",
                                                                              d, p.dom_state[d].vcode));
    progress($sformatf("phase 4: codes %0d %0d %0d %0d %0d, ratio of domain 0 %0d, throttle 0x%02h",
                       p.dom_state[0].vcode, p.dom_state[1].vcode, p.dom_state[2].vcode, p.dom_state[3].vcode,
                       p.dom_state[4].vcode, p.dom_state[0].ratio, p.seq_peak_thr));

    check(mon.zero_evals >= 200, $sformatf("only %0d evaluations at code 0", mon.zero_evals));
    check(mon.clear_cycles >= 10000, $sformatf("rail clear at code 0 checked in only %0d domain-cycles",
                                               mon.clear_cycles));
    check(mon.rail_releases >= 2, $sformatf("only %0d throttled rails released at code 0", mon.rail_releases));
    check(mon.sock_sets_zero > 0 && mon.sock_releases_zero > 0, $sformatf(
          "socket flag set %0d times by code-0 evaluations and released %0d times with domains at code 0",
          mon.sock_sets_zero, mon.sock_releases_zero));
    check(sock.zero_evals >= 200, $sformatf("reference model saw %0d evaluations at code 0", sock.zero_evals));
    check(sock.zero_rail_clears >= 2, $sformatf("reference model cleared only %0d set rail flags at code 0",
                                                sock.zero_rail_clears));
    span_report();
  endtask
endclass
