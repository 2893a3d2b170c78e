// Budget guard at its floor and a guard cap of 0 at the ramp limiter

`ifndef IND_GUARD_ZERO_SVH
`define IND_GUARD_ZERO_SVH
`include "ind_pi_model.svh"
`include "ind_ramp_model.svh"

class ind_guard_zero extends ind_pi_base;
  ind_forced_capture ramp_cap;
  ind_ramp_model ramp;
  real load_w[MaxCores];

  // Figures of the forced phase
  int unsigned forced_rounds = 0;
  longint unsigned forced_zero_core_cycles = 0;

  function new(kpc_env env);
    super.new(env, "ind_guard_zero");
    ramp_cap = new(env, pi_cap);
    ramp = new(ramp_cap, null);
    env.add_ref_model(ramp);
  endfunction

  // Partition loads around their base, drawn again every window
  function void draw_loads(int unsigned spread_pct);
    foreach (env.core[c]) begin
      real f = 1.0 + real'($urandom_range(0, 2 * spread_pct)) / 100.0 - real'(spread_pct) / 100.0;
      set_direct(c, c, load_w[c] * f);
    end
  endfunction

  task automatic windows(int unsigned n, int unsigned spread_pct);
    repeat (n) begin
      draw_loads(spread_pct);
      env.wait_cycles(200);
    end
  endtask

  // Natural phase: budgets of 0 and margins down to 0
  task automatic natural_phase(int unsigned periods, bit random_margin);
    for (int unsigned k = 0; k < periods; k++) begin
      int unsigned margin = 0;
      if (random_margin) begin
        case ($urandom_range(
            0, 3
        ))
          0: margin = 0;
          1: margin = 16'hFFFF;
          default: margin = $urandom_range(1, 1024);
        endcase
      end
      pwr_wr(RegGuardMargin, margin);
      windows(20, 40);
      progress($sformatf(
               "period with margin %0d: %0d guard windows, %0d steps at the floor, %0d of them with a budget of 0, %0d held updates",
               margin,
               model.windows,
               model.guard_bottom,
               model.guard_zero_budget_bottom,
               model.guard_hold_updates
               ));
    end
  endtask

  // Forced phase: guard caps at the ramp limiter input, 0 most of the time
  task automatic forced_phase(int unsigned rounds);
    virtual kpc_ind_guard_force_if g = kpc_ind_force_pkg::guard_force;
    int unsigned intervals[5] = '{0, 1, 3, 12, 40};
    if (g == null) begin
      error("guard cap force not bound");
      return;
    end
    for (int unsigned k = 0; k < rounds; k++) begin
      disp_t caps[MaxCores];
      int unsigned ri = intervals[$urandom_range(0, 4)];
      int unsigned hold = $urandom_range(60, 700);
      int unsigned zeros = 0;
      pwr_wr(RegRampInterval, ri);
      foreach (caps[c]) begin
        int unsigned pick = $urandom_range(0, 9);
        if (pick < 5) caps[c] = 0;
        else if (pick < 6) caps[c] = 1;
        else if (pick < 7) caps[c] = disp_t'($urandom_range(2, 14));
        else caps[c] = 15;
        if (caps[c] == 0) zeros++;
      end
      @(negedge env.vif.clk);
      foreach (caps[c]) g.cap[c] = caps[c];
      g.en = 1'b1;
      repeat (hold) begin
        @(posedge env.vif.clk);
        forced_zero_core_cycles += zeros;
      end
      @(negedge env.vif.clk);
      g.en  = 1'b0;
      g.cap = '1;
      env.wait_cycles($urandom_range(20, 400));
      forced_rounds++;
      if (k % 4 == 3)
        progress($sformatf(
                 "forced round %0d: ramp interval %0d, %0d cores at cap 0 for %0d cycles, %0d ramp errors so far",
                 k + 1,
                 ri,
                 zeros,
                 hold,
                 ramp.errors
                 ));
    end
  endtask

  virtual task run();
    real limit_w = 96.0;
    fork
      ramp_cap.run();
    join_none
    progress("reset; 200-cycle windows, 20-window periods, three partitions in use and 8 cores outside them");
    ind_pi_start();
    review_timebase(20);
    direct_weights();
    pwr_wr(RegHeadroom, 0);
    pwr_wr(RegMode, 32'h0000_0300);
    for (int c = 8; c < int'(MaxCores); c++) pwr_wr(core_map_addr(c), (c < 16) ? 1 : ((c < 24) ? 2 : 5));
    pwr_wr(RegSocketLimit, 32'(longint'(limit_w * 1024.0)));
    set_part(0, 30.0, 4.0, -1.0, 1);
    set_part(1, 0.0, 0.0, -1.0, 1);
    set_part(2, 20.0, 4.0, -1.0, 2);
    pwr_wr(RegKp, 64);
    pwr_wr(RegKi, 256);
    pwr_wr(RegGainShift, 8);
    pwr_wr(RegGuardMargin, 0);
    foreach (load_w[c]) begin
      if (c < 8) load_w[c] = 3.0;
      else if (c < 16) load_w[c] = 1.5;
      else if (c < 24) load_w[c] = 2.0;
      else load_w[c] = 1.0;
    end
    draw_loads(0);
    set_ctrl(1'b1, 1'b0, 1'b1);
    wait_timebase();

    progress("partition 1 demands 0 and cores 24 to 31 sit outside the partitions, so their budgets are 0");
    natural_phase(6, 1'b0);
    progress("random margins, 0 and 65535 included");
    natural_phase(4, 1'b1);

    progress("guard off, caps forced at the ramp limiter input");
    set_ctrl(1'b1, 1'b0, 1'b0);
    env.wait_cycles(50);
    forced_phase(24);
    pwr_wr(RegRampInterval, 100);

    progress("guard on again, the PI caps follow the model from 15");
    set_ctrl(1'b1, 1'b0, 1'b1);
    natural_phase(3, 1'b0);
    env.flush();

    progress($sformatf(
             "PI model: %0d cycles, %0d updates, %0d guard windows, %0d steps at the floor (%0d with budget 0), %0d updates held by a guarded core with a positive error",
             model.cycles,
             model.updates,
             model.windows,
             model.guard_bottom,
             model.guard_zero_budget_bottom,
             model.guard_hold_updates
             ));
    progress($sformatf(
             "ramp model: %0d cycles of 32 pins, %0d core-cycles with a guard cap of 0 at the ramp limiter, %0d forced rounds",
             ramp.cycles,
             ramp.zero_cap,
             forced_rounds
             ));
    check(model.guard_zero_budget_bottom >= 100, $sformatf(
          "budget 0 at the floor reached %0d times", model.guard_zero_budget_bottom));
    check(model.guard_hold_updates >= 1, "no update held by a guarded core with a positive error");
    check(ramp.zero_cap >= 5000 && forced_rounds == 24, $sformatf(
          "only %0d core-cycles with a cap of 0 at the ramp limiter", ramp.zero_cap));
    check(model.updates >= 10 && model.stimulus_errors == 0 && model.ambiguous_holds == 0, $sformatf(
          "%0d updates, %0d stimulus errors, %0d ambiguous holds",
          model.updates,
          model.stimulus_errors,
          model.ambiguous_holds
          ));
    pwr_summary();
  endtask
endclass

`endif
