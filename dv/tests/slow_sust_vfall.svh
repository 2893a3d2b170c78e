// Sustained cap of a domain after its voltage falls in the middle of a bucket

`include "pwr_review_common.svh"
`include "lim_common.svh"

class slow_sust_vfall extends pwr_review_base;
  localparam int unsigned Dom = 0;
  localparam int unsigned Nd = MaxDomains;
  localparam int unsigned PeriodWindows = 20;
  // Bucket closes fall at least one window away from every period boundary for 19 buckets
  localparam int unsigned BucketWindows = 67;
  localparam int unsigned SustWindow = 2;
  localparam int unsigned CodeHigh = 200;
  localparam int unsigned CodeLow = 160;
  localparam int unsigned VfGuard = 2;
  localparam longint unsigned SustLimit = 20 * 64;  // 20 A
  localparam real WantW = 10.0;  // per core at code 200, 40 W per domain against 20 W of limit
  localparam int unsigned SteadyBuckets = 8;
  localparam int unsigned AfterBuckets = 4;
  // Cycles from the start of a domain's allowance computation to the first read that converts it
  localparam int unsigned QDelay = 37;

  lim_volt_model volt;

  // Check code and allowance of domain Dom by cycle
  int unsigned u_at[longint unsigned];
  longint unsigned q_at[longint unsigned];

  // Window currents and buckets of domain Dom
  longint unsigned total[4];
  longint unsigned cur = 0;
  longint unsigned bucket = 0;
  int unsigned bucket_win = 0;
  longint unsigned ring[$];  // since the last restart, newest last
  int unsigned ring_w = 0;
  bit ring_valid = 1'b0;
  longint unsigned hist_sum[$];
  int unsigned hist_win[$];
  int unsigned closes = 0;
  longint unsigned close_cycle = 0;

  // Allowance in force and the one being computed
  longint unsigned q_now = 0;
  bit q_have = 1'b0;
  longint unsigned q_next = 0;
  longint unsigned q_next_at = 0;
  bit q_pending = 1'b0;
  longint unsigned comp_at = 0;
  bit comp_pending = 1'b0;
  longint unsigned comp_r = 0;
  int unsigned comp_w = 0;

  // Allocation inputs of the running allocation
  bit alloc_q_have = 1'b0;
  longint unsigned alloc_q = 0;
  int unsigned alloc_u = 0;
  longint unsigned alloc_cap = 0;

  // Tenant: activity set at each allocation, power following the square of the rail voltage
  bit load_on = 1'b0;
  real activity[4];
  real last_w[4];

  // Voltage fall
  bit armed = 1'b0;
  longint unsigned fall_cycle = 0;
  longint unsigned check_from = 0;

  // Figures
  int unsigned budget_checks = 0, budget_over = 0, avg_checks = 0, avg_over = 0;
  real worst_budget_ratio = 0.0;
  real worst_avg = 0.0;
  real worst_avg_after = 0.0;
  longint unsigned last_budget = 0;

  function new(kpc_env env);
    super.new(env, "slow_sust_vfall");
    volt = new();
    foreach (total[c]) total[c] = 0;
    foreach (activity[c]) begin
      activity[c] = 0.0;
      last_w[c] = -1.0;
    end
  endfunction

  // Largest value of a by-cycle history over cycles lo to hi, and whether each cycle had one
  function longint unsigned u_max(longint unsigned lo, longint unsigned hi);
    longint unsigned m = 0;
    for (longint unsigned k = lo; k <= hi; k++) if (u_at.exists(k) && u_at[k] > m) m = u_at[k];
    return m;
  endfunction

  function bit q_max(longint unsigned lo, longint unsigned hi, output longint unsigned m);
    m = 0;
    for (longint unsigned k = lo; k <= hi; k++) begin
      if (!q_at.exists(k)) return 1'b0;
      if (q_at[k] > m) m = q_at[k];
    end
    return 1'b1;
  endfunction

  static function longint unsigned to_pwr(longint unsigned amps, longint unsigned code);
    return (amps * code * 5242) >> 16;
  endfunction

  // Bucket close at the bucket strobe: ring, running sum and the averaging length
  function void close_bucket(longint unsigned s);
    int unsigned n, keep;
    longint unsigned r = 0;
    if (!ring_valid || ring_w != SustWindow) ring.delete();
    ring_valid = 1'b1;
    ring_w = SustWindow;
    ring.push_back(bucket);
    if (ring.size() > 64) void'(ring.pop_front());
    n = ring.size();
    keep = (n < SustWindow - 1) ? n : SustWindow - 1;
    for (int unsigned k = 0; k < keep; k++) r += ring[ring.size()-1-k];
    comp_r = r;
    comp_w = (SustWindow < n + 1) ? SustWindow : n + 1;
    comp_at = s + 5 + 12 + 37 * Dom;
    comp_pending = 1'b1;
    hist_sum.push_back(bucket);
    hist_win.push_back(bucket_win);
    closes++;
    close_cycle = s;
    moving_average(s);
    bucket = 0;
    bucket_win = 0;
  endfunction

  // Moving average of the window currents over the newest SustWindow buckets
  function void moving_average(longint unsigned s);
    longint unsigned sum = 0;
    longint unsigned wins = 0;
    real avg;
    if (hist_sum.size() < SustWindow) return;
    for (int k = hist_sum.size() - SustWindow; k < hist_sum.size(); k++) begin
      sum += hist_sum[k];
      wins += hist_win[k];
    end
    avg = real'(sum) / real'(wins);
    if (load_on && avg > worst_avg) worst_avg = avg;
    if (check_from == 0 || s <= check_from) return;
    if (avg > worst_avg_after) worst_avg_after = avg;
    avg_checks++;
    if (sum > SustLimit * wins) avg_over++;
    check(sum <= SustLimit * wins, $sformatf(
          "bucket %0d closed in cycle %0d: domain %0d window currents average %0.2f A over the last %0d buckets, above the sustained limit %0.2f A",
          closes, s, Dom, avg / 64.0, SustWindow, real'(SustLimit) / 64.0));
  endfunction

  // Allowance of the domain, from the limit, the bucket length and the ring
  function void compute_q();
    longint signed h = longint'(comp_w) * longint'(SustLimit) * longint'(BucketWindows) - longint'(comp_r);
    if (h < 0) h = 0;
    if (h > 64'hFFFF_FFFF) h = 64'hFFFF_FFFF;
    q_next = longint'(h) / BucketWindows;
    if (q_next > SustLimit) q_next = SustLimit;
    q_next_at = comp_at + QDelay;
    q_pending = 1'b1;
  endfunction

  // Tenant power at the present rail voltage
  function void drive_tenant();
    real scale = real'(env.vr[Dom].code_now) / real'(CodeHigh);
    for (int c = 0; c < 4; c++) begin
      real w = load_on ? activity[c] * WantW * scale * scale : 0.0;
      if (w != last_w[c]) begin
        env.core[4*Dom+c].set_direct(w, env.evt_window);
        last_w[c] = w;
      end
    end
  endfunction

  virtual function void on_cycle(longint unsigned t);
    vr_req_t req = env.vif.vr_req[Dom];
    vr_rsp_t rsp = env.vif.vr_rsp[Dom];
    int unsigned u = volt.code(Dom, req, p.dom_state[Dom].vcode);
    volt.take(Dom, req, rsp);
    u_at[t] = u;
    if (u_at.exists(t - 64)) u_at.delete(t - 64);

    // Voltage fall: the first lowering request after the test arms it
    if (armed && fall_cycle == 0 && req.req && int'(req.code) < int'(env.vr[Dom].code_now)) fall_cycle = t;
    if (fall_cycle != 0 && check_from == 0 && p.tick.period && t > fall_cycle) check_from = t;

    // Window current of the latest record, at the check code of its cycle
    if (p.est.valid && p.est.core / 4 == Dom) begin
      longint unsigned pw = 0;
      total[p.est.core%4] = p.est.total;
      foreach (total[c]) pw += total[c];
      cur = (u == 0) ? 0 : (25 * pw) / (2 * u);
      if (cur > 65535) cur = 65535;
    end
    if (p.tick.window) begin
      bucket += cur;
      bucket_win++;
      if (p.tick.bucket) close_bucket(t);
    end

    // Allowance computed in its slot and in force after it
    if (comp_pending && t == comp_at) begin
      compute_q();
      comp_pending = 1'b0;
    end
    if (q_pending && t >= q_next_at) begin
      q_now = q_next;
      q_have = 1'b1;
      q_pending = 1'b0;
    end
    if (q_have) q_at[t] = q_now;
    if (q_at.exists(t - 64)) q_at.delete(t - 64);

    // Cap the allocator reads in the cycle after the strobe, from a code and allowance of the last Nd cycles
    if (alloc_running && t == period_cycle + 1) begin
      longint unsigned q;
      alloc_q_have = q_max(period_cycle - Nd, period_cycle - 1, q);
      alloc_q = q;
      alloc_u = u_max(period_cycle - Nd, period_cycle - 1);
      alloc_cap = p.dom_cap[Dom];
      if (alloc_q_have) begin
        longint unsigned bound = to_pwr(alloc_q, alloc_u);
        check(alloc_cap <= bound, $sformatf(
              "cycle %0d: domain %0d cap %0d at the allocation, above the allowance %0d (%0.2f A) at code %0d (%0d)",
              t, Dom, alloc_cap, alloc_q, real'(alloc_q) / 64.0, alloc_u, bound));
      end
    end
    drive_tenant();
  endfunction

  // Budget of the domain over its check code within the allowance, then the tenant takes it
  virtual function void on_alloc(longint unsigned t);
    longint unsigned b = 0;
    real scale = real'(env.vr[Dom].code_now) / real'(CodeHigh);
    for (int c = 4 * Dom; c < 4 * Dom + 4; c++) b += last_core_budget[c];
    last_budget = b;
    if (alloc_q_have) begin
      real ratio = (alloc_q == 0) ? ((b == 0) ? 0.0 : 99.0) : 25.0 * real'(b) / (2.0 * real'(alloc_u) * real'(alloc_q));
      if (ratio > worst_budget_ratio) worst_budget_ratio = ratio;
      budget_checks++;
      if (25 * b > 2 * alloc_q * alloc_u) budget_over++;
      check(25 * b <= 2 * alloc_q * alloc_u, $sformatf(
            "cycle %0d: domain %0d granted %0d (%0.3f W), %0.2f A at code %0d, above the allowance %0.2f A (cap %0d)",
            t, Dom, b, real'(b) / 1024.0, 25.0 * real'(b) / (2.0 * real'(alloc_u)) / 64.0, alloc_u,
            real'(alloc_q) / 64.0, alloc_cap));
    end
    for (int c = 0; c < 4; c++) begin
      real want = WantW * scale * scale;
      real got = real'(last_core_budget[4*Dom+c]) / 1024.0;
      activity[c] = (want <= 0.0) ? 0.0 : ((got < want) ? got / want : 1.0);
    end
  endfunction

  task automatic wait_closes(int unsigned n);
    while (closes < n) @(posedge env.vif.clk);
  endtask

  function void report_bucket(string what);
    progress($sformatf(
             "%s: bucket %0d averaged %0.2f A, allowance %0.2f A, cap %0.3f W, last grant %0.3f W, code %0d, rail %0d",
             what, closes, real'(hist_sum[$]) / real'(hist_win[$]) / 64.0, real'(q_now) / 64.0,
             real'(p.dom_cap[Dom]) / 1024.0, real'(last_budget) / 1024.0, p.dom_state[Dom].vcode, env.vr[Dom].code_now));
  endfunction

  // Disable DVFS and wait until the sequencer has stopped
  task automatic stop_dvfs();
    logic [31:0] v;
    pwr_wr(RegCtrl, 32'h1 << CtrlCapEn);
    do begin
      env.wait_cycles(10);
      rd(RegStatus, v);
    end while (v[StatusDvfsActive]);
  endtask

  virtual task run();
    longint unsigned s0;
    progress($sformatf("reset, 200-cycle windows, %0d-window periods, %0d-window buckets, sustained window %0d",
                       PeriodWindows, BucketWindows, SustWindow));
    pwr_start();
    if (p == null) return;
    foreach (env.core[c]) begin
      env.core[c].p_leak = 0.0;
      env.core[c].set_direct(0.0, 400);
    end
    review_timebase(PeriodWindows, BucketWindows);
    direct_weights();
    pwr_wr(RegIdleThr, 0);

    // Every rail at code 200 whatever the ratio
    for (int r = 0; r < int'(NumRatios); r++) wr(vf_addr(r), CodeHigh - VfGuard);
    wr(RegVfGuard, VfGuard);

    // Domain 0 in partition 0 with a large demand, the other cores idle in partition 1
    pwr_wr(RegMode, 32'h0000_0200);
    pwr_wr(RegSocketLimit, 200 * 1024);
    for (int c = 0; c < int'(MaxCores); c++) pwr_wr(core_map_addr(c), (c / 4 == Dom) ? 0 : 1);
    set_part(0, 100.0, 0.0);
    set_part(1, 0.0, 0.0);
    wr(dom_addr(Dom, DomSustLimit), SustLimit);
    wr(RegSustWindow, SustWindow);
    set_ctrl(1'b1, 1'b1);
    s0 = env.vif.cycle;
    while (!(p.dvfs_active && p.dom_state[Dom].vcode == CodeHigh && !env.vif.vr_req[Dom].req)) begin
      env.wait_cycles(20);
      if (env.vif.cycle > s0 + 40000) begin
        error($sformatf("domain %0d not at code %0d 40,000 cycles after the enable", Dom, CodeHigh));
        break;
      end
    end
    wait_timebase();
    progress($sformatf("DVFS on, domain %0d at code %0d; sustained limit %0.1f A (%0.3f W at code %0d), tenant wants %0.1f W",
                       Dom, p.dom_state[Dom].vcode, real'(SustLimit) / 64.0,
                       real'(to_pwr(SustLimit, CodeHigh)) / 1024.0, CodeHigh, 4.0 * WantW));

    // Load above the limit until the cap holds it
    load_on = 1'b1;
    foreach (activity[c]) activity[c] = 1.0;
    for (int b = 1; b <= SteadyBuckets; b++) begin
      wait_closes(closes + 1);
      env.wait_cycles(400);
      report_bucket("steady");
    end
    check(q_have, "no allowance computed before the voltage fall");
    check(last_budget + 16 >= alloc_cap && alloc_cap < longint'(4.0 * WantW * 1024.0), $sformatf(
          "domain %0d not held at its cap before the fall: grant %0d, cap %0d, want %0.0f", Dom, last_budget,
          alloc_cap, 4.0 * WantW * 1024.0));

    // Lower every rail by 20 % in the middle of a period inside the next bucket
    wait_closes(closes + 1);
    wait_periods(1);
    env.wait_cycles(1200);
    progress($sformatf("DVFS off, V/F table to code %0d, DVFS on: the sequencer lowers the rails by 20 %%",
                       CodeLow));
    stop_dvfs();
    for (int r = 0; r < int'(NumRatios); r++) wr(vf_addr(r), CodeLow - VfGuard);
    armed = 1'b1;
    set_ctrl(1'b1, 1'b1);
    s0 = env.vif.cycle;
    while (fall_cycle == 0 && env.vif.cycle < s0 + 20000) env.wait_cycles(10);
    check(fall_cycle != 0, "domain 0 voltage never lowered");
    while (check_from == 0) @(posedge env.vif.clk);
    progress($sformatf("lowering request in cycle %0d, %0d cycles after the bucket close and %0d before the next period boundary",
                       fall_cycle, fall_cycle - close_cycle, check_from - fall_cycle));
    for (int b = 1; b <= AfterBuckets; b++) begin
      wait_closes(closes + 1);
      env.wait_cycles(400);
      report_bucket("after the fall");
    end
    check(env.vr[Dom].code_now == CodeLow, $sformatf("rail of domain %0d at code %0d, expected %0d", Dom,
                                                     env.vr[Dom].code_now, CodeLow));
    check(budget_checks >= 20 && avg_checks >= AfterBuckets, $sformatf(
          "too few checks: %0d grants, %0d moving averages", budget_checks, avg_checks));
    progress($sformatf("%0d grants checked, %0d above the allowance, worst grant %0.4f of the allowance",
                       budget_checks, budget_over, worst_budget_ratio));
    progress($sformatf("%0d moving averages after the fall, %0d above the limit, worst %0.2f A (worst under load %0.2f A) against %0.2f A",
                       avg_checks, avg_over, worst_avg_after / 64.0, worst_avg / 64.0, real'(SustLimit) / 64.0));
    pwr_summary();
  endtask
endclass
