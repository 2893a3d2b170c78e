// Prediction thresholds at 0 and at their maximum

`include "ind_pred_common.svh"

class ind_pred_thr extends ind_pred_base;
  localparam int unsigned ThrMax = 1023;

  longint unsigned low_pins[MaxDomains];
  bit watching = 1'b0;

  function new(kpc_env env);
    super.new(env, "ind_pred_thr");
  endfunction

  // Core-cycles with a dispatch pin below 15, per domain
  task automatic watch_pins();
    forever begin
      env.wait_cycles(1);
      if (watching) foreach (env.vif.core_out[c]) if (env.vif.core_out[c].dispatch < 15) low_pins[c/4]++;
    end
  endtask

  virtual task run();
    int unsigned rounds = 10;
    longint unsigned quiet_entries;
    void'($value$plusargs("ROUNDS=%d", rounds));
    pred_setup(1'b0, 1'b1, 6);

    // Domains 0 to 3 at threshold 0, domains 4 to 7 at the maximum
    for (int d = 0; d < int'(MaxDomains); d++)
      wr(dom_addr(d, DomPred), pred_word($urandom_range(8, 64), (d < 4) ? 0 : ThrMax, $urandom_range(1, 3)));
    progress("threshold 0 on domains 0 to 3, 1023 on domains 4 to 7");
    fork
      watch_pins();
    join_none
    env.wait_cycles(4);
    watching = 1'b1;

    // Constant demand: the rise stays where the averages settled
    env.wait_cycles(1200);
    env.flush();
    quiet_entries = pm.entries;
    env.wait_cycles(1000);
    env.flush();
    progress($sformatf("%0d entries in 1,000 cycles of constant demand", pm.entries - quiet_entries));

    // Full steps on whole domains, both kinds at once
    for (int k = 0; k < int'(rounds); k++) begin
      int unsigned low = 4 * $urandom_range(0, 3);
      int unsigned high = 16 + 4 * $urandom_range(0, 3);
      int unsigned rise = (k % 2 == 0) ? 0 : $urandom_range(1, 20);
      load_step(low, low + 3, 0, 15, rise);
      load_step(high, high + 3, 0, 15, rise);
      env.wait_cycles($urandom_range(150, 300));
      load_step(low, low + 3, 15, 0, rise);
      load_step(high, high + 3, 15, 0, rise);
      env.wait_cycles($urandom_range(300, 500));
      if (k == rounds / 2) begin
        traffic(0, 3, 1'b1);
        traffic(16, 19, 1'b1);
        progress("steady traffic on domains 0 and 4");
      end
      pred_progress($sformatf("round %0d", k));
    end
    env.wait_cycles(300);
    env.flush();

    progress($sformatf("rise seen from %0d to %0d slots, threshold %0d needs a rise of %0d, above the %0d slots of 4 cores",
                       pm.min_rise, pm.max_rise, ThrMax, ThrMax / 16 + 1, 4 * 15));
    watching = 1'b0;
    progress($sformatf("core-cycles below 15 per domain: %0d %0d %0d %0d | %0d %0d %0d %0d", low_pins[0], low_pins[1],
                       low_pins[2], low_pins[3], low_pins[4], low_pins[5], low_pins[6], low_pins[7]));
    for (int d = 0; d < int'(MaxDomains); d++) begin
      if (d < 4) check(pm.dom_entries[d] > 0 && low_pins[d] > 0, $sformatf("domain %0d at threshold 0: %0d entries, %0d core-cycles below 15",
                                                                          d, pm.dom_entries[d], low_pins[d]));
      else check(low_pins[d] == 0, $sformatf("domain %0d at threshold 1023 limited in %0d core-cycles", d, low_pins[d]));
    end
    pred_final(4, 200);
  endtask
endclass
