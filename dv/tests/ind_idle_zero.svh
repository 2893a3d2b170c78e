// Idle windows with a dispatch limit of 0

`include "ind_droop_common.svh"
`include "ind_lim_model.svh"

// Idle flags against the ramp model, and the records whose window saw a limit of 0
class ind_idle_check extends kpc_ref_model;
  ind_ramp_model ramp;
  ind_capture cap;
  ind_est_capture ecap;
  bit last_idle[MaxCores];

  longint unsigned compared = 0, zero_records = 0, zero_exits = 0, zero_target_exits = 0, busy_zero = 0;
  longint unsigned idle_records = 0;

  function new(ind_ramp_model ramp, ind_capture cap, ind_est_capture ecap);
    super.new("ind_idle_check");
    this.ramp = ramp;
    this.cap = cap;
    this.ecap = ecap;
    foreach (last_idle[c]) last_idle[c] = 1'b0;
  endfunction

  virtual function void cycle(const ref kpc_snap_t s);
    ind_probe_t r = cap.take(s.cycle);
    ind_est_probe_t e = ecap.take(s.cycle);
    if (!r.valid || !r.rst_n || ramp.in_reset) begin
      foreach (last_idle[c]) last_idle[c] = 1'b0;
      return;
    end
    if (!e.valid) begin
      error($sformatf("cycle %0d: no estimator probe record", s.cycle));
      return;
    end

    // Records and the lowest limit of the window they judged
    if (r.est.valid && r.est.core < MaxCores) begin
      int unsigned c = r.est.core;
      bit found;
      int unsigned lw = ramp.taken_lw(c, s.cycle - 11, found);
      if (ramp.idle[c]) idle_records++;
      if (found && lw == 0) begin
        zero_records++;
        if (last_idle[c]) begin
          zero_exits++;
          if (r.peak_thr[c/4] && r.glob.throttle_level == 0) zero_target_exits++;
        end
        if (r.est.dyn != 0) busy_zero++;
      end
    end

    // Idle flag of every core against the model
    foreach (last_idle[c]) begin
      checks++;
      compared++;
      if (e.idle[c] !== ramp.idle[c])
        error($sformatf("cycle %0d: core %0d idle %0b, model %0b", s.cycle, c, e.idle[c], ramp.idle[c]));
      last_idle[c] = ramp.idle[c];
    end
  endfunction

  virtual function void report();
    $display("%s: %0d checks, %0d errors, %0d idle flags compared, %0d idle records, %0d records with a limit of 0 (%0d left idle, %0d of them at a slow target of 0, %0d with activity)",
             name, checks, errors, compared, idle_records, zero_records, zero_exits, zero_target_exits, busy_zero);
  endfunction
endclass

