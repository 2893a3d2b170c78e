// Load steps timed from the clock locks of ratio raises and lowerings

`include "ind_pred_common.svh"

class ind_pred_ratio extends ind_pred_base;
  localparam int unsigned Steady = 4;
  localparam int unsigned MaskLength = 40;

  bit running = 1'b0;

  // Steps per direction of the lock, early (inside the mask) or late
  int unsigned up_early = 0, up_late = 0, down_early = 0, down_late = 0;
  int unsigned up_early_entered = 0, up_late_entered = 0, down_early_entered = 0, down_late_entered = 0;
  int unsigned up_end = 0, up_end_entered = 0;  // steps around the end of the mask
  int unsigned locks_up = 0, locks_down = 0, locks_same = 0;

  function new(kpc_env env);
    super.new(env, "ind_pred_ratio");
  endfunction

  // Watch one domain's clock handshake and step its cores a drawn number of cycles after each lock
  task automatic lock_steps(int unsigned d);
    int unsigned ratio = KpcDefaultCfg.BootRatio;
    bit lock_prev = 1'b0;
    while (running) begin
      int unsigned target;
      @(negedge env.vif.clk);
      if (!(env.vif.cg_rsp[d].lock && !lock_prev)) begin
        lock_prev = env.vif.cg_rsp[d].lock;
        continue;
      end
      lock_prev = 1'b1;
      target = env.vif.cg_req[d].ratio;
      if (target == ratio) begin
        locks_same++;
        continue;
      end
      begin
        bit up = target > ratio;
        int unsigned pick = $urandom_range(0, 7);
        int unsigned offset = (pick < 4) ? $urandom_range(0, 12) :
            ((pick < 6) ? $urandom_range(MaskLength - 4, MaskLength + 2) : $urandom_range(MaskLength + 5, MaskLength + 30));
        bit early = offset < 16;
        bit at_end = !early && offset <= MaskLength + 2;
        longint unsigned e0;
        ratio = target;
        if (up) locks_up++;
        else locks_down++;

        // The locked ratio changes in the cycle after the lock is seen, which starts the mask
        env.wait_cycles(1 + offset);
        env.flush();
        e0 = pm.dom_entries[d];
        load_step(4 * d, 4 * d + 3, Steady, 15, 0);
        env.wait_cycles(120);
        load_step(4 * d, 4 * d + 3, 15, Steady, 0);
        env.wait_cycles(20);
        env.flush();
        progress($sformatf("domain %0d locked %s to ratio %0d, step %0d cycles after the ratio changed: %0d entries",
                           d, up ? string'("up") : string'("down"), ratio, offset, pm.dom_entries[d] - e0));
        if (up && early) begin
          up_early++;
          if (pm.dom_entries[d] > e0) up_early_entered++;
        end else if (up && at_end) begin
          up_end++;
          if (pm.dom_entries[d] > e0) up_end_entered++;
        end else if (up) begin
          up_late++;
          if (pm.dom_entries[d] > e0) up_late_entered++;
        end else if (early) begin
          down_early++;
          if (pm.dom_entries[d] > e0) down_early_entered++;
        end else begin
          down_late++;
          if (pm.dom_entries[d] > e0) down_late_entered++;
        end
        lock_prev = env.vif.cg_rsp[d].lock;
      end
    end
  endtask

  virtual task run();
    int unsigned toggles = 10;
    void'($value$plusargs("ROUNDS=%d", toggles));
    foreach (env.vr[d]) begin
      env.vr[d].slew_cycles = 1;
      env.vr[d].ack_delay = 2;
    end
    foreach (env.cg[d]) env.cg[d].lock_cycles = $urandom_range(20, 60);
    pred_setup(1'b0, 1'b1, Steady, 24, 31);
    wr(RegPredMask, MaskLength);

    // Floors above the boot ratio on domains 0 to 2, below it on 3 to 5, at it on 6 and 7
    for (int d = 0; d < int'(MaxDomains); d++) begin
      int unsigned floor = (d < 3) ? 32 : ((d < 6) ? 10 : KpcDefaultCfg.BootRatio);
      wr(dom_addr(d, DomThermRatio), (floor << 8) | 16);
    end
    enable_dvfs(32'h1);
    pred_progress("DVFS running at the boot ratio");

    // PROCHOT raises domains 0 to 2 and lowers 3 to 5, its release does the reverse
    running = 1'b1;
    for (int d = 0; d < 6; d++) begin
      automatic int unsigned dd = d;
      fork
        lock_steps(dd);
      join_none
    end
    for (int k = 0; k < int'(toggles); k++) begin
      env.platform.set_prochot(k % 2 == 0, $urandom_range(100, 2400));
      env.wait_cycles($urandom_range(700, 900));
      pred_progress($sformatf("PROCHOT %s", (k % 2 == 0) ? string'("asserted") : string'("released")));
    end
    running = 1'b0;
    env.wait_cycles(300);
    env.flush();

    progress($sformatf("clock locks: %0d up, %0d down, %0d at the same ratio; mask starts by ratio rises %0d",
                       locks_up, locks_down, locks_same, pm.ratio_starts));
    progress($sformatf("steps after an upward lock: %0d early (%0d entered), %0d at the end of the mask (%0d entered), %0d late (%0d entered)",
                       up_early, up_early_entered, up_end, up_end_entered, up_late, up_late_entered));
    progress($sformatf("steps after a downward lock: %0d early (%0d entered), %0d late (%0d entered)", down_early,
                       down_early_entered, down_late, down_late_entered));
    check(up_early >= 4 && down_early >= 4 && up_end >= 2, $sformatf(
          "only %0d early steps after upward and %0d after downward locks, %0d at the end of the mask", up_early,
          down_early, up_end));
    check(up_early_entered == 0, $sformatf("%0d of %0d steps inside the mask of a ratio rise entered prediction",
                                           up_early_entered, up_early));
    check(down_early_entered == down_early, $sformatf("only %0d of %0d steps after a ratio lowering entered prediction",
                                                      down_early_entered, down_early));
    pred_final(4, 100);
  endtask
endclass
