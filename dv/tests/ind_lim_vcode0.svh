// Current limits at voltage code 0

`include "ind_common.svh"
`include "ind_sock_model.svh"

// Code-0 rules seen at the unit outputs
class ind_vzero_mon extends kpc_ref_model;
  ind_capture cap;
  ind_sock_model sock;
  int unsigned sock_dom = 5;       // domain whose rail stays clear, so its throttle is the socket flag
  bit hold_check = 1'b0;

  longint unsigned zero_since[MaxDomains];
  bit zero[MaxDomains];
  logic [MaxDomains-1:0] last_thr = '0;
  bit have_last = 1'b0;

  // Figures
  longint unsigned hold_cycles = 0, pwr_cycles = 0, zero_evals = 0;
  longint unsigned sock_sets_zero = 0, sock_clears_zero = 0, sock_changes = 0;

  function new(ind_capture cap, ind_sock_model sock);
    super.new("ind_vzero_mon");
    this.cap = cap;
    this.sock = sock;
    foreach (zero[d]) zero[d] = 1'b0;
  endfunction

  virtual function void cycle(const ref kpc_snap_t s);
    ind_probe_t r = cap.take(s.cycle);
    if (!r.valid || !r.rst_n) begin
      have_last = 1'b0;
      foreach (zero[d]) zero[d] = 1'b0;
      return;
    end

    // Track how long each domain's check code has been 0
    foreach (zero[d]) begin
      bit now = sock.u_at(d, s.cycle) == 0;
      if (now && !zero[d]) zero_since[d] = s.cycle;
      zero[d] = now;
    end
    if (r.est.valid && r.est.core < MaxCores && zero[r.est.core/4]) zero_evals++;

    // Rail flag held while the code has been 0 for the evaluation and its four stages
    if (have_last && hold_check && r.plat_cur_limit == 16'hFFFF)
      foreach (zero[d])
        if (zero[d] && zero_since[d] + 5 <= s.cycle) begin
          check(r.peak_thr[d] == last_thr[d], $sformatf("cycle %0d: domain %0d at code 0 since %0d, throttle %0b -> %0b",
                                                         s.cycle, d, zero_since[d], last_thr[d], r.peak_thr[d]));
          hold_cycles++;
        end

    // Sustained limit power 0 once the code has been 0 for ND + 2 cycles
    foreach (zero[d])
      if (zero[d] && zero_since[d] + MaxDomains + 2 <= s.cycle) begin
        check(r.sust_pwr[d] == 0, $sformatf("cycle %0d: domain %0d at code 0 since %0d, sustained limit power %0d",
                                             s.cycle, d, zero_since[d], r.sust_pwr[d]));
        pwr_cycles++;
      end

    // Socket flag changes and the code of the evaluation that made them
    if (have_last && r.peak_thr[sock_dom] != last_thr[sock_dom] && s.cycle >= 4) begin
      ind_probe_t e = cap.take(s.cycle - 4);
      sock_changes++;
      if (e.valid && e.est.valid && e.est.core < MaxCores && sock.u_at(e.est.core / 4, s.cycle - 4) == 0) begin
        if (r.peak_thr[sock_dom]) sock_sets_zero++;
        else sock_clears_zero++;
      end
    end
    last_thr = r.peak_thr;
    have_last = 1'b1;
  endfunction

  virtual function void report();
    $display("%s: %0d checks, %0d errors, %0d evaluations at code 0, %0d domain-cycles of held flags, %0d of zero limit power",
             name, checks, errors, zero_evals, hold_cycles, pwr_cycles);
    $display("%s: %0d socket flag changes, %0d sets and %0d clears by evaluations at code 0", name, sock_changes,
             sock_sets_zero, sock_clears_zero);
  endfunction
endclass

class ind_lim_vcode0 extends ind_test_base;
  ind_sock_model sock;
  ind_vzero_mon mon;
  localparam int unsigned LowFloor = 4;
  localparam int unsigned HighFloor = 12;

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

  virtual task run();
    logic [31:0] v;
    longint unsigned s_sum = 0;
    virtual kpc_pwr_probe_if p;

    progress("reset, V/F table 0 below ratio 8, guard 0, floors 4 on domains 0 to 3 and 12 on 4 to 7");
    ind_start();
    p = kpc_ref_pkg::probe;
    wr(RegIdleThr, 0);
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

    // Phase 0: DVFS off, BOOT_VCODE 0 on domains 0 to 3, so their rails are checked at code 0
    progress("phase 0: DVFS off, BOOT_VCODE 0 on domains 0 to 3 and 60 on 4 to 7");
    for (int d = 0; d < 4; d++) wr(dom_addr(d, DomBootVcode), 0);
    mon.hold_check = 1'b1;
    env.wait_cycles(3000);
    env.flush();
    check(p.seq_peak_thr == 8'h00, $sformatf("phase 0: peak throttle 0x%02h, expected none at code 0", p.seq_peak_thr));
    for (int unsigned d = 0; d < MaxDomains; d++) begin
      rd(dom_addr(d, DomCurrent), v);
      if (d < 4) check(v[15:0] == 0, $sformatf("phase 0: domain %0d at boot code 0, CURRENT %0d", d, v[15:0]));
      else check(v[15:0] > 0, $sformatf("phase 0: domain %0d at boot code 60, CURRENT 0", d));
      if (d < 4) check(p.dom_sust_pwr[d] == 0, $sformatf("phase 0: domain %0d limit power %0d at code 0", d,
                                                         p.dom_sust_pwr[d]));
    end
    progress($sformatf("phase 0: %0d evaluations at code 0, throttle 0x%02h", sock.zero_evals, p.seq_peak_thr));
    mon.hold_check = 1'b0;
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

    // Phase 2: PROCHOT takes domains 0 to 3 to code 0 and 4 to 7 to a low code
    progress("phase 2: PROCHOT, floors take domains 0 to 3 to code 0");
    env.platform.set_prochot(1'b1);
    wait_codes(0, table_code(HighFloor), "domains 0 to 3 at code 0");
    mon.hold_check = 1'b1;
    env.wait_cycles(20);
    wr(dom_addr(1, DomPeakLimit), 1);
    wr(dom_addr(2, DomPeakLimit), 0);
    env.wait_cycles(3000);
    env.flush();
    check(p.seq_peak_thr[3:0] == 4'b0001, $sformatf("phase 2: peak throttle 0x%02h, expected domain 0 held at 1 and 1 to 3 at 0",
                                                   p.seq_peak_thr));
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
    mon.hold_check = 1'b0;
    for (int k = 0; k < 60; k++) begin
      env.platform.set_limits('1, cur_t'((k % 2 == 0) ? s_sum / 2 : (3 * s_sum) / 2));
      env.wait_cycles($urandom_range(150, 500));
    end
    env.platform.set_limits('1, '1);
    env.wait_cycles(400);
    env.flush();
    progress($sformatf("phase 3: %0d socket flag changes, %0d sets and %0d clears by code-0 evaluations", mon.sock_changes,
                       mon.sock_sets_zero, mon.sock_clears_zero));

    // Phase 4: PROCHOT released; domain 0 stays held at code 0 by its own flag
    progress("phase 4: PROCHOT released");
    mon.hold_check = 1'b1;
    env.platform.set_prochot(1'b0);
    wait_periods(4);
    env.flush();
    check(p.dom_state[0].vcode == 0 && p.seq_peak_thr[0],
          $sformatf("phase 4: domain 0 at code %0d with throttle %0b, expected code 0 held by its rail flag",
                    p.dom_state[0].vcode, p.seq_peak_thr[0]));
    for (int unsigned d = 4; d < MaxDomains; d++)
      check(p.dom_state[d].vcode == table_code(KpcDefaultCfg.BootRatio), $sformatf("phase 4: domain %0d at code %0d",
                                                                              d, p.dom_state[d].vcode));
    progress($sformatf("phase 4: codes %0d %0d %0d %0d %0d, throttle 0x%02h", p.dom_state[0].vcode,
                       p.dom_state[1].vcode, p.dom_state[2].vcode, p.dom_state[3].vcode, p.dom_state[4].vcode,
                       p.seq_peak_thr));

    check(mon.zero_evals >= 200, $sformatf("only %0d evaluations at code 0", mon.zero_evals));
    check(mon.hold_cycles >= 10000, $sformatf("flags held at code 0 over only %0d domain-cycles", mon.hold_cycles));
    check(mon.sock_sets_zero > 0 && mon.sock_clears_zero > 0,
          $sformatf("socket flag set %0d and cleared %0d times by code-0 evaluations", mon.sock_sets_zero,
                    mon.sock_clears_zero));
    check(sock.zero_evals >= 200, $sformatf("reference model saw %0d evaluations at code 0", sock.zero_evals));
    span_report();
  endtask
endclass
