// Budget guard cycle model

`ifndef IND_PI_GUARD_SVH
`define IND_PI_GUARD_SVH
`include "pwr_review_common.svh"

class ind_pi_guard extends pwr_review_base;
  localparam int unsigned CapTop = 15;
  localparam int unsigned CapBottom = 1;

  int unsigned cap_model[MaxCores];
  bit model_on = 1'b0;

  // Figures
  longint unsigned cycles_checked = 0;
  int unsigned windows = 0;
  int unsigned steps_down = 0;
  int unsigned steps_up = 0;
  int unsigned at_bottom = 0;
  int unsigned margin_holds = 0;
  int unsigned enable_drops = 0;
  int unsigned errors_reported = 0;
  bit guard_en_last = 1'b0;
  longint unsigned busy_from = 0;
  longint unsigned busy_to = 0;
  int unsigned busy_updates = 0;

  function new(kpc_env env);
    super.new(env, "ind_pi_guard");
  endfunction

  function void fail(string msg);
    errors_reported++;
    if (errors_reported <= 20) error(msg);
    else errors++;
  endfunction

  // Check caps and busy
  virtual function void on_cycle(longint unsigned t);
    if (!model_on) return;
    cycles_checked++;

    // Check PI busy
    if (p.pi_busy != (busy_to != 0 && t >= busy_from && t <= busy_to))
      fail($sformatf("cycle %0d: PI busy %0d, expected high from cycle %0d to %0d", t, p.pi_busy, busy_from, busy_to));
    if (p.alloc_done) begin
      busy_from = t + 1;
      busy_to   = t + MaxCores + 10 * MaxParts + 2;
      busy_updates++;
    end
    foreach (cap_model[c]) begin
      if (p.guard_cap[c] != disp_t'(cap_model[c])) begin
        fail($sformatf("cycle %0d: core %0d guard cap %0d, expected %0d", t, c, p.guard_cap[c], cap_model[c]));
        cap_model[c] = p.guard_cap[c];
      end
    end
    if (!p.glob.guard_en) begin
      if (guard_en_last) enable_drops++;
      foreach (cap_model[c]) cap_model[c] = CapTop;
    end else if (p.tick.window) begin
      windows++;
      foreach (cap_model[c]) begin
        longint e = p.core_est[c];
        longint b = p.pi_core_budget[c];
        longint m = p.glob.guard_margin;
        if (e > b + m) begin
          if (cap_model[c] > CapBottom) begin
            cap_model[c]--;
            steps_down++;
          end else at_bottom++;
        end else if (e < b) begin
          if (cap_model[c] < CapTop) begin
            cap_model[c]++;
            steps_up++;
          end
        end else if (e > b) margin_holds++;
      end
    end
    guard_en_last = p.glob.guard_en;
  endfunction

  // Draw random loads
  function void random_loads(real limit_w);
    foreach (env.core[c]) begin
      real share = limit_w / real'(MaxCores);
      set_direct(c, c, share * real'($urandom_range(0, 250)) / 100.0);
    end
  endfunction

  virtual task run();
    real limit_w = 96.0;
    progress("reset, 200-cycle windows and 20-window periods, four partitions of 8 cores");
    foreach (cap_model[c]) cap_model[c] = CapTop;
    pwr_start();
    model_on = 1'b1;
    review_timebase(20);
    direct_weights();
    for (int c = 0; c < int'(MaxCores); c++) if (c / 8 != 0) pwr_wr(core_map_addr(c), c / 8);
    pwr_wr(RegMode, 32'h0000_0400);
    pwr_wr(RegSocketLimit, 32'(longint'(limit_w * 1024.0)));
    for (int q = 0; q < 4; q++) set_part(q, 40.0, 8.0 * real'(q), -1.0, q + 1);
    pwr_wr(RegKp, 0);
    pwr_wr(RegKi, 20);
    pwr_wr(RegGainShift, 8);
    pwr_wr(RegGuardMargin, 32'h100);
    random_loads(limit_w);
    set_ctrl(1'b1, 1'b1, 1'b1);
    wait_timebase();

    for (int unsigned k = 0; k < 16; k++) begin
      int unsigned margin;
      case ($urandom_range(
          0, 5
      ))
        0: margin = 0;
        1: margin = 16'hFFFF;
        default: margin = $urandom_range(0, 2048);
      endcase
      pwr_wr(RegGuardMargin, margin);
      random_loads(limit_w);
      // Drop the guard briefly
      if (k % 4 == 2) begin
        set_ctrl(1'b1, 1'b1, 1'b0);
        env.wait_cycles($urandom_range(100, 1500));
        set_ctrl(1'b1, 1'b1, 1'b1);
      end
      wait_publish();
      progress($sformatf(
               "period %0d, margin %0d: %0d windows, %0d steps down, %0d up, %0d at the bottom, %0d inside the margin",
               k + 1,
               margin,
               windows,
               steps_down,
               steps_up,
               at_bottom,
               margin_holds
               ));
    end
    model_on = 1'b0;
    progress($sformatf(
             "%0d cycles of 32 caps and PI busy checked, %0d guard disables, %0d updates",
             cycles_checked,
             enable_drops,
             busy_updates
             ));
    if (errors_reported > 20) progress($sformatf("%0d mismatches in all, the first 20 reported", errors_reported));
    check(steps_down > 100 && steps_up > 100 && at_bottom > 0 && margin_holds > 0 && enable_drops >= 3,
          "guard cases not reached: steps down and up, the bottom, the margin band and a disable");
    pwr_summary();
  endtask
endclass

`endif
