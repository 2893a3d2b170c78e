// Sustained current limit: bucket ring, domain caps and the sustained-active flag

`include "pwr_common.svh"
`include "lim_common.svh"

class slow_sustained extends pwr_test_base;
  localparam int unsigned IrqSustBit = 5;
  localparam int unsigned RingDepth = 64;
  localparam int unsigned Nd = MaxDomains;
  localparam longint unsigned Sat32 = 64'hFFFF_FFFF;

  // Registers as written
  int unsigned bucket_windows = 5;
  int unsigned sust_window = 8;
  longint unsigned sust_limit[MaxDomains];
  longint unsigned cap_min[MaxDomains];
  longint unsigned cap_max[MaxDomains];
  int unsigned boot_code[MaxDomains];

  // Check code of every domain
  lim_volt_model volt;
  int unsigned u[MaxDomains];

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

  // Stored allowance and flag of each domain, and the ones being computed
  longint unsigned q_stored[MaxDomains];
  bit a_stored[MaxDomains];
  bit have_q[MaxDomains];
  longint unsigned q_next[MaxDomains];
  bit a_next[MaxDomains];
  longint unsigned q_at[MaxDomains];
  bit q_pending[MaxDomains];
  longint unsigned last_q[MaxDomains];

  // Conversion pipeline: one domain read per cycle from reset, shown two cycles later
  typedef struct {
    longint unsigned at;
    bit has_q;
    longint unsigned cap;
    bit active;
    longint unsigned pl;
    bit exact;  // the model's register copies were right in the read cycle
  } shown_t;
  shown_t shown_q[MaxDomains][$];
  shown_t shown[MaxDomains];
  longint unsigned rst_release = 0;

  // Expected outputs in this cycle, and by cycle for the register reads
  longint unsigned exp_cap[MaxDomains];
  bit exp_active[MaxDomains];
  bit exp_exact[MaxDomains];
  longint unsigned cap_hist[MaxDomains][longint unsigned];
  bit active_hist[MaxDomains][longint unsigned];
  bit writing = 1'b0;
  int unsigned quiet = 0;

  // Figures
  int unsigned
      caps_checked = 0, cycles_checked = 0, active_buckets = 0, clamp_min = 0, clamp_max = 0;
  int unsigned restarts = 0;
  int unsigned sust_pwr_checked = 0;
  longint unsigned cap_cycles = 0, cap_moves = 0;
  bit irq_seen = 1'b0;

  function new(kpc_env env);
    super.new(env, "slow_sustained");
    volt = new();
    foreach (sust_limit[d]) begin
      sust_limit[d] = 16'hFFFF;
      cap_min[d] = 0;
      cap_max[d] = 24'hFFFFFF;
      boot_code[d] = LimBootVcodeReset;
      bucket[d] = 0;
      latest_cur[d] = 0;
      have_q[d] = 1'b0;
      q_pending[d] = 1'b0;
      pass_pending[d] = 1'b0;
      exp_active[d] = 1'b0;
      exp_exact[d] = 1'b0;
      a_stored[d] = 1'b0;
      q_stored[d] = 0;
      last_q[d] = 0;
      shown[d].at = 0;
      shown[d].has_q = 1'b0;
      shown[d].exact = 1'b0;
    end
    foreach (total[c]) total[c] = 0;
  endfunction

  function longint unsigned dom_power(int unsigned d);
    longint unsigned s = 0;
    for (int unsigned c = 4 * d; c < 4 * d + 4; c++) s += total[c];
    return s;
  endfunction

  static function longint unsigned to_pwr(longint unsigned amps, longint unsigned code);
    return (amps * code * 5242) >> 16;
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

  // Allowance and flag of one domain, computed from cycle a and stored at the end of cycle a + 36
  function void domain_allowance(int unsigned d, longint unsigned a);
    longint unsigned l = sust_limit[d];
    longint unsigned nw = bucket_windows;
    longint signed   h = longint'(avg_len) * longint'(l) * longint'(nw) - longint'(run_sum[d]);
    longint unsigned q;
    if (h < 0) h = 0;
    if (h > longint'(Sat32)) h = longint'(Sat32);
    // The allowance never exceeds the limit itself
    q = (nw == 0) ? l : longint'(h) / nw;
    if (q > l) q = l;
    q_next[d] = q;
    a_next[d] = (q < l);
    q_at[d] = a + 37;
    q_pending[d] = 1'b1;
    last_q[d] = q;
  endfunction

  // Read of domain d in cycle t: limit power, and the cap from the stored allowance
  function void convert(int unsigned d, longint unsigned t);
    shown_t e;
    longint unsigned pq;
    e.at = t + 2;
    e.pl = to_pwr(sust_limit[d], u[d]);
    e.has_q = have_q[d];
    e.active = have_q[d] && a_stored[d];
    e.exact = !writing && quiet >= 2;
    pq = to_pwr(q_stored[d], u[d]);
    e.cap = pq;
    if (e.cap < cap_min[d]) e.cap = cap_min[d];
    if (e.cap > cap_max[d]) e.cap = cap_max[d];
    if (e.cap > e.pl) e.cap = e.pl;
    if (have_q[d]) begin
      if (pq < cap_min[d] && cap_min[d] <= cap_max[d] && cap_min[d] <= e.pl) clamp_min++;
      if (pq > cap_max[d] && cap_max[d] <= e.pl) clamp_max++;
    end
    shown_q[d].push_back(e);
  endfunction

  virtual function void on_cycle(longint unsigned t);
    // Check code of this cycle, then the acknowledges it takes
    foreach (u[d]) begin
      volt.boot[d] = boot_code[d];
      u[d] = volt.code(d, env.vif.vr_req[d], p.dom_state[d].vcode);
      volt.take(d, env.vif.vr_req[d], env.vif.vr_rsp[d]);
    end

    // Latest totals and domain currents at each record's check code, the record of
    // the strobe cycle included
    if (p.est.valid && p.est.core < MaxCores) begin
      int unsigned d = p.est.core / 4;
      total[p.est.core] = p.est.total;
      latest_cur[d] = (u[d] == 0) ? 0 : (25 * dom_power(d)) / (2 * u[d]);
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

    // Allowance of each domain in its own slot, stored for the reads from a + 37 on
    foreach (pass_pending[d]) begin
      if (pass_pending[d] && t == close_strobe + 5 + 12 + 37 * d) begin
        domain_allowance(d, t);
        pass_pending[d] = 1'b0;
      end
      if (q_pending[d] && t >= q_at[d]) begin
        q_stored[d] = q_next[d];
        a_stored[d] = a_next[d];
        have_q[d] = 1'b1;
        q_pending[d] = 1'b0;
      end
    end

    // Register copies count as right from the second cycle after a write
    quiet = writing ? 0 : ((quiet < Nd + 4) ? quiet + 1 : quiet);

    // One domain read per cycle, in index order from the first cycle after reset
    convert((t - rst_release) % Nd, t);

    // Outputs shown in this cycle
    foreach (shown_q[d]) begin
      while (shown_q[d].size() > 0 && shown_q[d][0].at <= t) shown[d] = shown_q[d].pop_front();
    end
    foreach (exp_cap[d]) begin
      longint unsigned prev = exp_cap[d];
      exp_cap[d] = shown[d].has_q ? shown[d].cap : cap_max[d];
      exp_active[d] = shown[d].has_q && shown[d].active;
      exp_exact[d] = (shown[d].at != 0) && shown[d].exact && !writing && quiet >= 3;
      if (exp_cap[d] != prev) cap_moves++;
      cap_hist[d][t] = exp_cap[d];
      active_hist[d][t] = exp_active[d];
      if (cap_hist[d].exists(t - 64)) begin
        cap_hist[d].delete(t - 64);
        active_hist[d].delete(t - 64);
      end
    end

    foreach (exp_cap[d]) begin
      // A shown cap never exceeds the shown limit power once the domain has an allowance
      if (shown[d].has_q) begin
        checks++;
        if (!(p.dom_cap[d] <= p.dom_sust_pwr[d]))
          error($sformatf("cycle %0d: domain %0d cap %0d above its sustained limit power %0d", t, d, p.dom_cap[d],
                          p.dom_sust_pwr[d]));
      end
      if (!exp_exact[d]) continue;
      checks++;
      if (!(p.dom_cap[d] == pwr_t'(exp_cap[d])))
        error($sformatf("cycle %0d: domain %0d cap %0d, expected %0d%s (allowance %0d, code %0d, limit power %0d)", t,
                        d, p.dom_cap[d], exp_cap[d], shown[d].has_q ? "" : " (CAP_MAX before the first allowance)",
                        q_stored[d], u[d], shown[d].pl));
      checks++;
      if (!(p.dom_sust_pwr[d] == pwr_t'(shown[d].pl)))
        error($sformatf("cycle %0d: domain %0d sustained limit power %0d, expected %0d", t, d, p.dom_sust_pwr[d],
                        shown[d].pl));
      sust_pwr_checked++;
      cap_cycles++;
    end
    cycles_checked++;
    if (env.vif.irq === 1'b1) irq_seen = 1'b1;
  endfunction

  // Compare CAP, FLAGS.SUST_ACTIVE and IRQ_STATUS with the model, at the cycle each read samples
  task automatic check_registers(string what);
    logic [31:0] data, status;
    bit any_active = 1'b0;
    for (int unsigned d = 0; d < MaxDomains; d++) begin
      longint unsigned k;
      rd(dom_addr(d, DomCap), data);
      k = env.axi.last_read.hs_cycle + 1;
      if (cap_hist[d].exists(k))
        check(data[23:0] == cap_hist[d][k], $sformatf(
              "%s: domain %0d CAP reads %0d in cycle %0d, expected %0d", what, d, data[23:0], k, cap_hist[d][k]));
      rd(dom_addr(d, DomFlags), data);
      k = env.axi.last_read.hs_cycle + 1;
      if (active_hist[d].exists(k)) begin
        check(data[1] == active_hist[d][k], $sformatf(
              "%s: domain %0d FLAGS.SUST_ACTIVE %0d in cycle %0d, expected %0d", what, d, data[1], k,
              active_hist[d][k]));
        any_active |= active_hist[d][k];
      end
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

  // Wait for the next close and until every allowance of it is shown
  task automatic next_bucket();
    int unsigned n = closes;
    while (closes == n) @(posedge env.vif.clk);
    while (env.vif.cycle < close_strobe + 5 + 12 + 37 * MaxDomains + Nd + 20) @(posedge env.vif.clk);
  endtask

  task automatic dom_wr(int unsigned d, logic [15:0] offset, longint unsigned value);
    writing = 1'b1;
    wr(dom_addr(d, offset), 32'(value));
    env.wait_cycles(2);
    case (offset)
      DomSustLimit: sust_limit[d] = value;
      DomCapMin: cap_min[d] = value;
      DomCapMax: cap_max[d] = value;
      LimBootVcodeOffset: boot_code[d] = value;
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

  // First cycle after the block reset, from the reset the units see
  task automatic reset_watch();
    virtual kpc_pwr_probe_if pr = kpc_ref_pkg::probe;
    bit low = 1'b0;
    forever begin
      @(posedge env.vif.clk);
      if (pr.rst_n !== 1'b1) low = 1'b1;
      else if (low) begin
        rst_release = env.vif.cycle;
        low = 1'b0;
      end
    end
  endtask

  virtual task run();
    int unsigned rise_bucket = 0;
    bit released = 1'b0;

    if (kpc_ref_pkg::probe != null) begin
      fork
        reset_watch();
      join_none
    end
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

    // Boot codes until DVFS runs: domains 2 and 3 keep the reset value
    progress("BOOT_VCODE 255, 200, 60, 60, 120, 90, 230 and 150");
    dom_wr(0, LimBootVcodeOffset, 255);
    dom_wr(1, LimBootVcodeOffset, 200);
    dom_wr(4, LimBootVcodeOffset, 120);
    dom_wr(5, LimBootVcodeOffset, 90);
    dom_wr(6, LimBootVcodeOffset, 230);
    dom_wr(7, LimBootVcodeOffset, 150);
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
    check(last_q[0] == 0 && exp_cap[0] == ((cap_min[0] < shown[0].pl) ? cap_min[0] : shown[0].pl), $sformatf(
          "domain 0 under overload: allowance %0d, cap %0d, expected 0 and CAP_MIN %0d (limit power %0d)", last_q[0],
          exp_cap[0], cap_min[0], shown[0].pl));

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
    progress($sformatf("%0d domain-cycles of caps and sustained limit power checked exactly, %0d changes of the expected caps",
                       sust_pwr_checked, cap_moves));
    progress($sformatf("%0d domain-cycles at the boot code, %0d with a voltage request open", volt.boot_cycles,
                       volt.open_cycles));
    check(clamp_min > 0 && clamp_max > 0, "a clamp was never exercised");
    check(sust_pwr_checked > 0, "sustained limit power never checked");
  endtask
endclass
