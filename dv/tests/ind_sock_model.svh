// Rail, socket and window model with the check code

`ifndef IND_SOCK_MODEL_SVH
`define IND_SOCK_MODEL_SVH

class ind_sock_model extends kpc_ref_model;
  kpc_reg_ref regs;
  ind_capture cap;
  bit check_flags = 1'b1;

  // Latest totals, domain currents, flags and known rails
  longint unsigned total[MaxCores];
  longint unsigned cur[MaxDomains];
  bit rail[MaxDomains];
  bit sock = 1'b0;
  bit known[MaxDomains];

  // Check code of recent cycles
  typedef longint unsigned codes_t[MaxDomains];
  codes_t u_hist[longint unsigned];

  // Flag changes waiting for their cycle, dom -1 for the socket flag
  typedef struct {
    longint unsigned at;
    int dom;
    bit value;
  } flag_upd_t;
  flag_upd_t flag_q[$];

  // Socket evaluations waiting for their limit in cycle 3
  typedef struct {
    longint unsigned at;
    longint unsigned sum;
    longint unsigned base;
    longint unsigned count;
    longint unsigned win;
    bit zero_code;
    longint unsigned cur[MaxDomains];
    longint unsigned dom_base[MaxDomains];
    longint unsigned dom_count[MaxDomains];
  } sock_eval_t;
  sock_eval_t sock_q[$];

  // Window closes waiting for cycle s+4, with the socket current of their window
  typedef struct {
    longint unsigned at;
    longint unsigned sum;
  } close_t;
  close_t close_q[$];

  // Sustained limit power, one domain read per cycle from reset
  typedef struct {
    longint unsigned at;
    int unsigned dom;
    longint unsigned value;
  } lim_pwr_t;
  lim_pwr_t lim_pwr_q[$];
  longint unsigned lim_pwr[MaxDomains];
  longint unsigned since_reset = 0;

  // Window state: socket current of the last window, records and strobes so far
  longint unsigned win_base = 0;
  longint unsigned records = 0;
  longint unsigned strobes = 0;
  longint unsigned last_strobe = 0;

  // Domain currents of the last window and their records since its strobe
  longint unsigned dom_base[MaxDomains];
  longint unsigned dom_records[MaxDomains];

  // Window strobes by number, and socket flag cycles counted up to s+3 and s+4 of each
  longint unsigned strobe_at[longint unsigned];
  bit flag_wanted[longint unsigned];
  longint unsigned flag_count_at[longint unsigned];
  longint unsigned flag_count = 0;

  // One window, numbered by the strobes before it
  typedef struct {
    longint unsigned strobe;
    longint unsigned sum;
    longint unsigned limit;
    longint unsigned peak_sum;
    int unsigned records;
    int unsigned rises;
    int unsigned proj_rises;
    bit throttled;
    bit closed;
  } win_t;
  win_t wins[longint unsigned];

  // Socket flag rises by the evaluation that caused them
  typedef struct {
    longint unsigned win;
    bit sum_over;
  } rise_t;
  rise_t rise_at[longint unsigned];

  logic [MaxDomains-1:0] last_thr = '0;
  bit seen_reset = 1'b0;

  // Figures
  longint unsigned evaluations = 0, zero_evals = 0, rail_sets = 0, rail_clears = 0, rail_over = 0;
  longint unsigned sock_sets = 0, sock_clears = 0, sock_rises = 0, all_rises = 0, partial_rises = 0, lone_rises = 0;
  longint unsigned zero_sock_sets = 0, zero_sock_clears = 0, lowered_evals = 0, boot_evals = 0;
  longint unsigned closes = 0, close_holds = 0, close_set_wins = 0, zero_rail_clears = 0;

  function new(kpc_reg_ref regs, ind_capture cap);
    super.new("ind_sock_model");
    this.regs = regs;
    this.cap = cap;
    reset_state();
  endfunction

  function void reset_state();
    foreach (total[c]) total[c] = 0;
    foreach (cur[d]) begin
      cur[d] = 0;
      rail[d] = 1'b0;
      known[d] = 1'b0;
      lim_pwr[d] = 0;
    end
    sock = 1'b0;
    flag_q.delete();
    sock_q.delete();
    close_q.delete();
    lim_pwr_q.delete();
    since_reset = 0;
    win_base = 0;
    records = 0;
    strobes = 0;
    last_strobe = 0;
    foreach (dom_base[d]) begin
      dom_base[d] = 0;
      dom_records[d] = 0;
    end
    strobe_at.delete();
    flag_wanted.delete();
    flag_count_at.delete();
    flag_count = 0;
    wins.delete();
    rise_at.delete();
    u_hist.delete();
    last_thr = '0;
  endfunction

  function void touch(longint unsigned k);
    if (!wins.exists(k)) begin
      win_t w;
      w.strobe = 0;
      w.sum = 0;
      w.limit = 0;
      w.peak_sum = 0;
      w.records = 0;
      w.rises = 0;
      w.proj_rises = 0;
      w.throttled = 1'b0;
      w.closed = 1'b0;
      wins[k] = w;
    end
  endfunction

  // Throttled window A of the window after strobe k-1: the socket flag high from s'+4 to s+4
  function bit throttled(longint unsigned k);
    longint unsigned lo = 0;
    if (k == 0) return 1'b0;
    if (k >= 2) lo = flag_count_at[strobe_at[k-2]+3];
    return flag_count_at[strobe_at[k-1]+4] > lo;
  endfunction

  // Rail flag of a domain after the changes already decided
  function bit rail_pending(int unsigned d);
    bit v = rail[d];
    foreach (flag_q[i]) if (flag_q[i].dom == int'(d)) v = flag_q[i].value;
    return v;
  endfunction

  // Some domain at check code 0 in cycle t
  function bit zero_domains(longint unsigned t);
    foreach (rail[d]) if (u_at(d, t) == 0) return 1'b1;
    return 1'b0;
  endfunction

  // Check code of domain d in cycle t, 256 if that cycle is not known
  function longint unsigned u_at(int unsigned d, longint unsigned t);
    if (!u_hist.exists(t)) return 256;
    return u_hist[t][d];
  endfunction

  virtual function void cycle(const ref kpc_snap_t s);
    ind_probe_t r;
    codes_t u;
    if (cap == null) return;
    r = cap.take(s.cycle);
    if (!r.valid) return;
    if (!r.rst_n) begin
      seen_reset = 1'b1;
      reset_state();
      return;
    end
    if (!seen_reset) return;

    // Check code: the boot code until the first acknowledge, the lower code while a request is open
    foreach (u[d]) begin
      longint unsigned b = known[d] ? r.dom_state[d].vcode : (regs.get(dom_addr(d, DomBootVcode)) & 8'hFF);
      u[d] = (s.vr_req[d].req && s.vr_req[d].code < b) ? s.vr_req[d].code : b;
    end
    u_hist[s.cycle] = u;
    if (u_hist.exists(s.cycle - 64)) u_hist.delete(s.cycle - 64);

    // Limit power visible two cycles after its read
    while (lim_pwr_q.size() > 0 && lim_pwr_q[0].at <= s.cycle) begin
      lim_pwr_t x = lim_pwr_q.pop_front();
      lim_pwr[x.dom] = x.value;
    end
    if (check_flags)
      foreach (lim_pwr[d]) begin
        checks++;
        if (r.sust_pwr[d] != pwr_t'(lim_pwr[d]))
          error($sformatf("cycle %0d: domain %0d sustained limit power %0d, model %0d", s.cycle, d, r.sust_pwr[d],
                          lim_pwr[d]));
      end
    begin
      lim_pwr_t x;
      x.dom = since_reset % MaxDomains;
      x.at = s.cycle + 2;
      x.value = ((regs.get(dom_addr(x.dom, DomSustLimit)) & 16'hFFFF) * u[x.dom] * 5242) >> 16;
      lim_pwr_q.push_back(x);
      since_reset++;
    end

    // Flags loaded at the edges before this cycle, socket and rail entries interleaved out of order
    begin
      flag_upd_t later[$];
      foreach (flag_q[i]) begin
        if (flag_q[i].at <= s.cycle) begin
          if (flag_q[i].dom < 0) sock = flag_q[i].value;
          else rail[flag_q[i].dom] = flag_q[i].value;
        end else later.push_back(flag_q[i]);
      end
      flag_q = later;
    end

    // Count socket flag cycles for the throttled window of later windows
    if (sock) flag_count++;
    if (flag_wanted.exists(s.cycle)) begin
      flag_count_at[s.cycle] = flag_count;
      flag_wanted.delete(s.cycle);
    end

    // Socket evaluations reach cycle 3 and take the platform limit and hysteresis registered in cycle 2
    begin
      ind_probe_t rp = cap.take(s.cycle - 1);
      longint unsigned lim = rp.plat_cur_limit;
      longint unsigned hy = rp.glob.peak_hyst;
      longint unsigned rel = (lim > hy) ? lim - hy : 0;
      bit set_now = 1'b0;
      if ((sock_q.size() > 0 && sock_q[0].at == s.cycle) || (close_q.size() > 0 && close_q[0].at == s.cycle)) begin
        checks++;
        if (!rp.valid || !rp.rst_n) error($sformatf("cycle %0d: no probe record of the cycle before", s.cycle));
      end
      while (sock_q.size() > 0 && sock_q[0].at == s.cycle) begin
        sock_eval_t e = sock_q.pop_front();
        bit thr = throttled(e.win);
        longint unsigned floor_n = thr ? 1 : 2;
        longint dom_proj = 0;
        longint proj;
        bit proj_over, dom_over;

        // Domain projections from their own records, scaled by 12 to stay whole
        foreach (e.cur[d]) begin
          longint unsigned k = (e.dom_count[d] > floor_n) ? e.dom_count[d] : floor_n;
          longint p12 = 12 * longint'(e.dom_base[d]) + longint'(48 / k) * (longint'(e.cur[d]) - longint'(e.dom_base[d]));
          if (p12 > 0) dom_proj += p12;
        end
        dom_over = dom_proj > 12 * longint'(lim);

        // Socket projection counts only after a throttled window
        proj = 32 * (longint'(e.sum) - longint'(e.base));
        proj_over = thr && proj > longint'(e.count) * (longint'(lim) - longint'(e.base));
        if (e.sum > lim || dom_over || proj_over) begin
          flag_upd_t x;
          x.at = s.cycle + 1;
          x.dom = -1;
          x.value = 1'b1;
          flag_q.push_back(x);
          set_now = 1'b1;
          sock_sets++;
          if (!sock) begin
            rise_t rr;
            rr.win = e.win;
            rr.sum_over = e.sum > lim;
            rise_at[s.cycle+1] = rr;
            if (e.zero_code) zero_sock_sets++;
          end
        end
      end

      // Release only at a window close, with the window's socket current at or below the release limit
      while (close_q.size() > 0 && close_q[0].at == s.cycle) begin
        close_t c = close_q.pop_front();
        closes++;
        if (c.sum > rel) close_holds++;
        else if (set_now) close_set_wins++;
        else begin
          flag_upd_t x;
          x.at = s.cycle + 1;
          x.dom = -1;
          x.value = 1'b0;
          flag_q.push_back(x);
          if (sock) sock_clears++;
          if (sock && zero_domains(s.cycle)) zero_sock_clears++;
        end
      end
    end

    // Peak throttle against the model
    if (check_flags)
      foreach (rail[d]) begin
        checks++;
        if (r.peak_thr[d] !== (rail[d] | sock))
          error($sformatf("cycle %0d: domain %0d peak throttle %0b, model %0b (rail %0b, socket %0b)", s.cycle, d,
                          r.peak_thr[d], rail[d] | sock, rail[d], sock));
      end

    // Rises of the throttle level: every domain at once is the socket flag
    if (r.peak_thr != '0 && (r.peak_thr & ~last_thr) != '0) begin
      if (r.peak_thr == '1 && last_thr != '1) begin
        all_rises++;
        if (rise_at.exists(s.cycle)) begin
          touch(rise_at[s.cycle].win);
          wins[rise_at[s.cycle].win].rises++;
          if (!rise_at[s.cycle].sum_over) wins[rise_at[s.cycle].win].proj_rises++;
        end else lone_rises++;
      end else partial_rises++;
    end
    if (rise_at.exists(s.cycle)) rise_at.delete(s.cycle);
    if (r.peak_thr == '1 && s.cycle >= 4) begin
      // The level of this cycle comes from evaluations up to cycle t - 4
      longint unsigned k = strobes;
      if (strobes > 0 && last_strobe >= s.cycle - 4) k = strobes - 1;
      touch(k);
      wins[k].throttled = 1'b1;
    end
    last_thr = r.peak_thr;

    // Rail evaluation and socket sum of this cycle's record
    if (r.est.valid && r.est.core < MaxCores) begin
      int unsigned c = r.est.core;
      int unsigned d = c / 4;
      longint unsigned p = 0, v = u[d], sum = 0, lim, hy, rel;
      sock_eval_t e;
      total[c] = r.est.total;
      for (int unsigned k = 4 * d; k < 4 * d + 4; k++) p += total[k];
      lim = regs.get(dom_addr(d, DomPeakLimit)) & 16'hFFFF;
      if (r.plat_cur_limit < lim) lim = r.plat_cur_limit;
      hy = r.glob.peak_hyst;
      rel = (lim > hy) ? lim - hy : 0;
      evaluations++;
      if (!known[d]) boot_evals++;
      if (v < r.dom_state[d].vcode && known[d]) lowered_evals++;
      if (v == 0) begin
        // Code 0 clears the rail flag
        flag_upd_t x;
        x.at = s.cycle + 4;
        x.dom = d;
        x.value = 1'b0;
        if (rail_pending(d)) zero_rail_clears++;
        flag_q.push_back(x);
        zero_evals++;
        cur[d] = 0;
      end else begin
        flag_upd_t x;
        x.at = s.cycle + 4;
        x.dom = d;
        if (25 * p > 2 * lim * v) begin
          x.value = 1'b1;
          flag_q.push_back(x);
          rail_sets++;
          rail_over++;
        end else if (25 * p <= 2 * rel * v) begin
          x.value = 1'b0;
          flag_q.push_back(x);
          rail_clears++;
        end
        cur[d] = (25 * p) / (2 * v);
        if (cur[d] > 65535) cur[d] = 65535;
      end
      foreach (cur[k]) sum += cur[k];
      records++;
      dom_records[d]++;
      foreach (cur[k]) begin
        e.cur[k] = cur[k];
        e.dom_base[k] = dom_base[k];
        e.dom_count[k] = (dom_records[k] > 4) ? 4 : dom_records[k];
      end
      e.at = s.cycle + 3;
      e.sum = sum;
      e.base = win_base;
      e.count = (records > 32) ? 32 : ((records < 8) ? 8 : records);
      e.win = strobes;
      e.zero_code = (v == 0);
      sock_q.push_back(e);
      touch(strobes);
      if (sum > wins[strobes].peak_sum) wins[strobes].peak_sum = sum;
    end

    // A strobe ends the window, its own cycle's record included
    if (r.tick.window) begin
      longint unsigned sw = 0;
      foreach (cur[d]) sw += cur[d];
      touch(strobes);
      wins[strobes].strobe = s.cycle;
      wins[strobes].sum = sw;
      wins[strobes].limit = r.plat_cur_limit;
      wins[strobes].records = records;
      wins[strobes].closed = 1'b1;
      win_base = sw;
      foreach (cur[d]) begin
        dom_base[d] = cur[d];
        dom_records[d] = 0;
      end
      strobe_at[strobes] = s.cycle;
      begin
        close_t c;
        c.at = s.cycle + 4;
        c.sum = sw;
        close_q.push_back(c);
      end
      flag_wanted[s.cycle+3] = 1'b1;
      flag_wanted[s.cycle+4] = 1'b1;
      last_strobe = s.cycle;
      records = 0;
      strobes++;
    end

    // An acknowledge taken in this cycle makes the rail known from the next
    foreach (known[d]) if (s.vr_req[d].req && s.vr_rsp[d].ack) known[d] = 1'b1;
  endfunction

  virtual function void report();
    $display("%s: %0d checks, %0d errors, %0d evaluations (%0d at code 0, %0d at the boot code, %0d at a lowered code)",
             name, checks, errors, evaluations, zero_evals, boot_evals, lowered_evals);
    $display("%s: rail set %0d, clear %0d, %0d set rail flags cleared at code 0; socket set %0d, %0d releases at %0d window closes (%0d held over the release limit, %0d set won), %0d all-domain rises (%0d partial)",
             name, rail_sets, rail_clears, zero_rail_clears, sock_sets, sock_clears, closes, close_holds,
             close_set_wins, all_rises, partial_rises);
    $display("%s: code-0 evaluations set the socket flag %0d times, %0d releases with a domain at code 0", name,
             zero_sock_sets, zero_sock_clears);
  endfunction
endclass

`endif
