// Current-limit test helpers

`ifndef LIM_COMMON_SVH
`define LIM_COMMON_SVH

// BOOT_VCODE: domain register offset and reset value, the lowest code of the reset V/F table
localparam logic [15:0] LimBootVcodeOffset = 16'h38;
localparam int unsigned LimBootVcodeReset = 60;

// Voltage code of the current checks, from the regulator pins and the acknowledged code
class lim_volt_model;
  bit known[MaxDomains];
  int unsigned boot[MaxDomains];
  longint unsigned open_cycles = 0;
  longint unsigned boot_cycles = 0;

  function new();
    reset();
  endfunction

  function void reset();
    foreach (known[d]) begin
      known[d] = 1'b0;
      boot[d]  = LimBootVcodeReset;
    end
  endfunction

  // Code of this cycle: the boot code until the first acknowledge is taken,
  // and the lower of that base and the code of an open request
  function int unsigned code(int unsigned d, vr_req_t req, int unsigned vcode);
    int unsigned base = known[d] ? vcode : boot[d];
    if (!known[d]) boot_cycles++;
    if (req.req) begin
      open_cycles++;
      if (int'(req.code) < int'(base)) return req.code;
    end
    return base;
  endfunction

  // An acknowledge seen with the request in this cycle is taken, the code is known from the next
  function void take(int unsigned d, vr_req_t req, vr_rsp_t rsp);
    if (req.req && rsp.ack) known[d] = 1'b1;
  endfunction
endclass

