// Estimator cycle model

`ifndef IND_EST_EXACT_SVH
`define IND_EST_EXACT_SVH
`include "pwr_common.svh"

import kpc_ind_pkg::*;

class ind_est_exact extends pwr_test_base;
  localparam int unsigned GrantGap = 4;
  localparam int unsigned RecordDelay = 11;
  localparam int unsigned WinDelay = MaxCores + 3;
  localparam int unsigned AvgDelay = MaxCores + 6;
  localparam int unsigned HistDepth = 16;

  // Estimator inputs of one cycle
  typedef struct {
    vcode_t      vcode[MaxDomains];
    temp_t       temp[MaxCores];
    weight_t     weight[NumEventsFixed];
    logic [4:0]  shift;
    pwr_core_t   idle_thr;
    leak_table_t leak;
  } hist_t;

  // Grant in flight
  typedef struct {
    longint unsigned grant;
    int unsigned     core;
    delta_t          delta[NumEventsFixed];
    int unsigned     lowest;
  } flight_t;

  hist_t hist[HistDepth];
  virtual kpc_ind_probe_if q;

  // Captures and scheduler
  delta_t cap_delta[MaxCores][NumEventsFixed];
  bit pending[MaxCores];
  int unsigned track_low[MaxCores];
  int unsigned cap_low[MaxCores];
  bit overrun_due[MaxCores];
  int unsigned last_grant = MaxCores - 1;
  longint unsigned last_grant_cycle = 0;
  bit granted_any = 1'b0;
  flight_t flights[$];

  // Published values
  longint est_model[MaxCores];
  longint leak_model[MaxCores];
  bit idle_model[MaxCores];
  longint part_expect[$];
  longint dom_expect[$];
  longint last_part[MaxParts];
  longint last_dom[MaxDomains];
  longint period_sum[MaxCores];
  longint win_expect[$];
  longint unsigned win_due[$];
  longint avg_expect[$];
  longint unsigned avg_due[$];
  int unsigned windows_in_period = 0;
  longint last_socket = 0;
  bit avg_seen_once = 1'b0;

  // Strobe probability in 1/10000
  int unsigned strobe_prob = 20;
  bit model_on = 1'b0;

  // Figures
  int unsigned records = 0;
  int unsigned exact_records = 0;
  int unsigned skipped_records = 0;
  int unsigned overruns = 0;
  int unsigned grant_collisions = 0;
  int unsigned saturated_dyn = 0;
  int unsigned saturated_total = 0;
  int unsigned windows_checked = 0;
  int unsigned idle_records = 0;
  int unsigned idle_low_limit = 0;
  int unsigned busy_low_limit = 0;
  int unsigned overrun_pulses = 0;
  int unsigned averages_checked = 0;
  int unsigned errors_reported = 0;

  function new(kpc_env env);
    super.new(env, "ind_est_exact");
  endfunction

  // Report the first mismatches
  function void fail(string msg);
    errors_reported++;
    if (errors_reported <= 20) error(msg);
    else errors++;
  endfunction

  // Bilinear leakage with floors
  static function longint leak_of(const ref leak_table_t row_lo, const ref leak_table_t row_hi, input int unsigned v,
                                  input int unsigned temp);
    int unsigned vi = v >> 4;
    int unsigned vf = v & 15;
    int unsigned vj = (vi == 15) ? 15 : vi + 1;
    int unsigned ti = temp >> 9;
    int unsigned tf = temp & 511;
    int unsigned tj = (ti == 7) ? 7 : ti + 1;
    longint a;
    longint b;
    a = longint'(row_lo[vi][ti]) + ((longint'(row_lo[vj][ti]) - longint'(row_lo[vi][ti])) * longint'(vf) >>> 4);
    b = longint'(row_hi[vi][tj]) + ((longint'(row_hi[vj][tj]) - longint'(row_hi[vi][tj])) * longint'(vf) >>> 4);
    return a + ((b - a) * longint'(tf) >>> 9);
  endfunction

  // Compare a finished grant
  function void finish(flight_t f, longint unsigned t);
    hist_t g = hist[f.grant%HistDepth];
    hist_t lo = hist[(f.grant+1)%HistDepth];
    hist_t hi = hist[(f.grant+2)%HistDepth];
    hist_t sh = hist[(f.grant+9)%HistDepth];
    int unsigned c = f.core;
    bit idle;
    bit stable = 1'b1;
    longint d = 0;
    longint dyn;
    longint leak;
    longint total;
    for (int k = 2; k <= 4; k++) if (hist[(f.grant+k)%HistDepth].weight != lo.weight) stable = 1'b0;
    foreach (f.delta[e]) d += longint'(f.delta[e]) * longint'(lo.weight[e]);
    dyn = d >> sh.shift;
    if (dyn > 65535) begin
      dyn = 65535;
      saturated_dyn++;
    end
    leak  = leak_of(lo.leak, hi.leak, g.vcode[c/4], g.temp[c]);
    total = dyn + leak;
    if (total > 65535) begin
      total = 65535;
      saturated_total++;
    end
    records++;
    if (!(p.est.valid && p.est.core == core_idx_t'(c))) begin
      fail($sformatf(
           "cycle %0d: no record for core %0d granted in cycle %0d (valid %0d, core %0d)",
           t,
           c,
           f.grant,
           p.est.valid,
           p.est.core
           ));
      return;
    end
    // Judge idle on the lowest limit
    idle = dyn * 15 < longint'(sh.idle_thr) * longint'(f.lowest);
    if (!stable) begin
      skipped_records++;
      est_model[c]  = p.est.total;
      leak_model[c] = longint'(p.est.total) - longint'(p.est.dyn);
      idle_model[c] = q.idle[c];
      return;
    end
    exact_records++;
    if (p.est.dyn != pwr_core_t'(dyn) || p.est.total != pwr_core_t'(total))
      fail($sformatf(
           "cycle %0d: core %0d granted in cycle %0d (code %0d, temperature %0d, shift %0d): dyn %0d total %0d, expected %0d and %0d",
           t,
           c,
           f.grant,
           g.vcode[c/4],
           g.temp[c],
           sh.shift,
           p.est.dyn,
           p.est.total,
           dyn,
           total
           ));
    est_model[c]  = total;
    leak_model[c] = total - dyn;
    idle_model[c] = idle;
    if (idle) idle_records++;
    if (f.lowest < 15) begin
      if (idle) idle_low_limit++;
      else busy_low_limit++;
    end
  endfunction

  // Model one cycle
  function void model_cycle(longint unsigned t);
    hist_t h;
    int unsigned grant_core = MaxCores;

    // Record the inputs
    foreach (h.vcode[d]) h.vcode[d] = p.est_dom_state[d].vcode;
    foreach (h.temp[c]) h.temp[c] = p.est_temp[c];
    foreach (h.weight[e]) h.weight[e] = p.weight[e];
    h.shift = p.glob.weight_shift;
    h.idle_thr = p.glob.idle_thr;
    h.leak = p.leak;
    hist[t%HistDepth] = h;

    // Grant round robin
    if (!granted_any || t >= last_grant_cycle + GrantGap) begin
      for (int k = 1; k <= int'(MaxCores); k++) begin
        int unsigned c = (last_grant + k) % MaxCores;
        if (pending[c]) begin
          grant_core = c;
          break;
        end
      end
    end
    if (grant_core < MaxCores) begin
      flight_t f;
      f.grant  = t;
      f.core   = grant_core;
      f.delta  = cap_delta[grant_core];
      f.lowest = cap_low[grant_core];
      flights.push_back(f);
      pending[grant_core] = 1'b0;
      last_grant = grant_core;
      last_grant_cycle = t;
      granted_any = 1'b1;
    end

    // Check overwrite pulses
    foreach (overrun_due[c]) begin
      if (q.overrun[c] != overrun_due[c])
        fail($sformatf("cycle %0d: core %0d overrun %0d, expected %0d", t, c, q.overrun[c], overrun_due[c]));
      if (overrun_due[c]) overrun_pulses++;
      overrun_due[c] = 1'b0;
    end

    // Capture strobes after the grant, so that a grant keeps the older deltas. The lowest limit runs from
    // the previous strobe cycle to this one, both included.
    foreach (pending[c]) begin
      int unsigned low = (int'(q.dispatch[c]) < int'(track_low[c])) ? int'(q.dispatch[c]) : track_low[c];
      if (!p.evt_valid[c]) begin
        track_low[c] = low;
        continue;
      end
      track_low[c] = q.dispatch[c];
      cap_low[c]   = low;
      if (pending[c]) begin
        overruns++;
        overrun_due[c] = 1'b1;
      end
      if (grant_core == c) grant_collisions++;
      foreach (cap_delta[c][e]) cap_delta[c][e] = p.evt_delta[c][e];
      pending[c] = 1'b1;
    end

    // Match records
    if (flights.size() > 0 && flights[0].grant + RecordDelay == t) finish(flights.pop_front(), t);
    else if (p.est.valid)
      fail($sformatf("cycle %0d: record for core %0d that the model does not expect", t, p.est.core));

    // Check latest estimates
    foreach (est_model[c]) begin
      if (p.core_est[c] != pwr_core_t'(est_model[c]) || p.core_leak[c] != pwr_core_t'(leak_model[c])) begin
        fail($sformatf(
             "cycle %0d: core %0d shows estimate %0d and leakage %0d, model %0d and %0d",
             t,
             c,
             p.core_est[c],
             p.core_leak[c],
             est_model[c],
             leak_model[c]
             ));
        est_model[c]  = p.core_est[c];
        leak_model[c] = p.core_leak[c];
      end
      if (q.idle[c] != idle_model[c]) begin
        fail($sformatf("cycle %0d: core %0d idle %0d, expected %0d", t, c, q.idle[c], idle_model[c]));
        idle_model[c] = q.idle[c];
      end
    end

    // Take the window snapshot
    if (p.tick.window) begin
      longint s = 0;
      foreach (est_model[c]) begin
        s += est_model[c];
        period_sum[c] += est_model[c];
      end
      win_expect.push_back(s);
      win_due.push_back(t + WinDelay);
      // Sum partitions and domains
      begin
        longint part[  MaxParts];
        longint dom [MaxDomains];
        foreach (part[k]) part[k] = 0;
        foreach (dom[k]) dom[k] = 0;
        foreach (est_model[c]) begin
          if (p.core_map[c] < MaxParts) part[p.core_map[c]] += est_model[c];
          dom[c/4] += est_model[c];
        end
        foreach (part[k]) part_expect.push_back(part[k]);
        foreach (dom[k]) dom_expect.push_back(dom[k]);
      end
      windows_in_period++;
      if (p.tick.period) begin
        longint a[MaxCores];
        longint unsigned r = p.period_recip;
        longint unsigned exact_r = (longint'(1) << 24) / windows_in_period;
        if (r != exact_r)
          fail($sformatf(
               "cycle %0d: period reciprocal %0d for a period of %0d windows, expected %0d",
               t,
               r,
               windows_in_period,
               exact_r
               ));
        foreach (a[c]) begin
          a[c] = (period_sum[c] * longint'(exact_r)) >> 24;
          if (a[c] > 65535) a[c] = 65535;
          period_sum[c] = 0;
        end
        foreach (a[c]) avg_expect.push_back(a[c]);
        avg_due.push_back(t + AvgDelay);
        windows_in_period = 0;
      end
    end

    // Check window sums
    if (win_due.size() > 0 && win_due[0] == t) begin
      longint s = win_expect.pop_front();
      void'(win_due.pop_front());
      windows_checked++;
      if (!p.win_valid) fail($sformatf("cycle %0d: no win_valid %0d cycles after the window strobe", t, WinDelay));
      if (p.socket_pwr != pwr_t'(s)) fail($sformatf("cycle %0d: socket power %0d, expected %0d", t, p.socket_pwr, s));
      last_socket = s;
      foreach (last_part[k]) last_part[k] = part_expect.pop_front();
      foreach (last_dom[k]) last_dom[k] = dom_expect.pop_front();
    end else begin
      if (p.win_valid) fail($sformatf("cycle %0d: win_valid with no window strobe %0d cycles before", t, WinDelay));
      if (p.socket_pwr != pwr_t'(last_socket))
        fail($sformatf("cycle %0d: socket power changed to %0d between window pulses", t, p.socket_pwr));
    end
    foreach (last_part[k])
    if (q.part_pwr[k] != pwr_t'(last_part[k]))
      fail($sformatf("cycle %0d: partition %0d window power %0d, expected %0d", t, k, q.part_pwr[k], last_part[k]));
    foreach (last_dom[k])
    if (q.dom_pwr[k] != pwr_t'(last_dom[k]))
      fail($sformatf("cycle %0d: domain %0d window power %0d, expected %0d", t, k, q.dom_pwr[k], last_dom[k]));

    // Check period averages
    if (avg_due.size() > 0 && avg_due[0] == t) begin
      longint a[MaxCores];
      longint part[MaxParts];
      foreach (a[c]) a[c] = avg_expect.pop_front();
      void'(avg_due.pop_front());
      averages_checked++;
      avg_seen_once = 1'b1;
      foreach (part[q]) part[q] = 0;
      foreach (a[c]) if (p.core_map[c] < MaxParts) part[p.core_map[c]] += a[c];
      if (!p.est_avg_valid) fail($sformatf("cycle %0d: no avg_valid %0d cycles after the period strobe", t, AvgDelay));
      foreach (a[c])
      if (p.core_avg[c] != pwr_core_t'(a[c]))
        fail($sformatf("cycle %0d: core %0d period average %0d, expected %0d", t, c, p.core_avg[c], a[c]));
      foreach (part[q])
      if (p.part_avg[q] != pwr_t'(part[q]))
        fail($sformatf("cycle %0d: partition %0d period average %0d, expected %0d", t, q, p.part_avg[q], part[q]));
    end else begin
      if (p.est_avg_valid) fail($sformatf("cycle %0d: avg_valid with no period strobe %0d cycles before", t, AvgDelay));
      if (!avg_seen_once)
        foreach (p.core_avg[c])
        if (p.core_avg[c] != 0)
          fail($sformatf("cycle %0d: core %0d average %0d before the first pulse", t, c, p.core_avg[c]));
    end
  endfunction

  virtual function void on_cycle(longint unsigned t);
    if (!model_on) return;
    model_cycle(t);

    // Draw next strobes
    foreach (env.core[c]) env.core[c].evt_en = ($urandom_range(0, 9999) < strobe_prob);
  endfunction

  // Random inputs
  function void random_rates();
    foreach (env.core[c]) begin
      int unsigned kind = $urandom_range(0, 9);
      env.core[c].set_activity(1.0);
      foreach (env.core[c].evt_rate[e]) begin
        if (kind < 2) env.core[c].evt_rate[e] = 0.0;
        else if (kind < 7) env.core[c].evt_rate[e] = real'($urandom_range(0, 2000)) / 1000.0;
        else env.core[c].evt_rate[e] = real'($urandom_range(0, 100));
      end
    end
  endfunction

  function void random_temps();
    foreach (env.therm[s]) begin
      case ($urandom_range(
          0, 7
      ))
        0: env.therm[s].force_code = 0;
        1: env.therm[s].force_code = 4095;
        2: env.therm[s].force_code = $urandom_range(3584, 4095);
        default: env.therm[s].force_code = $urandom_range(0, 4095);
      endcase
    end
  endfunction

  task automatic random_weights();
    for (int e = 0; e < int'(NumEventsFixed); e++) begin
      int unsigned w = ($urandom_range(0, 5) == 0) ? (($urandom_range(0, 1) == 0) ? 0 : 4095) : $urandom_range(0, 4095);
      wr(weight_addr(e), w);
    end
    wr(RegWeightShift, $urandom_range(0, 16));
  endtask

  task automatic random_leak();
    for (int v = 0; v < int'(LeakVPoints); v++)
      for (int k = 0; k < int'(LeakTPoints); k++) begin
        int unsigned l = ($urandom_range(
            0, 7
        ) == 0) ? (($urandom_range(
            0, 1
        ) == 0) ? 0 : 65535) : $urandom_range(
            0, 65535
        );
        wr(leak_addr(v, k), l);
      end
  endtask

  // Run one strobe rate
  task automatic phase(string what, int unsigned prob, int unsigned cycles);
    int unsigned records_before = records;
    int unsigned over = overruns;
    strobe_prob = prob;
    random_rates();
    random_temps();
    wr(RegIdleThr, ($urandom_range(0, 5) == 0) ? 0 : $urandom_range(1, 8192));
    env.wait_cycles(cycles);
    progress($sformatf(
             "%s: %0d records, %0d overwritten captures, %0d windows and %0d averages checked so far",
             what,
             records - records_before,
             overruns - over,
             windows_checked,
             averages_checked
             ));
  endtask

  virtual task run();
    // Hold strobes until the model runs
    foreach (env.core[c]) env.core[c].evt_en = 1'b0;
    env.evt_window = 1;
    foreach (env.evt_offset[d]) env.evt_offset[d] = 0;
    pwr_start();
    q = kpc_ind_pkg::ind_probe;
    if (q == null) begin
      error("independent-check probe not bound, compile with dv/ref/kpc_ref.f");
      return;
    end
    foreach (est_model[c]) begin
      est_model[c] = 0;
      leak_model[c] = 0;
      idle_model[c] = 1'b0;
      period_sum[c] = 0;
      pending[c] = 1'b0;
      track_low[c] = 15;
      cap_low[c] = 15;
      overrun_due[c] = 1'b0;
    end
    foreach (last_part[k]) last_part[k] = 0;
    foreach (last_dom[k]) last_dom[k] = 0;
    model_on = 1'b1;
    progress("model running from reset; V/F table spread over the codes, sensors masked");
    for (int r = 0; r < 64; r++) wr(vf_addr(r), (r < 8) ? 0 : ((r >= 59) ? 255 : (r - 8) * 5));
    wr(RegVfGuard, 0);
    for (int s = 0; s < 32; s++) wr(16'(SensorBase + 4 * s), 32'h8E00_0C00);
    random_leak();
    random_weights();
    random_temps();
    pwr_wr(RegRatioLimits, 32'h0000_3F08);
    set_ctrl(1'b0, 1'b1);
    pwr_timebase(200, 20);

    // Vary rates, maps and weights
    phase("first period, sparse strobes", 20, 20000);
    phase("first period, dense strobes", 400, 20000);
    for (int unsigned k = 0; k < 12; k++) begin
      int unsigned kind = k % 4;
      if (k % 3 == 0) begin
        for (int c = 0; c < int'(MaxCores); c++) pwr_wr(core_map_addr(c), $urandom_range(0, 7));
        pwr_wr(RegMode, 32'h0000_0800);
      end
      if (k % 2 == 1) random_weights();
      if (k == 6) random_leak();
      pwr_wr(RegRatioLimits, 32'h0000_0008 | ($urandom_range(8, 63) << 8));
      case (kind)
        0: phase($sformatf("period %0d, sparse strobes", k + 2), 10, 4000);
        1: phase($sformatf("period %0d, strobes about every 160 cycles", k + 2), 62, 4000);
        2: phase($sformatf("period %0d, overloaded", k + 2), 2000, 4000);
        default: phase($sformatf("period %0d, bursts", k + 2), 5000, 4000);
      endcase
    end
    strobe_prob = 0;
    env.wait_cycles(2000);
    model_on = 1'b0;

    progress($sformatf(
             "%0d records: %0d exact, %0d skipped for a weight write in flight; %0d saturated dyn, %0d saturated totals",
             records,
             exact_records,
             skipped_records,
             saturated_dyn,
             saturated_total
             ));
    progress($sformatf(
             "%0d overwritten captures, %0d strobes in their own grant cycle, %0d windows, %0d averages",
             overruns,
             grant_collisions,
             windows_checked,
             averages_checked
             ));
    progress($sformatf(
             "%0d idle records, %0d records with a limit below 15 in the window (%0d idle, %0d busy), %0d overrun pulses",
             idle_records,
             idle_low_limit + busy_low_limit,
             idle_low_limit,
             busy_low_limit,
             overrun_pulses
             ));
    if (errors_reported > 20) progress($sformatf("%0d mismatches in all, the first 20 reported", errors_reported));
    check(exact_records > 2000, "too few records checked exactly");
    check(idle_records > 100 && exact_records - idle_records > 100, "idle and busy records not both reached");
    check(overruns > 50 && grant_collisions > 0, "overwrite and grant-cycle collisions not reached");
    check(windows_checked > 200 && averages_checked >= 10, "too few windows or averages checked");
  endtask
endclass

`endif
