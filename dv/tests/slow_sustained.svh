// Sustained current limit: bucket ring, domain caps and the sustained-active flag

`include "pwr_common.svh"


class slow_sustained extends pwr_test_base;
  localparam int unsigned IrqSustBit = 5;
  localparam int unsigned RingDepth = 64;
  localparam longint unsigned Sat32 = 64'hFFFF_FFFF;

  // Registers as written
  int unsigned bucket_windows = 5;
  int unsigned sust_window = 8;
  longint unsigned sust_limit[MaxDomains];
  longint unsigned cap_min[MaxDomains];
  longint unsigned cap_max[MaxDomains];

  // Estimate and bucket model
  longint unsigned total[MaxCores];
  longint unsigned latest_cur[MaxDomains];
  longint unsigned bucket[MaxDomains];
  longint unsigned ring[RingDepth][MaxDomains];
  int unsigned ring_head = 0;
  int unsigned ring_count = 0;
  int unsigned ring_w = 0;
  bit ring_valid = 1'b0;
  int unsigned closes = 0;
  longint unsigned close_strobe = 0;
  longint unsigned run_sum[MaxDomains];
  int unsigned avg_len = 0;
  bit pass_pending[MaxDomains];

  // Expected outputs
  longint unsigned next_cap[MaxDomains];
  bit next_active[MaxDomains];
  longint unsigned next_at[MaxDomains];
  bit next_pending[MaxDomains];
  longint unsigned exp_cap[MaxDomains];
  bit exp_active[MaxDomains];
  bit have_cap[MaxDomains];
  longint unsigned last_q[MaxDomains];
  longint unsigned exp_lo[MaxDomains];
  longint unsigned exp_hi[MaxDomains];
  longint unsigned exp_pl[MaxDomains];
  longint unsigned next_lo[MaxDomains];
  longint unsigned next_hi[MaxDomains];
  longint unsigned next_pl[MaxDomains];
  bit writing = 1'b0;

  // Limit power of the register and code of each recent cycle, oldest first, and the
  // cycles since the last register write
  longint unsigned pl_hist[MaxDomains][$];
  int unsigned quiet = 0;

  // Figures
  int unsigned
      caps_checked = 0, cycles_checked = 0, active_buckets = 0, clamp_min = 0, clamp_max = 0;
  int unsigned restarts = 0;
  int unsigned sust_pwr_checked = 0;
  bit irq_seen = 1'b0;

  function new(kpc_env env);
    super.new(env, "slow_sustained");
    foreach (sust_limit[d]) begin
      sust_limit[d] = 16'hFFFF;
      cap_min[d] = 0;
      cap_max[d] = 24'hFFFFFF;
      bucket[d] = 0;
      latest_cur[d] = 0;
      have_cap[d] = 1'b0;
      next_pending[d] = 1'b0;
      pass_pending[d] = 1'b0;
      exp_active[d] = 1'b0;
    end
    foreach (total[c]) total[c] = 0;
  endfunction

  function longint unsigned dom_power(int unsigned d);
    longint unsigned s = 0;
    for (int unsigned c = 4 * d; c < 4 * d + 4; c++) s += total[c];
    return s;
  endfunction

  // Close a bucket into the ring, as of cycle s + 5
  function void close_bucket(longint unsigned s);
    int unsigned w_reg = (sust_window == 0) ? 1 : ((sust_window > 64) ? 64 : sust_window);
    int unsigned n, keep;
    if (!ring_valid || w_reg != ring_w) begin
      ring_count = 0;
      restarts++;
    end
    ring_valid = 1'b1;
    ring_w = w_reg;

    // Write the new bucket at the head, newest first when summing
    ring_head = (ring_head + 1) % RingDepth;
    foreach (bucket[d]) ring[ring_head][d] = bucket[d];
    if (ring_count < RingDepth) ring_count++;
    n = ring_count;
    keep = (n < w_reg - 1) ? n : w_reg - 1;
    foreach (run_sum[d]) begin
      run_sum[d] = 0;
      for (int unsigned k = 0; k < keep; k++)
      run_sum[d] += ring[(ring_head+RingDepth-k)%RingDepth][d];
      bucket[d] = 0;
      pass_pending[d] = 1'b1;
    end
    avg_len = (w_reg < n + 1) ? w_reg : n + 1;
    close_strobe = s;
    closes++;
  endfunction

  // Cap of one domain, computed in cycle a
  function void domain_cap(int unsigned d, longint unsigned a);
    longint unsigned l = sust_limit[d];
    longint unsigned nw = bucket_windows;
    longint unsigned v = p.dom_state[d].vcode;
    longint signed   h = longint'(avg_len) * longint'(l) * longint'(nw) - longint'(run_sum[d]);
    longint unsigned q, pw, pl, cap;
    if (h < 0) h = 0;
    if (h > longint'(Sat32)) h = longint'(Sat32);
    // The allowance never exceeds the limit itself
    q = (nw == 0) ? l : longint'(h) / nw;
    if (q > l) q = l;
    pw  = (q * v * 5242) >> 16;
    pl  = (l * v * 5242) >> 16;
    cap = pw;
    if (cap < cap_min[d]) begin
      cap = cap_min[d];
      clamp_min++;
    end
    if (cap > cap_max[d]) begin
      cap = cap_max[d];
      clamp_max++;
    end
    if (cap > pl) cap = pl;
    next_cap[d] = cap;
    next_lo[d] = cap_min[d];
    next_hi[d] = cap_max[d];
    next_pl[d] = pl;
    next_active[d] = (q < l);
    next_at[d] = a + 39;
    next_pending[d] = 1'b1;
    last_q[d] = q;
  endfunction

  virtual function void on_cycle(longint unsigned t);
    // Latest totals and domain currents at each record's code, the record of
    // the strobe cycle included
    if (p.est.valid && p.est.core < MaxCores) begin
      int unsigned d = p.est.core / 4;
      longint unsigned v = p.dom_state[d].vcode;
      total[p.est.core] = p.est.total;
      latest_cur[d] = (v == 0) ? 0 : (25 * dom_power(d)) / (2 * v);
      if (latest_cur[d] > 65535) latest_cur[d] = 65535;
    end

    // Window currents into the open bucket
    if (p.tick.window) begin
      foreach (bucket[d]) begin
        bucket[d] += latest_cur[d];
        if (bucket[d] > Sat32) bucket[d] = Sat32;
      end
      if (p.tick.bucket) close_bucket(t);
    end

    // Cap of each domain in its own slot
    foreach (pass_pending[d]) begin
      if (pass_pending[d] && t == close_strobe + 5 + 12 + 39 * d) begin
        domain_cap(d, t);
        pass_pending[d] = 1'b0;
      end
      if (next_pending[d] && t >= next_at[d]) begin
        exp_cap[d] = next_cap[d];
        exp_active[d] = next_active[d];
        exp_lo[d] = next_lo[d];
        exp_hi[d] = next_hi[d];
        exp_pl[d] = next_pl[d];
        have_cap[d] = 1'b1;
        next_pending[d] = 1'b0;
      end
    end

    // Limit power of this cycle's register and code
    quiet = writing ? 0 : ((quiet < MaxDomains + 2) ? quiet + 1 : quiet);
    foreach (pl_hist[d]) begin
      pl_hist[d].push_back((sust_limit[d] * p.dom_state[d].vcode * 5242) >> 16);
      if (pl_hist[d].size() > MaxDomains + 2) void'(pl_hist[d].pop_front());
    end

    // Cap on the allocator input, every cycle outside register writes
    if (!writing)
      foreach (exp_cap[d]) begin
        longint unsigned want = have_cap[d] ? exp_cap[d] : cap_max[d];
        longint unsigned seen = p.dom_cap[d];
        check(seen == want, $sformatf(
              "cycle %0d: domain %0d cap %0d, expected %0d%s",
              t,
              d,
              seen,
              want,
              have_cap[d] ? "" : " (CAP_MAX before the first cap)"
              ));
        // Limit power of the register and code of one cycle from t - 9 to t - 2, checked
        // once the model's register copy has been right over those cycles
        if (quiet >= MaxDomains + 2) begin
          bit found = 1'b0;
          for (int unsigned k = 0; k < MaxDomains; k++)
          if (p.dom_sust_pwr[d] == pwr_t'(pl_hist[d][k])) found = 1'b1;
          check(found, $sformatf(
                "cycle %0d: domain %0d sustained limit power %0d, not that of any cycle from t - %0d to t - 2 (%0d at t - 2)",
                t,
                d,
                p.dom_sust_pwr[d],
                MaxDomains + 1,
                pl_hist[d][MaxDomains-1]
                ));
          sust_pwr_checked++;
        end
        if (have_cap[d]) begin
          longint unsigned top = (exp_hi[d] < exp_pl[d]) ? exp_hi[d] : exp_pl[d];
          check(seen >= ((exp_lo[d] < top) ? exp_lo[d] : top) && seen <= top, $sformatf(
                "cycle %0d: domain %0d cap %0d outside [%0d, %0d] of its computation",
                t,
                d,
                seen,
                exp_lo[d],
                top
                ));
        end
      end
    cycles_checked++;
    if (env.vif.irq === 1'b1) irq_seen = 1'b1;
  endfunction

  // Compare CAP, FLAGS.SUST_ACTIVE and IRQ_STATUS with the model
  task automatic check_registers(string what);
    logic [31:0] data, status;
    bit any_active = 1'b0;
    for (int unsigned d = 0; d < MaxDomains; d++) begin
      longint unsigned want = have_cap[d] ? exp_cap[d] : cap_max[d];
      rd(dom_addr(d, DomCap), data);
      check(data[23:0] == want, $sformatf(
            "%s: domain %0d CAP reads %0d, expected %0d", what, d, data[23:0], want));
      rd(dom_addr(d, DomFlags), data);
      check(data[1] == exp_active[d], $sformatf(
            "%s: domain %0d FLAGS.SUST_ACTIVE %0d, expected %0d", what, d, data[1], exp_active[d]));
      any_active |= exp_active[d];
      caps_checked++;
    end
    rd(RegIrqStatus, status);
    if (any_active) begin
      check(status[IrqSustBit], $sformatf(
            "%s: IRQ_STATUS 0x%03h lacks the sustained bit", what, status));
      active_buckets++;
    end else begin
      // Clear and look again, no domain is active so the bit must stay clear
      wr(RegIrqStatus, 32'h1 << IrqSustBit);
      rd(RegIrqStatus, status);
      check(!status[IrqSustBit], $sformatf(
            "%s: IRQ_STATUS 0x%03h keeps the sustained bit with no domain active", what, status));
    end
  endtask

  // Wait for the next close and until every cap of it is visible
  task automatic next_bucket();
    int unsigned n = closes;
    while (closes == n) @(posedge env.vif.clk);
    while (env.vif.cycle < close_strobe + 56 + 39 * MaxDomains + 20) @(posedge env.vif.clk);
  endtask

  task automatic dom_wr(int unsigned d, logic [15:0] offset, longint unsigned value);
    writing = 1'b1;
    wr(dom_addr(d, offset), 32'(value));
    env.wait_cycles(2);
    case (offset)
      DomSustLimit: sust_limit[d] = value;
      DomCapMin: cap_min[d] = value;
      DomCapMax: cap_max[d] = value;
      default: ;
    endcase
    writing = 1'b0;
  endtask

  task automatic run_buckets(int unsigned count, string what);
    for (int unsigned b = 0; b < count; b++) begin
      next_bucket();
      check_registers($sformatf("%s bucket %0d", what, b));
      if (b % 5 == 4 || b + 1 == count)
        progress($sformatf(
                 "%s bucket %0d: domain 0 cap %0d (Q %0d, limit %0d, active %0d), domain 1 cap %0d",
                 what,
                 b,
                 exp_cap[0],
                 last_q[0],
                 sust_limit[0],
                 exp_active[0],
                 exp_cap[1]
                 ));
    end
  endtask

  virtual task run();
    int unsigned rise_bucket = 0;
    bit released = 1'b0;

    pwr_start();
    program_weights();
    wr(RegIrqStatus, 32'h3FF);
    wr(RegIrqEn, 32'h1 << IrqSustBit);

    // Limits and clamps before any bucket closes
    dom_wr(0, DomSustLimit, 300);
    dom_wr(0, DomCapMin, 5000);
    dom_wr(0, DomCapMax, 30000);
    dom_wr(1, DomSustLimit, 4000);
    dom_wr(1, DomCapMin, 2000);
    dom_wr(1, DomCapMax, 60000);
    dom_wr(2, DomCapMax, 900000);
    dom_wr(3, DomSustLimit, 0);
    wr(RegSustWindow, sust_window);
    check_registers("before the first bucket");

    // Voltage codes follow the ratio once DVFS runs; sensors masked so no thermal limit acts
    for (int r = 0; r < 64; r++) wr(vf_addr(r), (r < 8) ? 0 : ((r >= 59) ? 255 : (r - 8) * 5));
    wr(RegVfGuard, 0);
    for (int s = 0; s < 32; s++) wr(16'(SensorBase + 4 * s), 32'h8E00_0C00);

    // Short buckets, loaded together with the short timebase
    progress(
        $sformatf(
        "bucket of %0d windows of 200 cycles, sustained window %0d", bucket_windows, sust_window));
    wr(RegBucketWindows, bucket_windows);
    pwr_timebase(200, 20);
    env.evt_window = 200;
    env.set_activity(0, MaxCores - 1, 0.2);
    env.set_activity(0, 3, 1.0);

    // Domain 0 above its limit
    run_buckets(20, "overload");
    check(exp_active[0], "domain 0 not sustained-active after 20 overloaded buckets");
    check(!exp_active[1], "domain 1 active below its limit");
    check(irq_seen, "irq pin never rose for the sustained limit");
    check(exp_cap[0] == cap_min[0], $sformatf(
          "domain 0 cap %0d not at CAP_MIN under overload", exp_cap[0]));

    // Load falls, the cap recovers
    progress("domain 0 load falls");
    env.set_activity(0, 3, 0.05);
    for (int unsigned b = 0; b < 30 && !released; b++) begin
      run_buckets(1, "recovery");
      if (!exp_active[0]) begin
        released = 1'b1;
        rise_bucket = b;
      end
    end
    check(released, "domain 0 still active 30 buckets after the load fell");
    run_buckets(sust_window + 2, "recovered");
    check(!exp_active[0], "domain 0 active again at low load");
    check(exp_cap[0] > cap_min[0], $sformatf(
          "domain 0 cap %0d did not recover above CAP_MIN", exp_cap[0]));
    progress($sformatf(
             "domain 0 left the sustained limit %0d buckets after the load fell", rise_bucket + 1));

    // Window change restarts the ring
    progress("sustained window 8 -> 3, domain 0 overloaded again");
    env.set_activity(0, 3, 1.0);
    begin
      int unsigned r = restarts;
      sust_window = 3;
      wr(RegSustWindow, sust_window);
      run_buckets(12, "window 3");
      check(exp_active[0], "domain 0 not sustained-active with window 3 under overload");
      check(restarts == r + 1, $sformatf("model saw %0d restarts", restarts - r));
    end
    progress("sustained window 3 -> 64");
    sust_window = 64;
    wr(RegSustWindow, sust_window);
    run_buckets(10, "window 64");

    // Same window written again, the ring keeps its buckets
    begin
      int unsigned r = restarts;
      wr(RegSustWindow, sust_window);
      run_buckets(3, "window 64 rewritten");
      check(restarts == r, "model restarted on an unchanged window");
    end

    // Random limits, clamps and loads
    progress("random limits, clamps and loads");
    sust_window = 6;
    wr(RegSustWindow, sust_window);
    for (int unsigned k = 0; k < 6; k++) begin
      for (int unsigned d = 0; d < MaxDomains; d++) begin
        longint unsigned lo = $urandom_range(0, 40000);
        dom_wr(d, DomSustLimit, $urandom_range(0, 2000));
        dom_wr(d, DomCapMin, lo);
        dom_wr(d, DomCapMax, ($urandom_range(0, 9) == 0) ? lo / 2 : lo + $urandom_range(0, 60000));
        env.set_activity(4 * d, 4 * d + 3, real'($urandom_range(0, 100)) / 100.0);
      end
      run_buckets(5, $sformatf("random %0d", k));
    end

    // Voltage moves with the ceiling ratio, caps and currents follow the code
    progress("DVFS on, random ceilings move the voltage codes");
    set_ctrl(1'b0, 1'b1);
    for (int unsigned k = 0; k < 5; k++) begin
      pwr_wr(RegRatioLimits, 32'h0000_0008 | ($urandom_range(10, 50) << 8));
      run_buckets(4, $sformatf("ceiling %0d", k));
      progress(
          $sformatf(
          "domain 0 voltage code %0d, domain 5 code %0d", p.dom_state[0].vcode, p.dom_state[5].vcode
          ));
    end

    progress($sformatf(
             "%0d closes, %0d ring restarts, %0d cycles of caps checked, %0d register reads of caps",
             closes,
             restarts,
             cycles_checked,
             caps_checked
             ));
    progress($sformatf(
             "%0d buckets with a domain active, CAP_MIN clamps %0d, CAP_MAX clamps %0d",
             active_buckets,
             clamp_min,
             clamp_max
             ));
    progress($sformatf("%0d domain-cycles of sustained limit power checked", sust_pwr_checked));
    check(clamp_min > 0 && clamp_max > 0, "a clamp was never exercised");
    check(sust_pwr_checked > 0, "sustained limit power never checked");
  endtask
endclass
