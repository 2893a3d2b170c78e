// Prediction limit beside a peak throttle and forced guard caps, with paced releases

`include "ind_pred_common.svh"

// Probe records with the guard caps that the test forces at the ramp limiter input
class ind_guard_capture extends ind_capture;
  typedef struct {
    bit    forced;
    disp_t cap[MaxCores];
  } forced_t;
  forced_t forced[longint unsigned];

  function new(kpc_env env);
    super.new(env);
  endfunction

  task automatic run_forced();
    forever begin
      virtual kpc_ind_guard_force_if g = kpc_ind_force_pkg::guard_force;
      forced_t f;
      @(posedge env.vif.clk);
      f.forced = (g != null && g.en === 1'b1);
      foreach (f.cap[c]) f.cap[c] = f.forced ? g.cap[c] : disp_t'(15);
      forced[env.vif.cycle] = f;
      if (env.vif.cycle >= 4096 && forced.exists(env.vif.cycle - 4096)) forced.delete(env.vif.cycle - 4096);
    end
  endtask

  virtual function ind_probe_t take(longint unsigned cycle);
    ind_probe_t r = super.take(cycle);
    if (r.valid && forced.exists(cycle) && forced[cycle].forced)
      foreach (r.guard_cap[c]) r.guard_cap[c] = forced[cycle].cap[c];
    return r;
  endfunction
endclass

class ind_pred_caps extends ind_pred_base;
  localparam int unsigned Throttle = 11;

  ind_guard_capture gcap;
  bit running = 1'b0;
  int unsigned cap_rounds = 0, throttle_changes = 0, steps = 0;

  function new(kpc_env env);
    super.new(env, "ind_pred_caps");
    gcap = new(env);
    cap = gcap;
    ramp.cap = gcap;
  endfunction

  // Guard caps on random cores of domains 0 to 3, between 6 and 15, changed at random times
  task automatic guard_gen();
    virtual kpc_ind_guard_force_if g = kpc_ind_force_pkg::guard_force;
    if (g == null) begin
      error("guard cap force not bound");
      return;
    end
    while (running) begin
      disp_t caps[MaxCores];
      foreach (caps[c]) caps[c] = (c < 16 && $urandom_range(0, 1) == 0) ? disp_t'($urandom_range(6, 14)) : disp_t'(15);
      @(negedge env.vif.clk);
      foreach (caps[c]) g.cap[c] = caps[c];
      g.en = 1'b1;
      cap_rounds++;
      env.wait_cycles($urandom_range(30, 400));
    end
    @(negedge env.vif.clk);
    g.en = 1'b0;
    g.cap = '1;
  endtask

  // Peak throttle of domains 0 and 1 on and off through their peak limits
  task automatic throttle_gen();
    while (running) begin
      int unsigned d = $urandom_range(0, 1);
      bit on = $urandom_range(0, 1);
      wr(dom_addr(d, DomPeakLimit), on ? 0 : 32'h0000_FFFF);
      throttle_changes++;
      env.wait_cycles($urandom_range(200, 900));
    end
    wr(dom_addr(0, DomPeakLimit), 32'h0000_FFFF);
    wr(dom_addr(1, DomPeakLimit), 32'h0000_FFFF);
  endtask

  // Load steps on domains 0 to 3 and a free domain 4
  task automatic step_gen();
    while (running) begin
      int unsigned d = $urandom_range(0, 4);
      int unsigned first = 4 * d;
      int unsigned last = first + $urandom_range(1, 3);
      load_step(first, last, $urandom_range(0, 3), $urandom_range(12, 15), $urandom_range(0, 16));
      steps++;
      env.wait_cycles($urandom_range(60, 300));
      load_step(first, last, env.core[first].demand, $urandom_range(0, 3), $urandom_range(0, 16));
      env.wait_cycles($urandom_range(100, 300));
    end
  endtask

  virtual task run();
    int unsigned span = 16000;
    void'($value$plusargs("SPAN=%d", span));
    ramp_interval = 5;
    fork
      gcap.run_forced();
    join_none
    pred_setup(1'b0, 1'b1, 2, 24, 31);

    // Power estimates above 0 hold the rail flag of a domain whose peak limit is 0
    for (int e = 0; e < NumEventsFixed; e++) wr(weight_addr(e), 1024);
    wr(RegWeightShift, 10);
    wr(RegDispatchLevels, (Throttle << 8) | 4);
    wr(RegPredDisp, 32'h0000_079C);
    for (int d = 0; d < 5; d++) wr(dom_addr(d, DomPred), pred_word($urandom_range(30, 120), 60, $urandom_range(1, 3)));
    progress($sformatf("throttle level %0d, prediction limits 12 9 7, guard caps 6 to 14 forced on cores 0 to 15",
                       Throttle));

    running = 1'b1;
    fork
      guard_gen();
      throttle_gen();
      step_gen();
      begin
        for (int n = 0; n < int'(span) / 2000; n++) begin
          env.wait_cycles(2000);
          pred_progress($sformatf("%0d cycles", 2000 * (n + 1)));
        end
        running = 1'b0;
      end
    join
    env.wait_cycles(1000);
    env.flush();

    progress($sformatf("%0d guard cap rounds, %0d peak limit writes, %0d steps", cap_rounds, throttle_changes, steps));
    progress($sformatf("prediction limit beside a peak throttle only %0d, a guard cap only %0d, both %0d core-cycles",
                       ramp.pred_with_peak, ramp.pred_with_guard, ramp.pred_with_both));
    progress($sformatf("prediction limit below the other slow limits %0d, above them %0d core-cycles; %0d paced release steps",
                       ramp.pred_below_others, ramp.pred_above_others, ramp.pred_steps_up));
    check(ramp.throttled > 0, "no peak throttle reached the ramp limiter");
    check(ramp.pred_with_peak > 0 && ramp.pred_with_guard > 0 && ramp.pred_with_both > 0, $sformatf(
          "prediction limit beside a throttle %0d, a guard cap %0d, both %0d core-cycles", ramp.pred_with_peak,
          ramp.pred_with_guard, ramp.pred_with_both));
    check(ramp.pred_below_others > 0 && ramp.pred_above_others > 0, $sformatf(
          "prediction limit below the other limits %0d, above them %0d core-cycles", ramp.pred_below_others,
          ramp.pred_above_others));
    check(ramp.pred_steps_up > 0 && ramp.pred_ramping > 0, $sformatf("%0d paced release steps, %0d paced core-cycles",
                                                                     ramp.pred_steps_up, ramp.pred_ramping));
    pred_final(10, 200);
  endtask
endclass
