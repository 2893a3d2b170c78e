// Prediction enabled and disabled at period boundaries in the middle of load steps

`include "ind_pred_common.svh"

class ind_pred_enable extends ind_pred_base;
  function new(kpc_env env);
    super.new(env, "ind_pred_enable");
  endfunction

  // Step a domain so that its rise is over the threshold across boundary b
  task automatic step_across(longint unsigned b, bit enable, int unsigned k);
    int unsigned d = $urandom_range(0, 5);
    int unsigned offset = enable ? $urandom_range(0, 30) : $urandom_range(12, 40);
    int unsigned rise = $urandom_range(0, 12);
    wait_until(b - 200);
    wr(RegMode, mode_word(enable));
    wait_until(b - offset);
    load_step(4 * d, 4 * d + 3, $urandom_range(0, 2), $urandom_range(13, 15), rise);
    progress($sformatf("boundary %0d at cycle %0d: prediction %s, domain %0d stepped %0d cycles before over %0d cycles",
                       k, b, enable ? string'("enabled") : string'("disabled"), d, offset, rise));
    wait_until(b + 400);
    load_step(4 * d, 4 * d + 3, env.core[4*d].demand, 2, $urandom_range(0, 30));
    env.wait_cycles(300);
    pred_progress($sformatf("boundary %0d", k));
  endtask

  virtual task run();
    int unsigned rounds = 6;
    longint unsigned b;
    void'($value$plusargs("ROUNDS=%d", rounds));
    ramp_interval = 8;
    pred_setup(1'b0, 1'b0, 2, 28, 31);
    b = next_boundary(env.vif.cycle + 300);

    // Alternate: enable at a boundary while a rise is over, then disable while a level is held
    for (int k = 0; k < int'(rounds); k++) begin
      step_across(b, k % 2 == 0, k);
      b = next_boundary(env.vif.cycle + 300);
    end

    env.flush();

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
