// Prediction event and level counters read during episodes

`include "ind_pred_common.svh"

class ind_pred_count extends ind_pred_base;
  localparam int unsigned Window = 200;

  bit running = 1'b0;
  int unsigned reads = 0, edge_tries = 0, edge_hits = 0, steps = 0;

  function new(kpc_env env);
    super.new(env, "ind_pred_count");
  endfunction

  // Load steps on random domains, some short enough to end inside one window
  task automatic step_gen();
    while (running) begin
      int unsigned d = $urandom_range(0, 5);
      int unsigned first = 4 * d;
      int unsigned last = first + $urandom_range(1, 3);
      load_step(first, last, $urandom_range(0, 3), $urandom_range(11, 15), $urandom_range(0, 20));
      steps++;
      env.wait_cycles($urandom_range(20, 250));
      load_step(first, last, env.core[first].demand, $urandom_range(0, 3), $urandom_range(0, 20));
      env.wait_cycles($urandom_range(100, 400));
    end
  endtask

  // Counter reads, a share of them in the last old-value or first new-value cycle of an update
  task automatic reader();
    while (running) begin
      int unsigned index = CntPredEvt + $urandom_range(0, ind_pred_count_model::Count - 1);
      if ($urandom_range(0, 2) == 0) begin
        longint unsigned since = env.vif.cycle - first_boundary;
        longint unsigned w = first_boundary + (since / Window + 1) * Window;
        longint unsigned r = w + 4 + 4 * (index / 4) + $urandom_range(0, 1);
        bit hit;
        edge_tries++;
        read_pred_counter_at(index, r - 2, "edge read", hit);
        if (hit) edge_hits++;
      end else begin
        read_pred_counter(index, "read");
        env.wait_cycles($urandom_range(0, 60));
      end
      reads++;
      if (reads % 200 == 0) progress($sformatf("%0d counter reads, %0d steps so far", reads, steps));
    end
  endtask

  virtual task run();
    int unsigned span = 16000;
    void'($value$plusargs("SPAN=%d", span));
    ramp_interval = 3;
    pred_setup(1'b0, 1'b1, 2, 24, 31);

    // Short holds on some domains, so that one window can hold several events
    for (int d = 0; d < int'(MaxDomains); d++) begin
      int unsigned hold = (d % 3 == 0) ? $urandom_range(0, 4) : $urandom_range(20, 150);
      wr(dom_addr(d, DomPred), pred_word(hold, $urandom_range(30, 90), $urandom_range(1, 3)));
    end
    progress($sformatf("window of %0d cycles from the boundary at cycle %0d, steps and reads for %0d cycles",
                       Window, first_boundary, span));

    running = 1'b1;
    fork
      step_gen();
      reader();
      begin
        env.wait_cycles(span);
        running = 1'b0;
      end
    join
    env.wait_cycles(600);
    read_pred_counters("after the last step");
    env.flush();

    progress($sformatf("%0d reads (%0d edge reads aimed, %0d on the cycle), %0d in the last old-value cycle, %0d in the first new-value cycle",
                       reads, edge_tries, edge_hits, pc.old_edge_reads, pc.new_edge_reads));
    progress($sformatf("model counts: events %0d %0d %0d %0d %0d %0d %0d %0d, level cycles %0d %0d %0d %0d %0d %0d %0d %0d",
                       pc.total(CntPredEvt), pc.total(CntPredEvt + 1), pc.total(CntPredEvt + 2),
                       pc.total(CntPredEvt + 3), pc.total(CntPredEvt + 4), pc.total(CntPredEvt + 5),
                       pc.total(CntPredEvt + 6), pc.total(CntPredEvt + 7), pc.total(CntPredDom),
                       pc.total(CntPredDom + 1), pc.total(CntPredDom + 2), pc.total(CntPredDom + 3),
                       pc.total(CntPredDom + 4), pc.total(CntPredDom + 5), pc.total(CntPredDom + 6),
                       pc.total(CntPredDom + 7)));
    check(pc.event_reads >= 50 && pc.level_reads >= 50, $sformatf("only %0d event and %0d level counter reads",
                                                                pc.event_reads, pc.level_reads));
    check(pc.nonzero_reads >= 50, $sformatf("only %0d non-zero counter reads", pc.nonzero_reads));
    check(pc.old_edge_reads >= 5 && pc.new_edge_reads >= 5, $sformatf(
          "switch-over cycles reached %0d (old) and %0d (new) times", pc.old_edge_reads, pc.new_edge_reads));
    check(pc.update_reads >= 20, $sformatf("only %0d reads during an update", pc.update_reads));
    pred_final(20, 200);
  endtask
endclass
