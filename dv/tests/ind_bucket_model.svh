// Sustained-limit bucket model for buckets of any length

`ifndef IND_BUCKET_MODEL_SVH
`define IND_BUCKET_MODEL_SVH

class ind_bucket_model extends kpc_scoreboard;
  localparam int unsigned RingDepth = 64;
  localparam longint unsigned Sat32 = 64'hFFFF_FFFF;
  localparam longint unsigned PassLen = 307;  // close to the last allowance stored
  localparam longint unsigned Lead = 12;
  localparam longint unsigned Slot = 37;
  localparam longint unsigned Store = 36;     // computation start to the cycle the allowance is stored

  kpc_env env;
  virtual kpc_pwr_probe_if p;

  // Register values that the test keeps steady
  longint unsigned sust_limit[MaxDomains];
  longint unsigned cap_min[MaxDomains];
  longint unsigned cap_max[MaxDomains];

  // Cycles a cap may lag the allowance it shows
  int unsigned cap_late = 0;
  bit check_caps = 1'b1;
  bit trace = 1'b0;

  // Latest totals, domain currents and the open bucket
  longint unsigned total[MaxCores];
  longint unsigned cur[MaxDomains];
  longint unsigned bucket[MaxDomains];
  bit close_due = 1'b0;
  longint unsigned close_at = 0;

  // Ring since the last restart, newest last
  typedef longint unsigned word_t[MaxDomains];
  word_t ring[$];
  int unsigned ring_w = 0;

  // One close and the cycles in which each domain may and must show it
  typedef struct {
    longint unsigned c;
    int unsigned w_reg;
    int unsigned n;
    int unsigned w;
    bit restart;
    bit clean;
    longint unsigned r[MaxDomains];
    longint unsigned early[MaxDomains];
    longint unsigned late[MaxDomains];
    bit blocked[MaxDomains];
  } close_t;
  close_t closes[$];

  // Cap engine bounds: end of all known work, and the last pass that started from an idle engine
  longint unsigned busy_ub = 0;
  bit exact_valid = 1'b0;
  longint unsigned exact_c = 0;

  // Active bucket windows by cycle of change
  typedef struct {
    longint unsigned at;
    longint unsigned value;
  } nchange_t;
  nchange_t nhist[$];

  // Check code of the rails: boot code until the first acknowledge, the lower code while a request is open
  typedef longint unsigned codes_t[MaxDomains];
  codes_t u_hist[longint unsigned];
  codes_t u_now;
  bit known[MaxDomains];
  longint unsigned boot_code[MaxDomains];
  bit running = 1'b0;

  // First cycle after the last reset, from which the conversion pipeline counts its reads
  longint unsigned t_zero = 0;
  bit in_reset = 1'b1;

  // Runs of wrong caps
  longint unsigned bad_run[MaxDomains];
  longint unsigned bad_last[MaxDomains];
  longint unsigned bad_seen[MaxDomains];
  longint unsigned bad_cycles = 0;
  longint unsigned mixed_runs = 0;

  // Figures
  longint unsigned cap_exact = 0, cap_loose = 0, flag_exact = 0, flag_loose = 0;
  longint unsigned clean_closes = 0, inpass_closes = 0, other_closes = 0, restarts = 0;
  longint unsigned blocked_cycles = 0, wraps = 0, request_cycles = 0;

  function new(kpc_env env);
    super.new("ind_bucket_model");
    this.env = env;
    trace = $test$plusargs("BUCKET_TRACE");
    foreach (sust_limit[d]) begin
      sust_limit[d] = 16'hFFFF;
      cap_min[d] = 0;
      cap_max[d] = 24'hFFFFFF;
      boot_code[d] = 60;
      known[d] = 1'b0;
      u_now[d] = 60;
    end
    foreach (total[c]) total[c] = 0;
    foreach (cur[d]) begin
      cur[d] = 0;
      bucket[d] = 0;
      bad_run[d] = 0;
    end
  endfunction

  // Allowance and cap of one domain from a close, with N bucket windows
  function void expect_of(int k, int unsigned d, longint unsigned nw, longint unsigned v, output longint unsigned cap,
                          output bit active);
    longint unsigned l = sust_limit[d];
    longint signed h;
    longint unsigned q, pq, pl;
    if (k < 0) begin
      cap = cap_max[d];
      active = 1'b0;
      return;
    end
    h = longint'(closes[k].w) * longint'(l) * longint'(nw) - longint'(closes[k].r[d]);
    if (h < 0) h = 0;
    if (h > longint'(Sat32)) h = longint'(Sat32);
    q = (nw == 0) ? l : longint'(h) / nw;
    if (q > l) q = l;
    pq = (q * v * 5242) >> 16;
    pl = (l * v * 5242) >> 16;
    cap = pq;
    if (cap < cap_min[d]) cap = cap_min[d];
    if (cap > cap_max[d]) cap = cap_max[d];
    if (cap > pl) cap = pl;
    active = q < l;
  endfunction

  // Bucket windows in force at some cycle from the close to cycle t
  function void n_set(int k, longint unsigned t, ref longint unsigned ns[$]);
    longint unsigned from = (k < 0) ? 0 : closes[k].c;
    ns.delete();
    for (int i = nhist.size() - 1; i >= 0; i--) begin
      if (nhist[i].at <= t) ns.push_back(nhist[i].value);
      if (nhist[i].at <= from) break;
    end
  endfunction

  // Closes whose values domain d may show in cycle t, -1 for the value before the first
  function void allowed(int unsigned d, longint unsigned t, int unsigned slack, ref int ks[$]);
    int lo = -1;
    ks.delete();
    for (int k = closes.size() - 1; k >= 0; k--) begin
      if (closes[k].late[d] + slack <= t) begin
        lo = k;
        break;
      end
    end
    for (int k = closes.size() - 1; k >= lo && k >= 0; k--) if (closes[k].early[d] <= t) ks.push_back(k);
    if (lo < 0) ks.push_back(-1);
  endfunction

  // Compare a cap or a sustained-active flag of cycle t with every close it may show
  function bit fits(int unsigned d, longint unsigned t, bit is_cap, longint unsigned seen, output bit exact,
                       output string want);
    int ks[$];
    longint unsigned ns[$];
    bit ok = 1'b0;
    int unsigned options = 0;
    longint unsigned v = read_code(d, t);
    allowed(d, t, is_cap ? cap_late : 0, ks);
    want = "";
    foreach (ks[i]) begin
      n_set(ks[i], t, ns);
      foreach (ns[j]) begin
        longint unsigned cap;
        bit active;
        expect_of(ks[i], d, ns[j], v, cap, active);
        options++;
        if ((is_cap && cap == seen) || (!is_cap && active == seen[0])) ok = 1'b1;
      end
    end
    exact = (options == 1);

    // List the allowed values for the message of a mismatch
    if (!ok)
      foreach (ks[i]) begin
        n_set(ks[i], t, ns);
        foreach (ns[j]) begin
          longint unsigned cap;
          bit active;
          expect_of(ks[i], d, ns[j], v, cap, active);
          want = {want, $sformatf(" %0d(close %0d, N %0d)", is_cap ? cap : longint'(active), ks[i], ns[j])};
        end
      end
    return ok;
  endfunction

  // Sustained-active flag read in cycle t
  function void check_flag(int unsigned d, longint unsigned t, bit seen);
    bit exact;
    string want;
    bit ok = fits(d, t, 1'b0, seen, exact, want);
    check(ok, $sformatf("cycle %0d: domain %0d FLAGS.SUST_ACTIVE %0b, allowed:%s", t, d, seen, want));
    if (exact) flag_exact++;
    else flag_loose++;
  endfunction

  // Check code of the read cycle whose conversion domain d shows in cycle t
  function longint unsigned read_code(int unsigned d, longint unsigned t);
    longint unsigned rd = t - 2;
    while ((rd - t_zero) % MaxDomains != d) rd--;
    if (!u_hist.exists(rd)) return u_now[d];
    return u_hist[rd][d];
  endfunction

  // First cycle in which an allowance stored at the end of cycle x shows on the outputs of domain d
  function longint unsigned shown(int unsigned d, longint unsigned x);
    longint unsigned t = x + 1;
    while ((t - t_zero) % MaxDomains != d) t++;
    return t + 2;
  endfunction

  // Close of the bucket whose strobe was five cycles ago
  function void close_bucket(longint unsigned c);
    close_t k;
    int unsigned keep;
    k.c = c;
    k.w_reg = p.glob.sust_window;
    if (k.w_reg == 0) k.w_reg = 1;
    if (k.w_reg > 64) k.w_reg = 64;
    k.restart = (ring_w == 0) || (k.w_reg != ring_w);
    if (k.restart) begin
      ring.delete();
      restarts++;
    end
    ring_w = k.w_reg;
    begin
      word_t wd;
      foreach (wd[d]) wd[d] = bucket[d];
      ring.push_back(wd);
    end
    if (ring.size() > RingDepth) begin
      void'(ring.pop_front());
      wraps++;
    end
    k.n = ring.size();
    keep = (k.n < k.w_reg - 1) ? k.n : k.w_reg - 1;
    foreach (k.r[d]) begin
      k.r[d] = 0;
      for (int unsigned i = 0; i < keep; i++) k.r[d] += ring[ring.size()-1-i][d];
      bucket[d] = 0;
    end
    k.w = (k.w_reg < k.n + 1) ? k.w_reg : k.n + 1;

    // Schedule of the allowances: a normal pass from an idle engine is exact
    if (closes.size() == 0 || c > busy_ub + 1) begin
      k.clean = 1'b1;
      foreach (k.early[d]) begin
        k.early[d] = shown(d, c + Lead + Slot * d + Store);
        k.late[d] = k.early[d];
        k.blocked[d] = 1'b0;
      end
      exact_valid = 1'b1;
      exact_c = c;
      busy_ub = c + PassLen;
      clean_closes++;
    end else if (exact_valid && c <= exact_c + PassLen) begin
      // Domains whose computation started before the close keep their allowance until the pass ends
      k.clean = 1'b0;
      foreach (k.early[d]) begin
        longint unsigned a = exact_c + Lead + Slot * d;
        k.blocked[d] = a + 1 < c;
        k.early[d] = k.blocked[d] ? exact_c + PassLen + 4 : shown(d, a + Store);
        k.late[d] = exact_c + PassLen + Lead + Slot * d + Store + MaxDomains + 1;
      end
      busy_ub = exact_c + 2 * PassLen + Lead;
      inpass_closes++;
    end else begin
      // Close during a pass of unknown timing: shown after the current and the next pass at the latest
      k.clean = 1'b0;
      foreach (k.early[d]) begin
        k.blocked[d] = 1'b0;
        k.early[d] = c + Slot + 3;
        k.late[d] = c + PassLen + Lead + Slot * d + Store + MaxDomains + 1;
      end
      exact_valid = 1'b0;
      if (busy_ub < c + 2 * PassLen + Lead) busy_ub = c + 2 * PassLen + Lead;
      other_closes++;
    end
    closes.push_back(k);
    if (trace) begin
      string line = "";
      foreach (k.r[d]) begin
        longint unsigned cap;
        bit active;
        expect_of(closes.size() - 1, d, p.glob.bucket_windows, u_now[d], cap, active);
        line = {line, $sformatf(" %0d:%0d/%0d%s", d, k.r[d], cap, active ? "a" : "")};
      end
      info($sformatf("close %0d in cycle %0d, %s, W %0d, n %0d, w %0d%s, N %0d, R/cap:%s", closes.size() - 1, c,
                     k.clean ? "clean" : (inpass_closes > 0 && k.blocked[0] ? "in exact pass" : "other"), k.w_reg,
                     k.n, k.w, k.restart ? " restart" : "", p.glob.bucket_windows, line));
    end
  endfunction

  task automatic run();
    virtual kpc_tb_if vif = env.vif;
    while (kpc_ref_pkg::probe == null) @(posedge env.vif.clk);
    p = kpc_ref_pkg::probe;
    running = 1'b1;
    forever begin
      longint unsigned t;
      @(posedge env.vif.clk);
      t = vif.cycle;
      if (p.rst_n !== 1'b1) begin
        in_reset = 1'b1;
        continue;
      end
      if (in_reset) begin
        t_zero = t;
        foreach (known[d]) known[d] = 1'b0;
      end
      in_reset = 1'b0;

      // Check code of this cycle
      foreach (u_now[d]) begin
        longint unsigned b = known[d] ? p.dom_state[d].vcode : boot_code[d];
        u_now[d] = (vif.vr_req[d].req && vif.vr_req[d].code < b) ? vif.vr_req[d].code : b;
        if (vif.vr_req[d].req) request_cycles++;
      end
      u_hist[t] = u_now;
      if (u_hist.exists(t - 32)) u_hist.delete(t - 32);

      // Bucket windows in force
      if (nhist.size() == 0 || nhist[$].value != p.glob.bucket_windows) begin
        nchange_t nc;
        nc.at = t;
        nc.value = p.glob.bucket_windows;
        nhist.push_back(nc);
      end

      // Domain current of this cycle's record at its own code
      if (p.est.valid && p.est.core < MaxCores) begin
        int unsigned d = p.est.core / 4;
        longint unsigned pw = 0, v = u_now[d];
        total[p.est.core] = p.est.total;
        for (int unsigned c = 4 * d; c < 4 * d + 4; c++) pw += total[c];
        cur[d] = (v == 0) ? 0 : (25 * pw) / (2 * v);
        if (cur[d] > 65535) cur[d] = 65535;
      end

      // Window currents into the open bucket, the strobe cycle's record included
      if (p.tick.window) begin
        foreach (bucket[d]) begin
          bucket[d] += cur[d];
          if (bucket[d] > Sat32) bucket[d] = Sat32;
        end
        if (p.tick.bucket) begin
          if (close_due) error($sformatf("cycle %0d: bucket strobe before the last close", t));
          close_due = 1'b1;
          close_at = t + 5;
        end
      end
      if (close_due && t == close_at) begin
        close_due = 1'b0;
        close_bucket(t);
      end

      // Caps on the allocator input
      if (check_caps)
        for (int unsigned d = 0; d < MaxDomains; d++) begin
          bit exact;
          string want;
          longint unsigned seen = p.dom_cap[d];
          bit ok = fits(d, t, 1'b1, seen, exact, want);
          checks++;
          if (!ok) cap_mismatch(d, t, seen, want);
          if (exact) cap_exact++;
          else cap_loose++;
          if (closes.size() > 0 && closes[$].blocked[d] && t < closes[$].early[d]) blocked_cycles++;
        end

      // An acknowledge taken in this cycle makes the rail known from the next
      foreach (known[d]) if (vif.vr_req[d].req && vif.vr_rsp[d].ack) known[d] = 1'b1;
    end
  endtask

  // Report a run of cycles with one wrong cap once, at its first cycle and at its end
  function void cap_mismatch(int unsigned d, longint unsigned t, longint unsigned seen, string want);
    bad_cycles++;
    if (bad_run[d] > 0 && bad_last[d] + 1 == t && bad_seen[d] == seen) begin
      bad_run[d]++;
      bad_last[d] = t;
      return;
    end
    end_run(d);
    bad_run[d] = 1;
    bad_last[d] = t;
    bad_seen[d] = seen;
    error($sformatf("cycle %0d: domain %0d cap %0d, allowed:%s%s", t, d, seen, want, mixed(d, t, seen)));
  endfunction

  // Name a pair of closes whose running sum and averaging length together give the value seen
  function string mixed(int unsigned d, longint unsigned t, longint unsigned seen);
    int ks[$];
    allowed(d, t, cap_late, ks);
    foreach (ks[i]) begin
      for (int j = ks[i] - 4; j <= ks[i] + 4; j++) begin
        close_t keep;
        longint unsigned cap;
        bit active;
        if (ks[i] < 0 || j < 0 || j >= closes.size() || j == ks[i]) continue;
        keep = closes[ks[i]];
        closes[ks[i]].w = closes[j].w;
        expect_of(ks[i], d, nhist[$].value, read_code(d, t), cap, active);
        closes[ks[i]] = keep;
        if (cap == seen) begin
          mixed_runs++;
          return $sformatf(" (the running sum of close %0d with the averaging length %0d of close %0d gives it)",
                           ks[i], closes[j].w, j);
        end
      end
    end
    return "";
  endfunction

  function void end_run(int unsigned d);
    if (bad_run[d] > 1) info($sformatf("domain %0d cap %0d wrong through cycle %0d, %0d cycles", d, bad_seen[d],
                                       bad_last[d], bad_run[d]));
    bad_run[d] = 0;
  endfunction

  virtual function void report();
    foreach (bad_run[d]) end_run(d);
    $display("%s: %0d domain-cycles with a wrong cap, %0d runs of them explained by a running sum paired with the averaging length of another close",
             name, bad_cycles, mixed_runs);
    $display("%s: %0d checks, %0d errors, %0d closes (%0d clean, %0d in an exact pass, %0d other), %0d ring restarts, %0d words past the ring depth",
             name, checks, errors, closes.size(), clean_closes, inpass_closes, other_closes, restarts, wraps);
    $display("%s: caps %0d domain-cycles exact, %0d with several allowed values, %0d domain-cycles held in a pass after a close; flags %0d reads exact, %0d with several; %0d domain-cycles with a voltage request open",
             name, cap_exact, cap_loose, blocked_cycles, flag_exact, flag_loose, request_cycles);
  endfunction
endclass

`endif
