// Block reset during active droops, and droops and accesses from the first cycle after it

`include "ind_droop_common.svh"

class ind_reset_droop extends ind_droop_base;
  localparam int unsigned Period = 40000;

  bit running = 1'b0;
  int unsigned async_checks = 0;
  int unsigned stretched_at_reset = 0, limited_at_reset = 0, throttled_at_reset = 0;
  int unsigned pulses = 0;
  int unsigned first_cycle_accesses = 0;

  function new(kpc_env env);
    super.new(env, "ind_reset_droop");
  endfunction

  // Droops on random cores until stopped, across resets
  task automatic droop_gen();
    while (running) begin
      int unsigned c = $urandom_range(0, MaxCores - 1);
      force_core(c, ($urandom_range(0, 4) == 0) ? random_count() : count_for_level($urandom_range(1, 3)));
      env.wait_cycles($urandom_range(1, 200));
      force_core(c, 63);
      env.wait_cycles($urandom_range(0, 60));
    end
  endtask

  // Assert the pin between edges, check the pins before the next edge, hold it and release at a negedge
  task automatic reset_mid_droop(int unsigned cycles, bit pulse, string what);
    int unsigned st = 0, lim = 0;
    int unsigned offset = ($urandom_range(0, 1) == 0) ? $urandom_range(50, 1200) : $urandom_range(1300, 2400);
    if (pulse) begin
      offset = $urandom_range(1300, 2400);
      cycles = 1;
    end
    @(negedge env.vif.clk);
    #(offset);
    foreach (env.vif.core_out[c]) begin
      if (env.vif.core_out[c].stretch != 0) st++;
      if (env.vif.core_out[c].dispatch != 4'd15) lim++;
    end
    env.vif.rst_n = 1'b0;
    env.resets++;
    env.axi.epoch++;
    env.axi.bus_idle();
    env.vf_mon.block_reset();
    #1;
    foreach (env.vif.core_out[c]) begin
      async_checks++;
      check(env.vif.core_out[c].stretch == 0 && env.vif.core_out[c].dispatch == disp_t'(KpcDefaultCfg.DispatchReset),
            $sformatf("%s: core %0d stretch %0d dispatch %0d 1 ps after the reset pin fell, expected 0 and %0d", what,
                      c, env.vif.core_out[c].stretch, env.vif.core_out[c].dispatch, KpcDefaultCfg.DispatchReset));
    end
    stretched_at_reset += st;
    limited_at_reset += lim;
    if (offset > 1250 && cycles == 1) pulses++;
    progress($sformatf("%s: reset pin low %0d ps after a falling edge for %0d cycles, %0d cores stretched and %0d limited",
                       what, offset, cycles, st, lim));
    repeat (cycles) @(negedge env.vif.clk);
    env.vif.rst_n = 1'b1;
  endtask

  // From the first cycle after release: droop codes, droop enable, a counter read
  task automatic first_cycle_traffic(int unsigned resets_before);
    axi_status_e wst;
    logic [31:0] v;
    int unsigned delay_max = env.axi.valid_delay_max;
    int unsigned early[$];

    // Last synchronizer cycle sampled: the next negedge drives the first cycle after release
    while (env.resets == resets_before) @(env.sampled);
    @(env.sampled);
    while (env.released_cycles < env.rst_sync_stages) @(env.sampled);
    for (int n = 0; n < 6; n++) begin
      int unsigned c = $urandom_range(0, MaxCores - 1);
      force_core(c, $urandom_range(0, 16));
      early.push_back(c);
    end
    env.axi.valid_delay_max = 0;
    fork
      begin
        env.axi.write(RegCtrl, 32'h1, wst, 4'hF, RequesterMgmt, 2);
        check(wst == AxiOkay, $sformatf("droop enable right after reset: %s", env.axi.status_name(wst)));
      end
      read_counter(CntDroopEvt + early[0], "read from the first cycle after reset");
    join
    env.axi.valid_delay_max = delay_max;
    first_cycle_accesses++;
    check(env.axi.last_write.hs_cycle > env.release_cycle && env.axi.last_read.hs_cycle > env.release_cycle, $sformatf(
          "handshake in the first cycle after release %0d (write %0d, read %0d)", env.release_cycle,
          env.axi.last_write.hs_cycle, env.axi.last_read.hs_cycle));
    progress($sformatf("first cycle after release %0d: write handshake %0d, read handshake %0d, droop codes on %0d cores",
                       env.release_cycle, env.axi.last_write.hs_cycle, env.axi.last_read.hs_cycle, early.size()));
  endtask

  // One round: settings, droops for a while, reset in the middle of them
  task automatic round(int unsigned k, int unsigned action);
    string what = $sformatf("round %0d", k);
    if (k % 2 == 1) program_droop(120);
    if (action != 0) begin
      longint unsigned b = env.release_cycle + Period - 1;
      wr(RegDroopDisp, {16'h0, 4'($urandom_range(0, 4)), 4'($urandom_range(3, 8)), 4'($urandom_range(8, 13)), 4'hF});
      wr(RegMode, 32'h100 | (action << 4));
      progress($sformatf("%s: action %0d from the first boundary at cycle %0d", what, action, b));
      while (env.vif.cycle < b + 100) env.wait_cycles(100);
    end else begin
      env.wait_cycles($urandom_range(300, 3000));
    end
    for (int n = 0; n < 3; n++) read_counter(CntDroopEvt + $urandom_range(0, MaxCores - 1), what);

    // A domain at level 3 and others releasing when the reset comes
    for (int c = 0; c < int'(MaxCores); c++) if ($urandom_range(0, 2) == 0) force_core(c, count_for_level(3));
    env.wait_cycles($urandom_range(5, 40));
    for (int c = 0; c < int'(MaxCores); c++) if ($urandom_range(0, 1) == 0) force_core(c, 63);
    env.wait_cycles($urandom_range(1, 30));
    foreach (env.vif.core_out[c]) if (action != 0 && env.vif.core_out[c].dispatch < 15) throttled_at_reset++;
    fork
      reset_mid_droop($urandom_range(1, 10), k == 2, what);
      first_cycle_traffic(env.resets);
    join
  endtask

  virtual task run();
    int unsigned actions[7] = '{0, 0, 0, 1, 0, 2, 0};
    progress("reset, reset thresholds, droop enabled from the first cycle after release");
    foreach (env.det[c]) env.det[c].force_count = 63;
    fork
      ecap.run();
      cap.run();
    join_none
    t_start = env.vif.cycle;
    base_count = 0;
    fork
      start();
      first_cycle_traffic(env.resets);
    join
    running = 1'b1;
    fork
      droop_gen();
      droop_gen();
    join_none
    foreach (actions[k]) round(k, actions[k]);

    // Normal operation after the last reset
    env.wait_cycles(3000);
    for (int c = 0; c < int'(MaxCores); c++) read_counter(CntDroopEvt + c, "after the last reset");
    running = 1'b0;
    env.wait_cycles(300);
    env.flush();

    progress($sformatf("%0d resets, %0d pins checked 1 ps after the pin fell, %0d stretched and %0d limited cores at the fall (%0d under a droop action), %0d pulses shorter than a cycle",
                       $size(actions), async_checks, stretched_at_reset, limited_at_reset, throttled_at_reset, pulses));
    progress($sformatf("%0d reset-pin checks in %0d releases, %0d cycles checked after release, %0d droop events",
                       dm.reset_checks, dm.releases, dm.cycles, dm.events));
    check(first_cycle_accesses == $size(actions) + 1, "not every release had its first-cycle traffic");
    check(stretched_at_reset >= 20, $sformatf("only %0d stretched cores met a reset", stretched_at_reset));
    check(throttled_at_reset >= 4, $sformatf("only %0d droop-throttled cores met a reset", throttled_at_reset));
    check(dm.releases == $size(actions) + 1, $sformatf("%0d releases seen by the model", dm.releases));
    check(dm.events >= 100, $sformatf("only %0d droop events", dm.events));
    release_report();
    span_report();
  endtask
endclass