class ind_idle_zero extends ind_droop_base;
  localparam int unsigned Period = 40000;
  localparam int unsigned Window = 400;
  localparam real BusyW = 3.0;

  ind_lim_model lim;
  ind_idle_check ic;

  function new(kpc_env env);
    super.new(env, "ind_idle_zero", 1'b0);
    lim = new(env.reg_ref);
    lim.cap = cap;
    env.add_ref_model(lim);
    ic = new(ramp, cap, ecap);
    env.add_ref_model(ic);
  endfunction

  // Wake, stagger and ramp settings for one phase
  task automatic new_settings(string what, int unsigned throttle);
    int unsigned ramps[5] = '{0, 1, 3, 40, 100};
    int unsigned staggers[5] = '{0, 1, 5, 60, 300};
    int unsigned ri = ramps[$urandom_range(0, 4)];
    int unsigned si = staggers[$urandom_range(0, 4)];
    int unsigned wake = $urandom_range(1, 15);
    wr(RegRampInterval, ri);
    wr(RegStaggerInterval, si);
    wr(RegDispatchLevels, (throttle << 8) | wake);
    progress($sformatf("%s: wake level %0d, throttle level %0d, ramp interval %0d, stagger interval %0d", what, wake,
                       throttle, ri, si));
  endtask

  // Busy and idle cores: a few busy ones per domain, the rest without activity
  function void set_loads();
    foreach (env.core[c]) env.core[c].set_direct(($urandom_range(0, 3) == 0) ? BusyW : 0.0, Window);
    env.core[24].set_direct(BusyW, Window);
    env.core[28].set_direct(BusyW, Window);
  endfunction

  // Peak throttle of domains 6 and 7 at a throttle level of 0
  task automatic zero_throttle(int unsigned k);
    string what = $sformatf("peak round %0d", k);
    new_settings(what, 0);
    set_loads();
    env.wait_cycles(3 * Window);
    progress($sformatf("%s: PEAK_LIMIT 0 on domains 6 and 7", what));
    wr(dom_addr(6, DomPeakLimit), 0);
    wr(dom_addr(7, DomPeakLimit), 0);
    env.wait_cycles($urandom_range(2, 5) * Window);
    wr(dom_addr(6, DomPeakLimit), 16'hFFFF);
    wr(dom_addr(7, DomPeakLimit), 16'hFFFF);
    env.wait_cycles(3 * Window);
  endtask

  // Droop limit of 0 for every core at level 0, for a span
  task automatic zero_level0(int unsigned k);
    string what = $sformatf("level-0 round %0d", k);
    int unsigned span;
    case (k % 3)
      0: span = $urandom_range(1, 3);
      1: span = $urandom_range(10, 120);
      default: span = $urandom_range(300, 900);
    endcase
    new_settings(what, $urandom_range(0, 15));
    set_loads();
    env.wait_cycles($urandom_range(2, 4) * Window + $urandom_range(0, Window - 1));
    progress($sformatf("%s: droop_disp[0] of 0 for %0d cycles", what, span));
    wr(RegDroopDisp, 32'h48C0);
    if (span > 100) wr(RegDispatchLevels, 32'h0, AxiSlverr);
    env.wait_cycles(span);
    wr(RegDroopDisp, 32'h48CF);
    env.wait_cycles(3 * Window);
  endtask

  // Level-3 droops at a limit of 0 on single idle cores
  task automatic zero_droops(int unsigned k);
    string what = $sformatf("droop round %0d", k);
    new_settings(what, $urandom_range(0, 15));
    set_loads();
    wr(RegDroopDisp, 32'h08CF);
    env.wait_cycles(2 * Window);
    progress($sformatf("%s: level-3 droops with droop_disp[3] of 0", what));
    for (int n = 0; n < 12; n++) begin
      int unsigned c = $urandom_range(0, MaxCores - 1);
      force_core(c, count_for_level(3));
      env.wait_cycles($urandom_range(1, 250));
      force_core(c, 63);
      env.wait_cycles($urandom_range(50, 300));
    end
    env.wait_cycles(3 * Window);
    wr(RegDroopDisp, 32'h48CF);
  endtask

  virtual task run();
    int unsigned rounds = 6;
    void'($value$plusargs("ROUNDS=%d", rounds));
    progress("reset, event 0 carries the dynamic power, leakage 64 everywhere, idle threshold 0.5 W");
    droop_start();
    wr(weight_addr(0), 1024);
    wr(RegWeightShift, 10);
    for (int v = 0; v < int'(LeakVPoints); v++)
      for (int t = 0; t < int'(LeakTPoints); t++) wr(leak_addr(v, t), 64);
    wr(RegIdleThr, 512);
    program_droop(40);
    wr(RegCtrl, 32'h1);
    wr(RegMode, 32'h110);

    // Stretch action until the first boundary: the slow target is the only limit
    for (int k = 0; k < int'(rounds) / 2; k++) zero_throttle(k);
    progress("waiting for the throttle action at the first boundary");
    while (env.vif.cycle < env.release_cycle + Period + 100) env.wait_cycles(100);
    for (int k = 0; k < int'(rounds); k++) begin
      zero_level0(k);
      if (k % 2 == 1) zero_droops(k);
      if (k % 3 == 2) zero_throttle(k);
    end
    env.flush();

    progress($sformatf("%0d records with a limit of 0 in the window, %0d of them took an idle core out of idle (%0d at a slow target of 0)",
                       ic.zero_records, ic.zero_exits, ic.zero_target_exits));
    progress($sformatf("ramp model: %0d wake requests, %0d grants, %0d blocked core-cycles, %0d droop-limited core-cycles",
                       ramp.wake_requests, ramp.grants, ramp.blocked, ramp.droop_limited));
    check(ic.zero_records >= 60 && ic.zero_exits >= 30, $sformatf("only %0d zero-limit records, %0d idle exits",
                                                                 ic.zero_records, ic.zero_exits));
    check(ic.zero_target_exits >= 5, $sformatf("only %0d idle exits at a slow target of 0", ic.zero_target_exits));
    check(ramp.grants >= 30 && ramp.blocked >= 50, $sformatf("wake stagger reached too little: %0d grants, %0d blocked",
                                                         ramp.grants, ramp.blocked));
    check(lim.rail_sets > 0, "peak throttle never set");
    span_report();
  endtask
endclass
