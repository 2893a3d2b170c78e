// Block reset while prediction holds a limit, and accesses from the first cycle after it

`include "ind_pred_common.svh"

class ind_pred_reset extends ind_pred_base;
  int unsigned limited_at_reset = 0;
  int unsigned async_checks = 0;

  function new(kpc_env env);
    super.new(env, "ind_pred_reset");
  endfunction

  // Wait for a prediction limit on domain 0, then assert the pin between edges
  task automatic reset_mid_episode(int unsigned cycles);
    int unsigned offset = $urandom_range(100, 2400);
    int unsigned n = 0;
    bit low = 1'b0;
    load_step(0, 3, 1, 15, 0);
    load_step(8, 9, 0, 15, 4);
    while (!low && n < 200) begin
      env.wait_cycles(1);
      n++;
      for (int c = 0; c < 4; c++) if (env.vif.core_out[c].dispatch < 15) low = 1'b1;
    end
    check(low, "no prediction limit on domain 0 within 200 cycles of the step");
    env.wait_cycles($urandom_range(0, 30));
    @(negedge env.vif.clk);
    #(offset);
    foreach (env.vif.core_out[c]) if (env.vif.core_out[c].dispatch != 4'd15) limited_at_reset++;
    env.vif.rst_n = 1'b0;
    env.resets++;
    env.axi.epoch++;
    env.axi.bus_idle();
    env.vf_mon.block_reset();
    #1;
    foreach (env.vif.core_out[c]) begin
      async_checks++;
      check(env.vif.core_out[c].dispatch == disp_t'(KpcDefaultCfg.DispatchReset),
            $sformatf("core %0d dispatch %0d 1 ps after the reset pin fell", c, env.vif.core_out[c].dispatch));
    end
    progress($sformatf("reset pin low %0d ps after a falling edge for %0d cycles, %0d cores limited, limit seen %0d cycles after the step",
                       offset, cycles, limited_at_reset, n));
    repeat (cycles) @(negedge env.vif.clk);
    env.vif.rst_n = 1'b1;
  endtask

  // Prediction settings and reads from the first cycle after release
  task automatic first_cycle_access(int unsigned resets_before);
    axi_status_e wst, rst;
    logic [31:0] v;
    int unsigned delay_max = env.axi.valid_delay_max;
    while (env.resets == resets_before) @(env.sampled);
    @(env.sampled);
    while (env.released_cycles < env.rst_sync_stages) @(env.sampled);
    env.axi.valid_delay_max = 0;
    fork
      env.axi.write(dom_addr(0, DomPred), pred_word(40, 30, 3), wst, 4'hF, RequesterMgmt, 2);
      env.axi.read(RegPredShift, v, rst);
    join
    read_pred_counter(CntPredDom, "array clear");
    read_pred_counter(CntPredEvt, "array clear");
    env.axi.valid_delay_max = delay_max;
    check(wst == AxiOkay && rst == AxiOkay, $sformatf("first accesses after release: write %s, read %s",
                                                      env.axi.status_name(wst), env.axi.status_name(rst)));
    check(v == 32'h0502, $sformatf("PRED_SHIFT read 0x%08h right after reset, expected 0x502", v));
    check(env.axi.last_write.hs_cycle > env.release_cycle && env.axi.last_read.hs_cycle > env.release_cycle,
          $sformatf("handshake in the first cycle after release %0d (write %0d, read %0d)", env.release_cycle,
                    env.axi.last_write.hs_cycle, env.axi.last_read.hs_cycle));
    progress($sformatf("first cycle after release %0d: write handshake %0d, read handshake %0d",
                       env.release_cycle, env.axi.last_write.hs_cycle, env.axi.last_read.hs_cycle));
  endtask

  virtual task run();
    pred_setup(1'b0, 1'b1, 2, 24, 27);
    wr(dom_addr(0, DomPred), pred_word(200, 78, 2));

    // Episodes before the reset
    for (int k = 0; k < 3; k++) begin
      load_step(4, 7, 1, 15, 10 * k);
      env.wait_cycles(300);
      load_step(4, 7, 15, 1, 0);
      env.wait_cycles(400);
    end
    pred_progress("before the reset");
    read_pred_counters("before the reset");
    env.flush();
    check(pc.nonzero_reads >= 2, $sformatf("only %0d prediction counters non-zero before the reset", pc.nonzero_reads));

    fork
      reset_mid_episode($urandom_range(1, 6));
      first_cycle_access(env.resets);
    join

    // Settings again, prediction pending for the first boundary after this release
    first_boundary = env.release_cycle + 39999;
    wr(RegIdleThr, 0);
    wr(RegRampInterval, 0);
    wr(RegStaggerInterval, 0);
    wr(RegPredShift, 32'h0405, AxiSlverr);
    rd_check(RegPredShift, 32'h0502, "PRED_SHIFT after a refused pair right after reset");
    rd_check(dom_addr(1, DomPred), 32'h204E_0040, "domain 1 PRED after reset");
    rd_check(RegMode, 32'h100, "MODE after reset");
    short_timebase(200, 20);
    wr(RegMode, mode_word(1'b1));
    load_step(0, 7, 15, 2, 0);
    env.wait_cycles(600);
    pred_progress("after the reset, prediction disabled");
    check(pm.level_cycles > 0, "no level held before the reset");
    wait_until(first_boundary + 2);

    // Episodes after the first boundary, domain 0 entering at level 3
    for (int k = 0; k < 4; k++) begin
      int unsigned d = k % 2 == 0 ? 0 : $urandom_range(1, 5);
      load_step(4 * d, 4 * d + 3, 1, 15, 5 * k);
      env.wait_cycles(300);
      load_step(4 * d, 4 * d + 3, 15, 1, 0);
      env.wait_cycles(500);
      pred_progress($sformatf("after the reset, round %0d", k));
    end
    env.flush();
    progress($sformatf("%0d pins checked 1 ps after the pin fell, %0d releases seen by the prediction model",
                       async_checks, pm.releases));
    check(limited_at_reset > 0, "no core was limited when the reset came");
    check(pc.clear_reads >= 2, $sformatf("%0d prediction counter reads in the array clear, expected 2", pc.clear_reads));
    check(pm.releases == 2, $sformatf("%0d releases seen by the prediction model, expected 2", pm.releases));
    check(pm.max_level == 3, $sformatf("highest level %0d, expected 3 from the entry written after reset",
                                       pm.max_level));
    pred_final(6, 200);
  endtask
endclass
