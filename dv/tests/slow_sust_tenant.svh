// One tenant's burst against another tenant's guarantee under the sustained limit

`ifndef SLOW_SUST_TENANT_SVH
`define SLOW_SUST_TENANT_SVH
`include "pwr_review_common.svh"

class slow_sust_tenant extends pwr_review_base;
  localparam int unsigned BucketWindows = 40;
  localparam int unsigned SustWindow = 8;
  localparam int unsigned VoltCode = 200;  // 1 V
  localparam longint unsigned SustLimit = 20 * 64;  // 20 A
  localparam longint unsigned CapMin = 5 * 1024;  // 5 A at 1 V
  localparam longint unsigned CapMax = 40 * 1024;  // 40 A at 1 V
  localparam real GuaranteeW = 8.0;

  // Tenant A on cores 0 and 1, tenant B on cores 2 and 3, all of domain 0
  bit a_on = 1'b0;
  bit b_on = 1'b0;
  real a_want_w = 20.0;
  real b_want_w = 4.0;

  // Bucket model of domain 0
  longint unsigned total[4];
  longint unsigned bucket_cur = 0;
  int unsigned bucket_win = 0;
  longint unsigned hist_cur[$];
  int unsigned hist_win[$];
  int unsigned closes = 0;
  longint unsigned close_cycle = 0;
  bit cap_known = 1'b0;
  longint unsigned cap_worst = 0;
  longint unsigned cap_bound = 0;
  real worst_avg_a = 0.0;

  // B's return
  int unsigned b_allocs = 0;
  int unsigned b_short = 0;
  real b_worst_w = 1.0e9;
  bit over_phase = 1'b0;
  int unsigned over_allocs = 0;

  function new(kpc_env env);
    super.new(env, "slow_sust_tenant");
  endfunction

  // Sustained-limit power at a code, with the cap's conversion factor
  static function longint unsigned limit_pwr(longint unsigned amps, longint unsigned code);
    return (amps * code * 5242) >> 16;
  endfunction

  // Each tenant draws what it is given, up to what it wants
  virtual function void on_alloc(longint unsigned t);
    for (int c = 0; c < 4; c++) begin
      bit on = (c < 2) ? a_on : b_on;
      real want = (c < 2) ? a_want_w : b_want_w;
      real got = real'(last_core_budget[c]) / 1024.0;
      env.core[c].set_direct(on ? ((got < want) ? got : want) : 0.0, env.evt_window);
    end

    // B's guarantee from the second allocation after its demand
    if (run_in.demand[1] != 0 && !over_phase) begin
      real b_w = real'(last_core_budget[2] + last_core_budget[3]) / 1024.0;
      b_allocs++;
      if (b_allocs >= 2) begin
        if (b_w < b_worst_w) b_worst_w = b_w;
        if (b_w < GuaranteeW - 16.0 / 1024.0) b_short++;
        check(b_w >= GuaranteeW - 16.0 / 1024.0, $sformatf(
              "cycle %0d: tenant B has %0.3f W, %0d allocations after its %0.1f W guaranteed demand returned",
              t,
              b_w,
              b_allocs,
              GuaranteeW
              ));
      end
    end
    if (over_phase && run_in.guarantee[1] > longint'(GuaranteeW * 1024.0)) over_allocs++;
  endfunction

  virtual function void on_cycle(longint unsigned t);
    longint unsigned v = p.dom_state[0].vcode;

    // Check the limit power that the allocator reads
    if (cap_known && alloc_running && t == period_cycle + 1)
      check(p.dom_sust_pwr[0] == pwr_t'(limit_pwr(SustLimit, v)), $sformatf(
            "cycle %0d: domain 0 sustained power %0d, expected %0d for %0.1f A at code %0d",
            t,
            p.dom_sust_pwr[0],
            limit_pwr(SustLimit, v),
            real'(SustLimit) / 64.0,
            v
            ));

    // Latest totals and window currents of domain 0
    if (p.est.valid && p.est.core < 4) total[p.est.core] = p.est.total;
    if (p.tick.window) begin
      longint unsigned pw = total[0] + total[1] + total[2] + total[3];
      longint unsigned cur = (v == 0) ? 0 : (25 * pw) / (2 * v);
      bucket_cur += (cur > 65535) ? 65535 : cur;
      bucket_win++;
      if (p.tick.bucket) close_bucket(t);
    end

    // The allowance never exceeds the sustained limit once the first cap is out
    if (cap_known) begin
      cap_bound = limit_pwr(SustLimit, v);
      if (cap_bound < CapMin) cap_bound = CapMin;
      if (p.dom_cap[0] > cap_worst) cap_worst = p.dom_cap[0];
    end else if (closes > 0 && t > close_cycle + 300) cap_known = 1'b1;
  endfunction

  // Close a bucket and check the moving average over the sustained window
  function void close_bucket(longint unsigned t);
    longint unsigned sum_cur = 0;
    longint unsigned sum_win = 0;
    hist_cur.push_back(bucket_cur);
    hist_win.push_back(bucket_win);
    bucket_cur = 0;
    bucket_win = 0;
    closes++;
    close_cycle = t;
    if (hist_cur.size() >= SustWindow) begin
      for (int k = hist_cur.size() - SustWindow; k < hist_cur.size(); k++) begin
        sum_cur += hist_cur[k];
        sum_win += hist_win[k];
      end
      if (real'(sum_cur) / real'(sum_win) / 64.0 > worst_avg_a) worst_avg_a = real'(sum_cur) / real'(sum_win) / 64.0;
      check(sum_cur <= SustLimit * sum_win, $sformatf(
            "bucket %0d: domain 0 averaged %0.2f A over the last %0d buckets, above the sustained limit %0.1f A",
            closes,
            real'(sum_cur) / real'(sum_win) / 64.0,
            SustWindow,
            real'(SustLimit) / 64.0
            ));
    end
    if (cap_known) begin
      check(cap_worst <= cap_bound, $sformatf(
            "bucket %0d: domain 0 cap reached %0.3f W, above the sustained limit %0.1f A at code %0d (%0.3f W)",
            closes,
            real'(cap_worst) / 1024.0,
            real'(SustLimit) / 64.0,
            p.dom_state[0].vcode,
            real'(cap_bound) / 1024.0
            ));
      cap_worst = 0;
    end
  endfunction

  task automatic wait_closes(int unsigned n);
    while (closes < n) @(posedge env.vif.clk);
  endtask

  task automatic report_bucket(string what);
    progress($sformatf(
             "%s: bucket %0d closed, domain 0 drew %0.2f A, cap now %0.3f W, tenant A %0.3f W, tenant B %0.3f W",
             what,
             closes,
             real'(hist_cur[$]) / real'(hist_win[$]) / 64.0,
             real'(p.dom_cap[0]) / 1024.0,
             real'(last_core_budget[0] + last_core_budget[1]) / 1024.0,
             real'(last_core_budget[2] + last_core_budget[3]) / 1024.0
             ));
  endtask

  virtual task run();
    logic [31:0] flags;
    progress("reset, 200-cycle windows, 20-window periods, 40-window buckets (2 periods)");
    pwr_start();
    review_timebase(20, BucketWindows);
    direct_weights();
    foreach (total[c]) total[c] = 0;

    // Every rail at 1 V whatever the ratio
    for (int r = 0; r < int'(NumRatios); r++) wr(vf_addr(r), VoltCode - 2);
    wr(RegVfGuard, 2);
    pwr_wr(RegIdleThr, 0);

    // Tenants A and B share domain 0, the other cores idle in a third partition
    pwr_wr(RegMode, 32'h0000_0300);
    pwr_wr(RegSocketLimit, 200 * 1024);
    for (int c = 0; c < int'(MaxCores); c++) pwr_wr(core_map_addr(c), (c < 2) ? 0 : ((c < 4) ? 1 : 2));
    set_direct(0, MaxCores - 1, 0.0);
    set_part(0, 40.0, GuaranteeW);
    set_part(1, 0.0, GuaranteeW);
    set_part(2, 0.0, 0.0);
    wr(dom_addr(0, DomSustLimit), SustLimit);
    wr(dom_addr(0, DomCapMin), CapMin);
    wr(dom_addr(0, DomCapMax), CapMax);
    dom_cap_max[0] = CapMax;
    wr(RegSustWindow, SustWindow);
    set_ctrl(1'b1, 1'b1);
    progress("sustained limit 20 A over 8 buckets, clamps 5 A and 40 A, 8 W guaranteed to each tenant");

    // Idle
    wait_closes(7);
    report_bucket("idle");

    // A's burst
    progress("tenant A draws what it is given, up to 40 A");
    a_on = 1'b1;
    for (int b = 0; b < 4; b++) begin
      wait_closes(8 + b);
      report_bucket("burst");
    end

    // B's guarantee returns
    progress("tenant B demands its 8 W");
    b_on = 1'b1;
    pwr_wr(part_addr(1, PartDemand), 32'(longint'(GuaranteeW * 1024.0)));
    for (int b = 0; b < 4; b++) begin
      wait_closes(12 + b);
      report_bucket("return");
    end
    check(b_allocs >= 6, $sformatf("only %0d allocations with B's demand", b_allocs));
    progress($sformatf(
             "tenant B short of its guarantee in %0d of %0d allocations from the second on, least %0.3f W",
             b_short,
             (b_allocs > 0) ? b_allocs - 1 : 0,
             b_worst_w
             ));

    // Guaranteed parts above the sustained limit
    progress("guarantees raised to 12 W each, 24 W above the 20 A limit at 1 V");
    over_phase = 1'b1;
    pwr_wr(part_addr(1, PartDemand), 12 * 1024);
    pwr_wr(part_addr(0, PartGuarantee), 12 * 1024);
    pwr_wr(part_addr(1, PartGuarantee), 12 * 1024);
    while (over_allocs < 2) @(posedge env.vif.clk);
    check(p.dom_oversub[0], "domain 0 oversubscription not set with its guarantees above the sustained limit");
    rd(dom_addr(0, DomFlags), flags);
    check(flags[3], $sformatf("domain 0 FLAGS 0x%02h without OVERSUB", flags[7:0]));
    progress($sformatf(
             "worst moving average %0.2f A against the limit %0.1f A, %0d buckets", worst_avg_a, real'(SustLimit) / 64.0,
             closes));
    pwr_summary();
  endtask
endclass

`endif
