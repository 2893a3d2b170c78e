// Current-limit cycle model

`ifndef IND_LIM_MODEL_SVH
`define IND_LIM_MODEL_SVH
`include "lim_common.svh"

class ind_lim_model extends kpc_ref_model;
  kpc_reg_ref regs;
  ind_capture cap;
  lim_volt_model volt;
  int unsigned u[MaxDomains];

  // Latest totals, domain currents and flags
  longint unsigned total[MaxCores];
  longint unsigned cur[MaxDomains];
  bit rail[MaxDomains];
  bit sock = 1'b0;

  // Flag changes waiting for their cycle
  typedef struct {
    longint unsigned at;
    int dom;  // -1 for the socket flag
    bit value;
  } flag_upd_t;
  flag_upd_t rail_q[$];
  flag_upd_t sock_flag_q[$];

  // Socket evaluations waiting for their limit in cycle 3
  typedef struct {
    longint unsigned at;
    longint unsigned sum;
    longint unsigned base;
    longint unsigned count;
    longint unsigned win;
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

  // Window currents by window strobe
  typedef struct {
    longint unsigned strobe;
    longint unsigned cur[MaxDomains];
  } win_cur_t;
  win_cur_t win_hist[$];

  // Sustained limit as power, one domain converted per cycle from reset
  typedef struct {
    longint unsigned at;
    int unsigned dom;
    longint unsigned value;
  } lim_pwr_t;
  lim_pwr_t lim_pwr_q[$];
  longint unsigned lim_pwr[MaxDomains];
  longint unsigned since_reset = 0;

  // Socket current of the last window and records since its strobe
  longint unsigned win_base = 0;
  longint unsigned win_records = 0;

  // Domain currents of the last window and their records since its strobe
  longint unsigned dom_base[MaxDomains];
  longint unsigned dom_records[MaxDomains];

  // Window strobes by number, and socket flag cycles counted up to s+3 and s+4 of each
  longint unsigned strobes = 0;
  longint unsigned strobe_at[longint unsigned];
  bit flag_wanted[longint unsigned];
  longint unsigned flag_count_at[longint unsigned];
  longint unsigned flag_count = 0;

  bit seen_reset = 1'b0;
  bit in_reset = 1'b1;

  // Figures
  longint unsigned evals = 0, rail_sets = 0, rail_clears = 0, rail_holds = 0, vzero_evals = 0;
  longint unsigned sock_sets = 0, sock_clears = 0, sock_holds = 0, cycles = 0;
  longint unsigned rail_rises = 0, sock_rises = 0, max_sum = 0;
  longint unsigned lim_pwr_changes = 0, proj_sets = 0;
  longint unsigned boot_evals = 0, lowered_evals = 0;
  longint unsigned throttled_evals = 0, dom_proj_sets = 0, sock_proj_sets = 0;
  longint unsigned closes = 0, close_holds = 0, close_set_wins = 0, vzero_clears = 0;
  bit last_rail[MaxDomains];
  bit last_sock = 1'b0;

  function new(kpc_reg_ref regs);
    super.new("ind_lim_model");
    this.regs = regs;
    volt = new();
    reset_state();
  endfunction

  function void reset_state();
    foreach (total[c]) total[c] = 0;
    foreach (cur[d]) begin
      cur[d] = 0;
      rail[d] = 1'b0;
      last_rail[d] = 1'b0;
    end
    sock = 1'b0;
    last_sock = 1'b0;
    rail_q.delete();
    sock_flag_q.delete();
    sock_q.delete();
    close_q.delete();
    win_hist.delete();
    lim_pwr_q.delete();
    foreach (lim_pwr[d]) lim_pwr[d] = 0;
    since_reset = 0;
    win_base = 0;
    win_records = 0;
    foreach (dom_base[d]) begin
      dom_base[d] = 0;
      dom_records[d] = 0;
    end
    strobes = 0;
    strobe_at.delete();
    flag_wanted.delete();
    flag_count_at.delete();
    flag_count = 0;
    volt.reset();
  endfunction

  // BOOT_VCODE of a domain as the units see it
  function int unsigned boot_code(int unsigned d);
    logic [15:0] a = dom_addr(d, LimBootVcodeOffset);
    if (!regs.cur.exists(a)) return LimBootVcodeReset;
    return regs.get(a) & 8'hFF;
  endfunction

  // Window current of a domain that a register read sampled in cycle k shows
  function longint unsigned cur_seen(int unsigned d, longint unsigned k, output bit known);
    known = 1'b0;
    for (int i = win_hist.size() - 1; i >= 0; i--) begin
      if (win_hist[i].strobe + 5 <= k) begin
        known = 1'b1;
        return win_hist[i].cur[d];
      end
    end
    return 0;
  endfunction

  function longint unsigned dom_power(int unsigned d);
    longint unsigned s = 0;
    for (int unsigned c = 4 * d; c < 4 * d + 4; c++) s += total[c];
    return s;
  endfunction

  // Throttled window A of the window after strobe k-1: the socket flag high from s'+4 to s+4
  function bit throttled(longint unsigned k);
    longint unsigned lo = 0;
    if (k == 0) return 1'b0;
    if (k >= 2) lo = flag_count_at[strobe_at[k-2]+3];
    return flag_count_at[strobe_at[k-1]+4] > lo;
  endfunction

  function void push_flag(longint unsigned at, int dom, bit value);
    flag_upd_t f;
    f.at = at;
    f.dom = dom;
    f.value = value;
    if (dom < 0) sock_flag_q.push_back(f);
    else rail_q.push_back(f);
  endfunction

  virtual function void cycle(const ref kpc_snap_t s);
    ind_probe_t r;
    if (cap == null) return;
    r = cap.take(s.cycle);
    if (!r.valid) return;

    // Reset clears every flag and current
    if (!r.rst_n) begin
      // The flops take the reset in its first cycle, so check from the second
      if (seen_reset && in_reset) begin
        checks++;
        if (r.peak_thr != '0)
          error($sformatf("cycle %0d in reset: peak throttle 0x%02h", s.cycle, r.peak_thr));
      end
      seen_reset = 1'b1;
      in_reset = 1'b1;
      reset_state();
      return;
    end
    if (!seen_reset) return;
    in_reset = 1'b0;
    cycles++;

    // Check code of every domain in this cycle, then the acknowledges it takes
    foreach (u[d]) begin
      volt.boot[d] = boot_code(d);
      u[d] = volt.code(d, s.vr_req[d], r.dom_state[d].vcode);
      volt.take(d, s.vr_req[d], s.vr_rsp[d]);
    end

    // Limit power visible from two cycles after its conversion
    while (lim_pwr_q.size() > 0 && lim_pwr_q[0].at <= s.cycle) begin
      lim_pwr_t l = lim_pwr_q.pop_front();
      if (lim_pwr[l.dom] != l.value) lim_pwr_changes++;
      lim_pwr[l.dom] = l.value;
    end
    foreach (lim_pwr[d]) begin
      checks++;
      if (r.sust_pwr[d] != pwr_t'(lim_pwr[d]))
        error($sformatf("cycle %0d: domain %0d sustained limit power %0d, model %0d", s.cycle, d, r.sust_pwr[d],
                        lim_pwr[d]));
    end
    begin
      lim_pwr_t l;
      l.dom = since_reset % MaxDomains;
      l.at = s.cycle + 2;
      l.value = ((regs.get(dom_addr(l.dom, DomSustLimit)) & 16'hFFFF) * longint'(u[l.dom]) * 5242) >> 16;
      lim_pwr_q.push_back(l);
      since_reset++;
    end

    // Flags loaded at the edges before this cycle
    while (rail_q.size() > 0 && rail_q[0].at <= s.cycle) begin
      flag_upd_t f = rail_q.pop_front();
      rail[f.dom] = f.value;
    end
    while (sock_flag_q.size() > 0 && sock_flag_q[0].at <= s.cycle) begin
      flag_upd_t f = sock_flag_q.pop_front();
      sock = f.value;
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
        longint proj_d;
        bit proj_over, dom_over;

        // Domain projections from their own records, scaled by 12 to stay whole
        foreach (e.cur[d]) begin
          longint unsigned k = (e.dom_count[d] > floor_n) ? e.dom_count[d] : floor_n;
          longint p12 = 12 * longint'(e.dom_base[d]) + longint'(48 / k) * (longint'(e.cur[d]) - longint'(e.dom_base[d]));
          if (p12 > 0) dom_proj += p12;
        end
        dom_over = dom_proj > 12 * longint'(lim);

        // Socket projection counts only after a throttled window
        if (thr) throttled_evals++;
        proj_d = 32 * (longint'(e.sum) - longint'(e.base));
        proj_over = thr && proj_d > longint'(e.count) * (longint'(lim) - longint'(e.base));
        if (e.sum > lim || dom_over || proj_over) begin
          push_flag(s.cycle + 1, -1, 1'b1);
          set_now = 1'b1;
          sock_sets++;
          if (e.sum <= lim) proj_sets++;
          if (e.sum <= lim && dom_over) dom_proj_sets++;
          if (e.sum <= lim && !dom_over) sock_proj_sets++;
        end else sock_holds++;
      end

      // Release only at a window close, with the window's socket current at or below the release limit
      while (close_q.size() > 0 && close_q[0].at == s.cycle) begin
        close_t c = close_q.pop_front();
        closes++;
        if (c.sum > rel) close_holds++;
        else if (set_now) close_set_wins++;
        else begin
          push_flag(s.cycle + 1, -1, 1'b0);
          if (sock) sock_clears++;
        end
      end
    end

    // Peak throttle at the sequencer and PI inputs
    foreach (rail[d]) begin
      bit want = rail[d] | sock;
      checks++;
      if (r.peak_thr[d] !== want)
        error($sformatf("cycle %0d: domain %0d peak throttle %0b, model %0b (rail %0b, socket %0b)", s.cycle, d,
                        r.peak_thr[d], want, rail[d], sock));
      checks++;
      if (r.pi_peak_thr[d] !== r.peak_thr[d])
        error($sformatf("cycle %0d: domain %0d peak throttle %0b at the PI loops, %0b at the sequencer", s.cycle, d,
                        r.pi_peak_thr[d], r.peak_thr[d]));
      if (rail[d] && !last_rail[d]) rail_rises++;
      last_rail[d] = rail[d];
    end
    if (sock && !last_sock) sock_rises++;
    last_sock = sock;

    // Rail evaluation of this cycle's record
    if (r.est.valid && r.est.core < MaxCores) begin
      int unsigned c = r.est.core;
      int unsigned d = c / 4;
      longint unsigned p, lim, hy, rel, v, sum;
      total[c] = r.est.total;
      p = dom_power(d);
      lim = regs.get(dom_addr(d, DomPeakLimit)) & 16'hFFFF;
      if (r.plat_cur_limit < lim) lim = r.plat_cur_limit;
      hy = r.glob.peak_hyst;
      rel = (lim > hy) ? lim - hy : 0;
      v = u[d];
      evals++;
      if (!volt.known[d]) boot_evals++;
      if (v < r.dom_state[d].vcode && volt.known[d]) lowered_evals++;
      if (v == 0) begin
        // Code 0 clears the rail flag
        bit was = rail[d];
        foreach (rail_q[i]) if (rail_q[i].dom == int'(d)) was = rail_q[i].value;
        push_flag(s.cycle + 4, d, 1'b0);
        vzero_evals++;
        if (was) vzero_clears++;
        cur[d] = 0;
      end else begin
        if (25 * p > 2 * lim * v) begin
          push_flag(s.cycle + 4, d, 1'b1);
          rail_sets++;
        end else if (25 * p <= 2 * rel * v) begin
          push_flag(s.cycle + 4, d, 1'b0);
          rail_clears++;
        end else rail_holds++;
        cur[d] = (25 * p) / (2 * v);
        if (cur[d] > 65535) cur[d] = 65535;
      end
      sum = 0;
      foreach (cur[k]) sum += cur[k];
      if (sum > max_sum) max_sum = sum;
      begin
        sock_eval_t e;
        win_records++;
        dom_records[d]++;
        e.win = strobes;
        foreach (cur[k]) begin
          e.cur[k] = cur[k];
          e.dom_base[k] = dom_base[k];
          e.dom_count[k] = (dom_records[k] > 4) ? 4 : dom_records[k];
        end
        e.at = s.cycle + 3;
        e.sum = sum;
        e.base = win_base;
        e.count = (win_records > 32) ? 32 : ((win_records < 8) ? 8 : win_records);
        sock_q.push_back(e);
      end
    end

    // Window currents include the record of the strobe cycle
    if (r.tick.window) begin
      win_cur_t w;
      w.strobe = s.cycle;
      foreach (cur[d]) w.cur[d] = cur[d];
      win_hist.push_back(w);
      win_base = 0;
      foreach (cur[d]) win_base += cur[d];
      win_records = 0;
      foreach (cur[d]) begin
        dom_base[d] = cur[d];
        dom_records[d] = 0;
      end
      strobe_at[strobes] = s.cycle;
      strobes++;
      begin
        close_t c;
        c.at = s.cycle + 4;
        c.sum = win_base;
        close_q.push_back(c);
      end
      flag_wanted[s.cycle+3] = 1'b1;
      flag_wanted[s.cycle+4] = 1'b1;
      if (win_hist.size() > 8) void'(win_hist.pop_front());
    end
  endfunction

  virtual function void report();
    $display("%s: %0d checks, %0d errors, %0d cycles, %0d rail evaluations (%0d with code 0, %0d of them clearing a set flag)",
             name, checks, errors, cycles, evals, vzero_evals, vzero_clears);
    $display("%s: rail set %0d, clear %0d, hold %0d, %0d rises; socket set %0d, hold %0d, %0d rises, largest sum %0d",
             name, rail_sets, rail_clears, rail_holds, rail_rises, sock_sets, sock_holds, sock_rises, max_sum);
    $display("%s: %0d window closes, %0d releases of a set socket flag, %0d held over the release limit, %0d with a set winning",
             name, closes, sock_clears, close_holds, close_set_wins);
    $display("%s: %0d socket sets by the projection alone, %0d changes of the sustained limit power", name, proj_sets,
             lim_pwr_changes);
    $display("%s: %0d rail evaluations at the boot code, %0d at a requested code below the acknowledged one", name,
             boot_evals, lowered_evals);
    $display("%s: %0d socket evaluations after a throttled window, %0d sets by the domain projection, %0d by the socket projection alone",
             name, throttled_evals, dom_proj_sets, sock_proj_sets);
  endfunction
endclass

`endif
