// Socket window model

`ifndef IND_SOCK_MODEL_SVH
`define IND_SOCK_MODEL_SVH

class ind_sock_model extends kpc_ref_model;
  kpc_reg_ref regs;
  ind_capture cap;

  // Latest totals and domain currents
  longint unsigned total[MaxCores];
  longint unsigned cur[MaxDomains];

  // Window state: socket current of the last window, records and strobes so far
  longint unsigned win_base = 0;
  longint unsigned records = 0;
  longint unsigned strobes = 0;
  longint unsigned last_strobe = 0;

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

  // Socket evaluations of recent cycles, for the rises four cycles later
  typedef struct {
    longint unsigned win;
    bit sum_over;
    bit proj_over;
  } eval_t;
  eval_t evals[longint unsigned];

  // Throttle level of the last cycle
  logic [MaxDomains-1:0] last_thr = '0;
  bit seen_reset = 1'b0;

  // Figures
  longint unsigned rail_over = 0, partial_rises = 0, lone_rises = 0, all_rises = 0, evaluations = 0;

  function new(kpc_reg_ref regs, ind_capture cap);
    super.new("ind_sock_model");
    this.regs = regs;
    this.cap = cap;
    reset_state();
  endfunction

  function void reset_state();
    foreach (total[c]) total[c] = 0;
    foreach (cur[d]) cur[d] = 0;
    win_base = 0;
    records = 0;
    strobes = 0;
    last_strobe = 0;
    wins.delete();
    evals.delete();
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

  virtual function void cycle(const ref kpc_snap_t s);
    ind_probe_t r;
    logic [MaxDomains-1:0] thr;
    if (cap == null) return;
    r = cap.take(s.cycle);
    if (!r.valid) return;
    if (!r.rst_n) begin
      seen_reset = 1'b1;
      reset_state();
      return;
    end
    if (!seen_reset) return;

    // Rises of the throttle level: every domain at once is the socket flag
    thr = r.peak_thr;
    if (thr != '0 && (thr & ~last_thr) != '0) begin
      if (thr == '1 && last_thr != '1) begin
        all_rises++;
        if (evals.exists(s.cycle - 4)) begin
          eval_t e = evals[s.cycle-4];
          touch(e.win);
          wins[e.win].rises++;
          if (!e.sum_over) wins[e.win].proj_rises++;
        end else lone_rises++;
      end else partial_rises++;
    end
    if (thr == '1 && s.cycle >= 4) begin
      // The level of this cycle comes from evaluations up to cycle t - 4
      longint unsigned k = strobes;
      if (strobes > 0 && last_strobe >= s.cycle - 4) k = strobes - 1;
      touch(k);
      wins[k].throttled = 1'b1;
    end
    last_thr = thr;
    if (evals.exists(s.cycle - 8)) evals.delete(s.cycle - 8);

    // Rail and socket evaluation of this cycle's record
    if (r.est.valid && r.est.core < MaxCores) begin
      int unsigned c = r.est.core;
      int unsigned d = c / 4;
      longint unsigned p = 0, v, sum = 0, lim, n;
      longint proj;
      eval_t e;
      total[c] = r.est.total;
      for (int unsigned k = 4 * d; k < 4 * d + 4; k++) p += total[k];
      v = r.dom_state[d].vcode;
      lim = regs.get(dom_addr(d, DomPeakLimit)) & 16'hFFFF;
      if (r.plat_cur_limit < lim) lim = r.plat_cur_limit;
      if (v == 0) cur[d] = 0;
      else begin
        if (25 * p > 2 * lim * v) rail_over++;
        cur[d] = (25 * p) / (2 * v);
        if (cur[d] > 65535) cur[d] = 65535;
      end
      foreach (cur[k]) sum += cur[k];
      records++;
      evaluations++;
      n = (records > 32) ? 32 : ((records < 8) ? 8 : records);
      // Limit of cycle 3, steady in the measured spans
      lim = r.plat_cur_limit;
      proj = 32 * (longint'(sum) - longint'(win_base));
      e.win = strobes;
      e.sum_over = sum > lim;
      e.proj_over = proj > longint'(n) * (longint'(lim) - longint'(win_base));
      evals[s.cycle] = e;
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
      last_strobe = s.cycle;
      records = 0;
      strobes++;
    end
  endfunction
endclass

`endif
