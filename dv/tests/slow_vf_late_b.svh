// Table switch with a late write response

class slow_vf_late_b extends slow_test_base;
  localparam int unsigned HsTimeout = 50;
  localparam int unsigned Ratio = 32;
  int unsigned hold = 4;

  // Monitor copy on rails of its own, forced below the live ones on request
  kpc_vf_monitor copy;
  kpc_vr_model rail[MaxDomains];
  int force_domain = -1;
  int force_code = 0;
  longint unsigned force_from = 0;
  longint unsigned force_to = 0;

  // Request handshake of the write being watched, and the first rail below a code
  bit watch = 1'b0;
  longint unsigned aw_cycle = 0, w_cycle = 0, hs_cycle = 0;
  int probe_offset = -1;
  int probe_domain = 0;
  int probe_code = 0;
  int below_code = 0;
  longint unsigned below_cycle = 0;

  function new(kpc_env env);
    super.new(env, "slow_vf_late_b");
    copy = new("vf_copy");
    foreach (rail[d]) begin
      rail[d] = new(d);
      copy.vr[d] = rail[d];
      copy.cg[d] = env.cg[d];
    end
    copy.block_reset();
    env.axi.observers.push_back(copy);
    void'($value$plusargs("B_HOLD=%d", hold));
  endfunction

  // Feed the copy in every cycle, after the environment has sampled it
  task automatic feed_copy();
    forever begin
      longint unsigned cycle;
      @(env.sampled);
      cycle = env.snap.cycle;
      if (!env.snap.rst_n || env.snap.rst_pulse) copy.block_reset();

      // Find the cycle that completes the watched request
      if (watch) begin
        if (env.vif.axi_req.aw_valid && env.snap.axi_rsp.aw_ready) aw_cycle = cycle;
        if (env.vif.axi_req.w_valid && env.snap.axi_rsp.w_ready) w_cycle = cycle;
        if (aw_cycle != 0 && w_cycle != 0) begin
          hs_cycle = (aw_cycle > w_cycle) ? aw_cycle : w_cycle;
          watch = 1'b0;
        end
      end

      // Copy the live rails, then apply the forces
      foreach (rail[d]) begin
        rail[d].code_now = env.vr[d].code_now;
        rail[d].slew_cycles = env.vr[d].slew_cycles;
        if (below_cycle == 0 && below_code != 0 && env.vr[d].code_now < below_code) below_cycle = cycle;
      end
      if (force_domain >= 0 && cycle >= force_from && cycle <= force_to) rail[force_domain].code_now = force_code;
      if (probe_offset >= 0 && hs_cycle != 0 && cycle == hs_cycle + longint'(probe_offset))
        rail[probe_domain].code_now = probe_code;
      copy.sample(cycle, env.snap.axi_rsp);
    end
  endtask

  // Enable with BREADY held low for the given cycles after BVALID rises
  task automatic enable_late(int unsigned cycles, output axi_access_t acc);
    axi_status_e st;
    int unsigned pct = env.axi.ready_low_pct;
    aw_cycle = 0;
    w_cycle = 0;
    hs_cycle = 0;
    watch = 1'b1;
    env.axi.ready_low_pct = 100;
    fork
      env.axi.write(RegCtrl, 1 << CtrlDvfsEn, st);
      begin
        do @(posedge env.vif.clk); while (!env.vif.axi_rsp.b_valid);
        repeat (cycles) @(posedge env.vif.clk);
        env.axi.ready_low_pct = 0;
      end
    join
    env.axi.ready_low_pct = pct;
    acc = env.axi.last_write;
    check(st == AxiOkay && acc.done_cycle == acc.hs_cycle + 4 + cycles, $sformatf(
          "enable write %s with B in cycle %0d, expected OKAY in cycle %0d", env.axi.status_name(st),
          acc.done_cycle - acc.hs_cycle, 4 + cycles));
    check(hs_cycle == acc.hs_cycle, $sformatf(
          "request handshake seen in cycle %0d, the master reports %0d", hs_cycle, acc.hs_cycle));
  endtask

  // Disable and program the table base + 3 * r
  task automatic load_table(int unsigned base);
    disable_dvfs();
    for (int r = 0; r < NumRatios; r++) wr(vf_addr(r), base + 3 * r);
    env.wait_cycles(100);
  endtask

  // Sequencer checker fed a clock handshake whose next launch is decided in the given cycle
  function int unsigned seq_selftest(longint unsigned decide);
    slow_seq_check chk = new("seq_check_copy");
    kpc_snap_t s;
    axi_access_t en;
    en.write = 1'b1;
    en.addr = RegCtrl;
    en.data = 1 << CtrlDvfsEn;
    en.strb = 4'hF;
    en.user = RequesterMgmt;
    en.status = AxiOkay;
    en.hs_cycle = 3;
    s.rst_pulse = 1'b0;
    for (longint unsigned t = 1; t <= decide + 2; t++) begin
      s.cycle = t;
      s.rst_n = (t > 3);
      s.vr_req = '0;
      s.vr_rsp = '0;
      s.cg_req = '0;
      s.cg_rsp = '0;

      // Top code in cycles 10 and 11, boot ratio in cycles 14 and 15, the lock seen low in 17
      s.vr_req[0].code = vcode_t'(chk.top());
      s.vr_req[0].req = (t == 10 || t == 11);
      s.vr_rsp[0].ack = (t == 11 || t == 12);
      s.cg_req[0].ratio = ratio_t'(KpcDefaultCfg.BootRatio);
      s.cg_req[0].req = (t == 14 || t == 15 || t == decide + 1);
      s.cg_rsp[0].lock = (t == 15 || t == 16);
      chk.cycle(s);
      if (t == 5) chk.write_edge(en);
    end
    return chk.errors;
  endfunction

  virtual task run();
    int unsigned target[MaxDomains];
    axi_access_t acc;
    int unsigned switches0, copy_errors;

    // Self-test the free-channel rule of the sequencer checker
    progress("sequencer checker copy: clock launch decided as the lock is first seen low (one error expected)");
    check(seq_selftest(17) == 1, "sequencer checker missed a launch decided while the lock was seen low");
    progress("sequencer checker copy: clock launch decided one cycle later (no error expected)");
    check(seq_selftest(18) == 0, "sequencer checker refused a launch decided in the first free cycle");

    progress($sformatf("reset; same-cycle peers, every domain at ratio %0d on the reset table", Ratio));
    foreach (env.vr[d]) env.vr[d].answer_in_cycle(env.vif);
    foreach (env.cg[d]) env.cg[d].answer_in_cycle(env.vif);
    foreach (env.det[c]) env.det[c].force_count = 60;
    fork
      feed_copy();
    join_none
    start();
    short_timebase(200, 20);
    wr(RegHsTimeout, HsTimeout);
    wr(RegRatioLimits, (Ratio << 8) | 8);
    enable_dvfs();
    foreach (target[d]) target[d] = Ratio;
    wait_settled(target, 60000, $sformatf("every domain at ratio %0d", Ratio));

    // Lowered table with the B response late: the rails drop by the cycle of the B handshake
    progress($sformatf("table lowered by 20 codes, enable with BREADY low for %0d cycles after BVALID", hold));
    load_table(40);
    switches0 = env.vf_mon.switches;
    below_cycle = 0;
    below_code = int'(vf_reset(Ratio));
    enable_late(hold, acc);
    wait_settled(target, 5000, $sformatf("every domain at ratio %0d, code %0d", Ratio, 40 + 3 * Ratio + 2));
    env.flush();
    check(below_cycle > acc.hs_cycle && below_cycle <= acc.done_cycle, $sformatf(
          "no rail below the old minimum %0d by the B response in cycle %0d of the write",
          below_code, acc.done_cycle - acc.hs_cycle));
    check(env.vf_mon.switches == switches0 + 1, $sformatf(
          "invariant monitor switched %0d times for the lowered table", env.vf_mon.switches - switches0));
    check(env.vf_mon.errors == 0 && copy.errors == 0, $sformatf(
          "invariant monitor reported %0d errors and its copy %0d", env.vf_mon.errors, copy.errors));
    progress($sformatf("rails below the old minimum %0d from cycle %0d of the write, B in cycle %0d, no error",
                       below_code, below_cycle - acc.hs_cycle, acc.done_cycle - acc.hs_cycle));
    below_code = 0;

    // The enable acts from cycle 3 of its write: a rail below the old table in
    // cycle 3 is a violation, in cycle 4 it is not
    progress("monitor copy: rail of domain 1 below the old table in cycle 3 of the enable (one error expected)");
    load_table(30);
    copy_errors = copy.errors;
    probe_offset = 3;
    probe_domain = 1;
    probe_code = 40 + 3 * Ratio - 1;
    enable_late(hold, acc);
    wait_settled(target, 5000, $sformatf("every domain at code %0d", 30 + 3 * Ratio + 2));
    check(copy.errors == copy_errors + 1, $sformatf(
          "copy reported %0d errors for a rail below the old table in cycle 3 of the enable",
          copy.errors - copy_errors));

    progress("monitor copy: rail of domain 2 below the old table in cycle 4 of the enable (no error expected)");
    load_table(20);
    copy_errors = copy.errors;
    probe_offset = 4;
    probe_domain = 2;
    probe_code = 30 + 3 * Ratio - 1;
    enable_late(hold, acc);
    wait_settled(target, 5000, $sformatf("every domain at code %0d", 20 + 3 * Ratio + 2));
    check(copy.errors == copy_errors, $sformatf(
          "copy reported %0d errors for a rail below the old table in cycle 4 of the enable",
          copy.errors - copy_errors));
    probe_offset = -1;

    // A code forced below the table in force is caught once
    progress("monitor copy: rail of domain 3 forced below the table in force for 5 cycles (one error expected)");
    copy_errors = copy.errors;
    force_domain = 3;
    force_code = 20 + 3 * Ratio - 1;
    force_from = env.vif.cycle + 10;
    force_to = force_from + 4;
    env.wait_cycles(30);
    force_domain = -1;
    check(copy.errors == copy_errors + 1, $sformatf(
          "copy reported %0d errors for a forced rail code %0d", copy.errors - copy_errors, force_code));

    check(env.vf_mon.checked_cycles + 8 >= env.vf_mon.sampled_cycles, $sformatf(
          "invariant monitor checked %0d of %0d cycles", env.vf_mon.checked_cycles, env.vf_mon.sampled_cycles));
    progress($sformatf("copy: %0d errors, all expected; invariant monitor: %0d of %0d cycles checked, %0d switches",
                       copy.errors, env.vf_mon.checked_cycles, env.vf_mon.sampled_cycles, env.vf_mon.switches));
  endtask
endclass
