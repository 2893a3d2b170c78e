// Prediction enabled and disabled at period boundaries in the middle of load steps

`include "ind_pred_common.svh"

class ind_pred_enable extends ind_pred_base;
  function new(kpc_env env);
    super.new(env, "ind_pred_enable");
  endfunction

  // Step two domains so that their rises are over the threshold across boundary b. Every two
  // rounds share a droop action, and their entry levels between them give 1, 2 and 3 in it.
  task automatic step_across(longint unsigned b, bit enable, int unsigned k);
    int unsigned d = $urandom_range(0, 5);
    int unsigned other = (d + $urandom_range(1, 5)) % 6;
    int unsigned entry = 1 + k % 3;
    int unsigned other_entry = 1 + (k + 1) % 3;
    int unsigned offset = enable ? $urandom_range(0, 30) : $urandom_range(12, 40);
    int unsigned rise = $urandom_range(0, 12);
    wait_until(b - 200);
    mode_action = (k / 2) % 3;
    wr(dom_addr(d, DomPred), pred_word(64, 78, entry));
    wr(dom_addr(other, DomPred), pred_word(k % 2, 78, other_entry));
    wr(RegMode, mode_word(enable));
    wait_until(b - offset);
    load_step(4 * d, 4 * d + 3, $urandom_range(0, 2), $urandom_range(13, 15), rise);
    load_step(4 * other, 4 * other + 3, $urandom_range(0, 2), $urandom_range(13, 15), rise);
    progress($sformatf("boundary %0d at cycle %0d: prediction %s in action %0d, domains %0d (entry %0d) and %0d (entry %0d, hold %0d) stepped %0d cycles before over %0d cycles",
                       k, b, enable ? string'("enabled") : string'("disabled"), mode_action, d, entry, other,
                       other_entry, k % 2, offset, rise));

    // Level 3 droop on a core of the first domain while its prediction level is held
    wait_until(b + 20);
    env.det[4*d].force_count = count_for_level(3);
    env.wait_cycles(40);
    env.det[4*d].force_count = 63;
    wait_until(b + 400);
    load_step(4 * d, 4 * d + 3, env.core[4*d].demand, 2, $urandom_range(0, 30));
    load_step(4 * other, 4 * other + 3, env.core[4*other].demand, 2, $urandom_range(0, 30));
    env.wait_cycles(300);
    pred_progress($sformatf("boundary %0d", k));
  endtask

  virtual task run();
    int unsigned rounds = 6;
    int unsigned disables_before;
    longint unsigned b;
    void'($value$plusargs("ROUNDS=%d", rounds));
    ramp_interval = 8;
    pred_setup(1'b0, 1'b0, 2, 28, 31);

    // Droop release steps in consecutive cycles (hold time 1, release stagger off) and a droop
    // limit of 0 at level 3, so that in the both action the first dispatch rise meets the second
    // stretch fall. A stretched core uses fewer slots than its limit, so only a limit of 0 is used
    // to the full under stretch.
    for (int d = 0; d < int'(MaxDomains); d++) wr(dom_addr(d, DomHoldTime), 1);
    wr(RegReleaseStagger, 0);
    wr(RegDroopDisp, 32'h0000_08CF);
    b = next_boundary(env.vif.cycle + 300);

    // Alternate: enable at a boundary while a rise is over, then disable while a level is held
    for (int k = 0; k < int'(rounds); k++) begin
      step_across(b, k % 2 == 0, k);
      b = next_boundary(env.vif.cycle + 300);
    end

    // Enabled and disabled again at two boundaries with every domain quiet
    env.flush();
    disables_before = pm.disables;
    for (int k = 0; k < 2; k++) begin
      wait_until(b - 200);
      wr(RegMode, mode_word(k == 0));
      wait_until(b + 100);
      progress($sformatf("boundary at cycle %0d: prediction %s with every domain quiet", b,
                         (k == 0) ? string'("enabled") : string'("disabled")));
      b = next_boundary(env.vif.cycle + 300);
    end
    env.flush();
    check(pm.disables > disables_before, "the quiet disable was not seen by the model");

    progress($sformatf("%0d enables, %0d with a domain over its threshold; %0d disables, %0d with a level held and %0d of those still over",
                       pm.enables, pm.enables_over, pm.disables, pm.disables_held, pm.disables_over));
    check(pm.enables >= rounds / 2 && pm.disables >= rounds / 2,
          $sformatf("%0d enables and %0d disables seen by the model", pm.enables, pm.disables));
    check(pm.enables_over >= 1, "no enable met a domain over its threshold");
    check(pm.disables_held >= 1, "no disable met a domain above level 0");
    check(pm.disabled_over > 0, "no domain was over its threshold while prediction was disabled");
    pred_final(rounds / 2, 100);
  endtask
endclass
