// Prediction latency under load steps on the rail

`include "ind_pred_common.svh"

class ind_pred_latency extends ind_pred_base;
  function new(kpc_env env);
    super.new(env, "ind_pred_latency");
  endfunction

  virtual task run();
    int unsigned rises[6] = '{0, 1, 4, 16, 40, 100};
    int unsigned rounds = 12;
    void'($value$plusargs("ROUNDS=%d", rounds));

    // Steady traffic on domains 6 and 7 before the detectors are calibrated, releases paced
    ramp_interval = 4;
    pred_setup(1'b1, 1'b1, 2, 24, 31);
    pred_progress("first boundary passed");

    for (int k = 0; k < int'(rounds); k++) begin
      int unsigned d = $urandom_range(0, 5);
      int unsigned first = 4 * d;
      int unsigned last = first + ((k % 3 == 0) ? 3 : $urandom_range(0, 3));
      int unsigned from = $urandom_range(0, 3);
      int unsigned to = $urandom_range(12, 15);
      int unsigned rise = rises[k%6];
      string what = $sformatf("round %0d: cores %0d to %0d step %0d to %0d over %0d cycles", k, first, last, from,
                              to, rise);
      load_step(first, last, from, to, rise);
      watch_episode(d, 200, what);
      env.wait_cycles($urandom_range(200, 500));
      load_step(first, last, to, from, $urandom_range(0, 40));
      env.wait_cycles($urandom_range(500, 800));
      pred_progress($sformatf("round %0d", k));
    end
    env.wait_cycles(300);
    env.flush();

    progress($sformatf("prediction latency from the sampling edge:%s, max %0d edges (bound %0d)",
                       pm.latency_report(), pm.max_latency, ind_pred_model::LatencyBound));
    progress($sformatf("%0d of %0d steps limited the dispatch pins, %0d before any stretch, %0d cycles of lead summed over those that also stretched",
                       predicted, episodes, warned, warn_sum));
    check(pm.latencies >= rounds / 2, $sformatf("only %0d latencies measured in %0d rounds", pm.latencies, rounds));
    check(pm.max_latency <= ind_pred_model::LatencyBound, $sformatf("max latency %0d edges", pm.max_latency));
    pred_final(rounds / 2, 200);
  endtask
endclass
