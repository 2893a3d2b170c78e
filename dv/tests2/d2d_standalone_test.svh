// Two standalone dies in lockstep, one with a noisy sideband

class d2d_standalone_test extends kpc_tb2_test_base;
  longint unsigned compared = 0;
  longint unsigned mismatches = 0;
  longint unsigned tx_valid_cycles = 0;
  bit comparing = 1'b0;

  function new(kpc_tb2_env env);
    super.new(env, "d2d_standalone_test");
  endfunction

  // Write the same register on both dies in the same cycles
  task automatic wr_both(logic [15:0] addr, logic [31:0] data);
    fork
      wr(0, addr, data);
      wr(1, addr, data);
    join
  endtask

  task automatic rd_both(logic [15:0] addr);
    logic [31:0] d0, d1;
    fork
      rd(0, addr, d0);
      rd(1, addr, d1);
    join
    check(d0 == d1, $sformatf("read 0x%04h: die 0 0x%08h, die 1 0x%08h", addr, d0, d1));
  endtask

  // Compare every output pin and the allocator outputs of the two dies
  task automatic compare();
    forever begin
      @(env.sampled);
      if (!comparing) continue;
      compared++;
      for (int unsigned i = 0; i < 2; i++) begin
        checks++;
        if (env.dies[i].vif.d2d_tx_req.valid !== 1'b0) begin
          tx_valid_cycles++;
          error($sformatf("standalone die %0d raised transmit valid in cycle %0d", i, env.cycle));
        end
      end
      checks++;
      if (env.dies[0].vif.core_out !== env.dies[1].vif.core_out || env.dies[0].vif.vr_req !== env.dies[1].vif.vr_req ||
          env.dies[0].vif.cg_req !== env.dies[1].vif.cg_req || env.dies[0].vif.irq !== env.dies[1].vif.irq ||
          env.dies[0].vif.axi_rsp !== env.dies[1].vif.axi_rsp ||
          env.dies[0].probe.part_budget !== env.dies[1].probe.part_budget ||
          env.dies[0].probe.done !== env.dies[1].probe.done) begin
        mismatches++;
        error($sformatf("cycle %0d: the dies differ (dispatch %h / %h, vr %h / %h, cg %h / %h, irq %b / %b, budgets %h / %h)",
                        env.cycle, env.dies[0].vif.core_out[DieCores-1:0], env.dies[1].vif.core_out[DieCores-1:0],
                        env.dies[0].vif.vr_req[DieDomains-1:0], env.dies[1].vif.vr_req[DieDomains-1:0],
                        env.dies[0].vif.cg_req[DieDomains-1:0], env.dies[1].vif.cg_req[DieDomains-1:0],
                        env.dies[0].vif.irq, env.dies[1].vif.irq, env.dies[0].probe.part_budget[DieParts-1:0],
                        env.dies[1].probe.part_budget[DieParts-1:0]));
      end
    end
  endtask

  virtual task run();
    longint unsigned at;
    longint budget;

    // Make the two dies deterministic and alike
    foreach (env.dies[i]) begin
      env.dies[i].axi.valid_delay_max = 0;
      env.dies[i].axi.ready_low_pct = 0;
      env.dies[i].axi.write_order = 2;
      foreach (env.dies[i].det[c]) env.dies[i].det[c].bubble_pct = 0;
      foreach (env.dies[i].core[c]) begin
        env.dies[i].core[c].evt_rate = env.dies[0].core[c].evt_rate;
        env.dies[i].core[c].set_activity(0.25 + 0.1 * real'(c));
      end
    end

    // Die 1 sees random link-up and messages, die 0 an idle link
    env.link.up_enable = 1'b0;
    env.link.noise_die = 1;
    env.link.noise_pct = 25;
    env.link.ready_pct = 50;

    progress("reset both dies");
    start();
    comparing = 1'b1;
    fork
      compare();
    join_none

    progress("program both dies alike: two partitions, event weights, capping, DVFS, droop and guard");
    wr_both(RegMode, 32'(DieParts) << 8);
    for (int unsigned c = 0; c < DieCores; c++) wr_both(core_map_addr(c), c / 4);
    for (int unsigned e = 0; e < NumEventsFixed; e++) wr_both(weight_addr(e), 32'd48);
    wr_both(part_addr(0, PartDemand), 32'(w(30.0)));
    wr_both(part_addr(1, PartDemand), 32'(w(25.0)));
    wr_both(part_addr(0, PartGuarantee), 32'(w(10.0)));
    wr_both(part_addr(1, PartGuarantee), 32'(w(8.0)));
    wr_both(RegSocketLimit, 32'(w(40.0)));
    wr_both(RegD2dWeights, 32'h0302);
    wr_both(RegD2dUncappedDraw, 32'(w(20.0)));
    wr_both(RegD2dPeerReserve, 32'(w(20.0)));
    wr_both(RegCtrl, (32'd1 << CtrlCapEn) | (32'd1 << CtrlDvfsEn) | (32'd1 << CtrlGuardEn) | (32'd1 << CtrlDroopEn));

    for (int k = 0; k < 3; k++) begin
      wait_boundary(0, at);
      progress($sformatf("boundary %0d, budgets %0.3f and %0.3f W on die 0", k, watts(env.dies[0].probe.part_budget[0]),
                         watts(env.dies[0].probe.part_budget[1])));
      env.wait_cycles(3000);
      // D2D_STATUS.LINK_UP shows the link-up pin, so quiet the noise while reading
      env.link.noise_die = -1;
      env.wait_cycles(4);
      progress("read the exchange registers and counters of both dies");
      for (logic [15:0] a = RegD2dRole; a <= RegD2dStatus; a += 4) rd_both(a);
      for (int unsigned i = CntGrantSent; i <= CntLinkDown; i++) rd_both(counter_addr(i));

      // Check that nothing of the exchange moved, reading both dies in the same cycles
      for (logic [15:0] a = RegD2dReservation; a <= RegD2dStatus; a += 4)
        fork
          rd_check(0, a, 0, "exchange state of a standalone die");
          rd_check(1, a, 0, "exchange state of a standalone die");
        join
      for (int unsigned n = CntGrantSent; n <= CntLinkDown; n++)
        fork
          rd_check(0, counter_addr(n), 0, $sformatf("counter %0d of a standalone die", n));
          rd_check(1, counter_addr(n), 0, $sformatf("counter %0d of a standalone die", n));
        join
      rd_both(RegIrqStatus);
      fork
        rd_check(0, RegIrqStatus, 0, "exchange interrupt causes of a standalone die", 32'h7 << IrqLinkLost);
        rd_check(1, RegIrqStatus, 0, "exchange interrupt causes of a standalone die", 32'h7 << IrqLinkLost);
      join
      env.link.noise_die = 1;
    end
    env.wait_cycles(2000);
    comparing = 1'b0;

    check(env.monitor.limits[0].publishes > 0, "no allocation published on die 0");

    // A standalone die allocates from its socket limit, unbounded by the exchange
    budget = 0;
    for (int unsigned p = 0; p < DieParts; p++) budget += longint'(env.dies[0].probe.part_budget[p]);
    check(budget <= w(40.0) && budget >= w(40.0 * 0.99),
          $sformatf("budgets of die 0 sum to %0.3f W, expected the socket limit 40 W within 1%%", watts(budget)));
    check(compared > 100_000, $sformatf("only %0d cycles compared", compared));
    $display("FIGURE standalone: %0d cycles compared, %0d with the dies apart (target 0), %0d cycles with transmit valid (target 0), %0d allocations published on die 0, budgets %0.3f W of the 40 W socket limit",
             compared, mismatches, tx_valid_cycles, env.monitor.limits[0].publishes, watts(budget));
  endtask
endclass