// Rail current of one domain from the core models and the regulator model, per event window
class lim_true_current;
  kpc_env env;
  int unsigned dom;
  real amp_cycles = 0.0;
  real code_sum = 0.0;
  int unsigned cycles = 0;

  // Finished windows, newest last
  real win_amps[$];
  real win_code[$];
  longint unsigned win_end[$];
  longint unsigned windows = 0;
  event closed;

  function new(kpc_env env, int unsigned dom);
    this.env = env;
    this.dom = dom;
  endfunction

  // Sum power over voltage in every cycle and close a window at each strobe of the domain's cores
  task automatic run();
    forever begin
      @(posedge env.vif.clk);
      if (env.in_reset()) begin
        amp_cycles = 0.0;
        code_sum = 0.0;
        cycles = 0;
        continue;
      end
      for (int unsigned c = 4 * dom; c < 4 * dom + 4; c++)
      amp_cycles += env.core[c].power_w / env.vr[dom].volts();
      code_sum += real'(env.vr[dom].code_now);
      cycles++;
      if (env.core[4*dom].strobe) begin
        win_amps.push_back(amp_cycles / real'(cycles));
        win_code.push_back(code_sum / real'(cycles));
        win_end.push_back(env.vif.cycle);
        if (win_amps.size() > 64) begin
          void'(win_amps.pop_front());
          void'(win_code.pop_front());
          void'(win_end.pop_front());
        end
        windows++;
        amp_cycles = 0.0;
        code_sum = 0.0;
        cycles = 0;
        ->closed;
      end
    end
  endtask
endclass

// Peak-throttle level of every domain at the limiter output, as cycle intervals
class lim_thr_watch;
  kpc_env env;
  typedef struct {
    longint unsigned first;
    longint unsigned last;
  } interval_t;
  interval_t thr[MaxDomains][$];
  longint unsigned rises[MaxDomains];

  function new(kpc_env env);
    this.env = env;
    foreach (rises[d]) rises[d] = 0;
  endfunction

  task automatic run();
    virtual kpc_pwr_probe_if p = kpc_ref_pkg::probe;
    forever begin
      @(posedge env.vif.clk);
      foreach (thr[d]) begin
        if (p.seq_peak_thr[d] !== 1'b1) continue;
        if (thr[d].size() > 0 && thr[d][$].last + 1 == env.vif.cycle) thr[d][$].last = env.vif.cycle;
        else begin
          interval_t iv;
          iv.first = env.vif.cycle;
          iv.last  = env.vif.cycle;
          thr[d].push_back(iv);
          rises[d]++;
          if (thr[d].size() > 256) void'(thr[d].pop_front());
        end
      end
    end
  endtask

  // First cycle in (from, upto] with the throttle high, 0 if none
  function longint unsigned first_in(int unsigned d, longint unsigned from, longint unsigned upto);
    foreach (thr[d][i]) begin
      if (thr[d][i].last > from && thr[d][i].first <= upto)
        return (thr[d][i].first > from) ? thr[d][i].first : from + 1;
    end
    return 0;
  endfunction

  function bit ever(int unsigned d);
    return rises[d] > 0;
  endfunction
endclass

// Window rule of the peak limit on the true rail current of one domain: a window
// above the limit is throttled within one window plus 4 cycles of its end, and no
// two windows in a row are above it
class lim_peak_rule;
  kpc_env env;
  lim_true_current tc;
  lim_thr_watch thr;
  kpc_scoreboard sb;
  int unsigned dom;
  int unsigned window;
  longint unsigned limit;  // 2^-6 A
  bit on = 1'b0;

  // Figures
  longint unsigned windows = 0, over = 0, doubles = 0, first_over_end = 0;
  int first_latency = -1;
  int worst_latency = -1;
  real worst_amps = 0.0;
  bit prev_over = 1'b0;
  real prev_amps = 0.0;

  // Windows above the limit waiting for their throttle
  longint unsigned pend_end[$];

  function new(kpc_env env, kpc_scoreboard sb, lim_true_current tc, lim_thr_watch thr, int unsigned window,
               longint unsigned limit);
    this.env = env;
    this.sb = sb;
    this.tc = tc;
    this.thr = thr;
    this.dom = tc.dom;
    this.window = window;
    this.limit = limit;
  endfunction

  // The estimate truncates each core's window energy to whole power units, so a
  // window counts as above the limit once it is more than 4 units of power over
  function bit above(real amps, real code);
    real band = 4.0 * 25.0 / (2.0 * code);
    return amps * 64.0 > real'(limit) + band;
  endfunction

  task automatic run();
    fork
      forever begin
        @(tc.closed);
        close_window();
      end
      forever begin
        @(posedge env.vif.clk);
        check_pending();
      end
    join_none
  endtask

  function void close_window();
    real amps = tc.win_amps[$];
    real code = tc.win_code[$];
    longint unsigned e = tc.win_end[$];
    bit now_over;
    if (!on) begin
      prev_over = 1'b0;
      return;
    end
    windows++;
    now_over = above(amps, code);
    if (amps > worst_amps) worst_amps = amps;
    if (now_over) begin
      over++;
      pend_end.push_back(e);
      if (first_over_end == 0) first_over_end = e;
    end
    sb.checks++;
    if (now_over && prev_over) begin
      doubles++;
      sb.error($sformatf(
               "domain %0d: true rail current %0.2f A and %0.2f A in the windows ending at %0d and %0d, both above the peak limit %0.2f A (rail at code %0.1f)",
               dom, prev_amps, amps, e - window, e, real'(limit) / 64.0, code));
    end
    prev_over = now_over;
    prev_amps = amps;
  endfunction

  function void check_pending();
    while (pend_end.size() > 0) begin
      longint unsigned e = pend_end[0];
      longint unsigned at = thr.first_in(dom, e, e + window + 4);
      if (at != 0) begin
        int lat = int'(at - e);
        if (lat > worst_latency) worst_latency = lat;
        if (e == first_over_end) first_latency = lat;
        sb.checks++;
        void'(pend_end.pop_front());
      end else if (env.vif.cycle > e + window + 4) begin
        sb.checks++;
        sb.error($sformatf("domain %0d above its peak limit in the window ending at %0d, no throttle by cycle %0d",
                           dom, e, e + window + 4));
        void'(pend_end.pop_front());
      end else break;
    end
  endfunction

  function string summary();
    return $sformatf(
        "domain %0d: %0d windows, %0d above the peak limit, %0d back to back, worst %0.2f A against %0.2f A, first throttle %0d cycles after the first window above, worst %0d (bound %0d)",
        dom, windows, over, doubles, worst_amps, real'(limit) / 64.0, first_latency, worst_latency, window + 4);
  endfunction
endclass

`endif
