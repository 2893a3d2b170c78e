// Droop event and residency counters against the droop model

`include "ind_droop_common.svh"

class ind_droop_count extends ind_droop_base;
  localparam int unsigned Window = 400;
  localparam int unsigned Period = 40000;

  longint unsigned t0;
  longint unsigned end_cycle;
  bit running = 1'b0;
  int unsigned droops = 0;
  int unsigned edge_tries = 0, edge_hits = 0;

  function new(kpc_env env);
    super.new(env, "ind_droop_count");
  endfunction

  // Short and long droops at any count on random cores of a range
  task automatic droop_gen(int unsigned first, int unsigned last);
    while (running) begin
      int unsigned c = $urandom_range(first, last);
      int unsigned kind = $urandom_range(0, 9);
      int unsigned len = (kind < 3) ? $urandom_range(1, 3) : $urandom_range(4, 300);
      force_core(c, (kind == 9) ? random_count() : count_for_level($urandom_range(1, 3)));
      droops++;
      env.wait_cycles(len);
      // Come back during the release now and then
      if (kind == 5) begin
        force_core(c, 63);
        env.wait_cycles($urandom_range(1, 60));
        force_core(c, count_for_level($urandom_range(1, 3)));
        env.wait_cycles($urandom_range(1, 40));
      end
      force_core(c, 63);
      env.wait_cycles($urandom_range(0, 250));
    end
  endtask

  // Whole-domain droops across every period boundary, so that action changes meet held levels
  task automatic boundary_droops();
    for (int n = 1; n <= 3; n++) begin
      longint unsigned b = t0 + longint'(n) * Period - 1;
      int unsigned d = 2 * (n - 1);
      while (env.vif.cycle + 60 < b) env.wait_cycles(10);
      for (int c = 4 * d; c < 4 * d + 4; c++) force_core(c, count_for_level(3));
      while (env.vif.cycle < b + 150) env.wait_cycles(10);
      for (int c = 4 * d; c < 4 * d + 4; c++) force_core(c, 63);
    end
  endtask

  // Counter reads, a share of them in the last old-value or first new-value cycle of an update
  task automatic reader();
    int unsigned reads = 0;
    while (running) begin
      int unsigned pick = $urandom_range(0, 99);
      int unsigned index;
      if (pick < 60) index = CntDroopEvt + $urandom_range(0, MaxCores - 1);
      else if (pick < 75) index = CntStretch + $urandom_range(0, MaxCores - 1);
      else if (pick < 90) index = CntDispLow + $urandom_range(0, MaxCores - 1);
      else index = $urandom_range(112, 127);
      if ($urandom_range(0, 2) == 0 && index < 96) begin
        // Next window strobe and the word's switch-over cycle
        longint unsigned since = env.vif.cycle - t0;
        longint unsigned w = t0 + (since / Window + 1) * Window - 1;
        longint unsigned r = w + 4 + 4 * (index / 4) + $urandom_range(0, 1);
        bit hit;
        edge_tries++;
        read_counter_at(index, r - 2, "edge read", hit);
        if (hit) edge_hits++;
      end else begin
        read_counter(index, "read");
        env.wait_cycles($urandom_range(0, 40));
      end
      reads++;
      if (reads % 500 == 0) progress($sformatf("%0d counter reads, %0d droops so far", reads, droops));
    end
  endtask

  // Hold times and ceilings changed now and then
  task automatic settings();
    while (running) begin
      env.wait_cycles($urandom_range(3000, 9000));
      if (!running) break;
      for (int d = 0; d < int'(MaxDomains); d++) begin
        wr(dom_addr(d, DomHoldTime), $urandom_range(0, 100));
        wr(dom_addr(d, DomPropCeil), $urandom_range(0, 3));
      end
      random_stagger(env.reg_ref.pending(dom_addr($urandom_range(0, MaxDomains - 1), DomHoldTime)));
    end
  endtask

  virtual task run();
    logic [31:0] disp = 32'h48CF;
    progress("reset, counter reads during the array clear");
    droop_start();
    t0 = env.release_cycle;
    for (int n = 0; n < 4; n++) read_counter(CntDroopEvt + $urandom_range(0, MaxCores - 1), "array clear");

    progress("thresholds, hold times and ceilings, idle detection off, droop enabled");
    program_droop();
    wr(RegIdleThr, 0);
    disp[15:12] = $urandom_range(0, 5);
    disp[11:8] = $urandom_range(4, 9);
    wr(RegDroopDisp, disp);
    wr(RegCtrl, 32'h1);

    // Stretch, then throttle, both and stretch again from the boundaries
    end_cycle = t0 + 3 * Period + 8000;
    running = 1'b1;
    fork
      droop_gen(0, 15);
      droop_gen(16, 31);
      reader();
      settings();
      boundary_droops();
      begin
        int unsigned acts[3] = '{1, 2, 0};
        for (int n = 0; n < 3; n++) begin
          longint unsigned b = t0 + longint'(n + 1) * Period - 1;
          while (env.vif.cycle + 6000 < b) env.wait_cycles(100);
          wr(RegMode, 32'h100 | (acts[n] << 4));
          progress($sformatf("action %0d from the boundary at cycle %0d", acts[n], b));
          if (n == 1) begin
            // Droop enable off and on during droops
            env.wait_cycles(2000);
            progress("droop_en cleared for 600 cycles");
            wr(RegCtrl, 32'h0);
            env.wait_cycles(600);
            wr(RegCtrl, 32'h1);
          end
        end
        while (env.vif.cycle < end_cycle) env.wait_cycles(100);
        running = 1'b0;
      end
    join
    foreach (env.det[c]) env.det[c].force_count = 63;
    env.wait_cycles(1000);
    for (int c = 0; c < int'(MaxCores); c++) read_counter(CntDroopEvt + c, "final");
    env.flush();

    progress($sformatf("%0d forced droops, %0d droop events in the model, %0d edge reads aimed, %0d on the cycle",
                       droops, dm.events, edge_tries, edge_hits));
    progress($sformatf("RVALID latency of counter reads:%s", latency_report()));
    check(dm.events >= 500, $sformatf("only %0d droop events", dm.events));
    check(dm.propagated >= 20 && dm.carry_cycles > 0, $sformatf("propagation %0d, carry cycles %0d", dm.propagated,
                                                               dm.carry_cycles));
    check(cm.event_reads >= 300 && cm.nonzero_event_reads >= 200, $sformatf(
          "only %0d droop-event reads (%0d non-zero)", cm.event_reads, cm.nonzero_event_reads));
    check(cm.old_edge_reads >= 10 && cm.new_edge_reads >= 10, $sformatf(
          "switch-over cycles reached %0d (old) and %0d (new) times", cm.old_edge_reads, cm.new_edge_reads));
    check(cm.clear_reads >= 1 && cm.update_reads >= 50 && cm.unused_reads >= 10, $sformatf(
          "%0d reads in the clear, %0d during updates, %0d of unused indices", cm.clear_reads, cm.update_reads,
          cm.unused_reads));
    release_report();
    check(dm.release_steps >= 200 && rc.steps > 0, $sformatf("only %0d release steps in the model, %0d at the pins",
                                                            dm.release_steps, rc.steps));
    span_report();
  endtask
endclass
