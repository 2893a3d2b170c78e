// DVFS with peers that answer in the first request cycle

// Handshake timing at the pins with same-cycle peers
class fast_peer_check extends kpc_ref_model;
  localparam int unsigned Volt = 0;
  localparam int unsigned Clk = 1;

  // Channel state, indexed by channel and domain
  bit open[2][MaxDomains];
  bit acked[2][MaxDomains];
  bit closed_once[2][MaxDomains];
  longint unsigned rise[2][MaxDomains];
  longint unsigned ack_cycle[2][MaxDomains];
  longint unsigned last_closed[2][MaxDomains];  // cycle in which the ack was first seen low again
  int unsigned rel = 0;

  // First three launches of every domain after reset
  longint unsigned resync_rise[MaxDomains][3];
  bit resync_volt[MaxDomains][3];
  int unsigned resync_count[MaxDomains];

  // Figures
  longint unsigned v_handshakes = 0, c_handshakes = 0, first_cycle_acks = 0;
  longint unsigned back_to_back = 0, floor_beside = 0;

  function new();
    super.new("fast_peer_check");
    reset_state();
  endfunction

  function void reset_state();
    for (int ch = 0; ch < 2; ch++) begin
      foreach (open[ch][d]) begin
        open[ch][d] = 1'b0;
        acked[ch][d] = 1'b0;
        closed_once[ch][d] = 1'b0;
      end
    end
    foreach (resync_count[d]) resync_count[d] = 0;
  endfunction

  static function string chan_name(int unsigned ch);
    return (ch == Volt) ? "voltage" : "clock";
  endfunction

  // Idle in a cycle: no handshake open and the last one closed before it
  function bit idle_in(int unsigned ch, int unsigned d, longint unsigned cycle);
    return !open[ch][d] && (!closed_once[ch][d] || last_closed[ch][d] < cycle);
  endfunction

  function void launch(int unsigned ch, int unsigned d, longint unsigned cycle);
    bit fastest = 1'b0;
    check(idle_in(ch, d, cycle - 1), $sformatf(
          "cycle %0d domain %0d: %s launched, but the channel was not idle in the decision cycle (last closed in %0d)",
          cycle, d, chan_name(ch), last_closed[ch][d]));
    // Count a launch decided in the first idle cycle after the domain's latest handshake
    for (int unsigned other = 0; other < 2; other++)
      if (closed_once[other][d] && cycle == last_closed[other][d] + 2) fastest = 1'b1;
    if (fastest) back_to_back++;
    open[ch][d] = 1'b1;
    acked[ch][d] = 1'b0;
    rise[ch][d] = cycle;
  endfunction

  // Follow one channel through the acknowledge and the release
  function void follow(int unsigned ch, int unsigned d, longint unsigned cycle, bit req, bit ack);
    if (!open[ch][d]) return;
    if (!acked[ch][d] && ack) begin
      acked[ch][d] = 1'b1;
      ack_cycle[ch][d] = cycle;
      checks++;
      if (cycle == rise[ch][d]) first_cycle_acks++;
      else error($sformatf("cycle %0d domain %0d: %s acknowledged %0d cycles after the request, the peer answers at once",
                           cycle, d, chan_name(ch), cycle - rise[ch][d]));
    end else if (acked[ch][d] && cycle == ack_cycle[ch][d] + 1) begin
      check(!req, $sformatf("cycle %0d domain %0d: %s request still high in the cycle after its acknowledge",
                            cycle, d, chan_name(ch)));
    end
    if (acked[ch][d] && cycle > ack_cycle[ch][d] && !ack) begin
      open[ch][d] = 1'b0;
      last_closed[ch][d] = cycle;
      closed_once[ch][d] = 1'b1;
    end
  endfunction

  virtual function void cycle(const ref kpc_snap_t s);
    rel = next_release_count(rel, s.rst_n, s.rst_pulse);
    if (rel <= 2) begin
      reset_state();
      return;
    end
    foreach (resync_count[d]) begin
      bit v_rise = s.vr_req[d].req && !open[Volt][d];
      bit c_rise = s.cg_req[d].req && !open[Clk][d];
      check(!(v_rise && c_rise), $sformatf("cycle %0d domain %0d: two launches in one cycle", s.cycle, d));

      // Launches, judged on the channel state at the end of the decision cycle
      if (v_rise) begin
        check(idle_in(Clk, d, s.cycle - 1), $sformatf(
              "cycle %0d domain %0d: voltage launched while the clock channel was not idle", s.cycle, d));
        launch(Volt, d, s.cycle);
        v_handshakes++;
      end
      if (c_rise) begin
        if (!idle_in(Volt, d, s.cycle - 1)) floor_beside++;
        launch(Clk, d, s.cycle);
        c_handshakes++;
      end
      if ((v_rise || c_rise) && resync_count[d] < 3) begin
        resync_rise[d][resync_count[d]] = s.cycle;
        resync_volt[d][resync_count[d]] = v_rise;
        resync_count[d]++;
      end

      follow(Volt, d, s.cycle, s.vr_req[d].req, s.vr_rsp[d].ack);
      follow(Clk, d, s.cycle, s.cg_req[d].req, s.cg_rsp[d].lock);
    end
  endfunction

  virtual function void report();
    $display("%s: %0d checks, %0d errors, %0d voltage and %0d clock handshakes, %0d acknowledged in the first request cycle, %0d launched at the highest rate, %0d clock launches beside an open voltage handshake",
             name, checks, errors, v_handshakes, c_handshakes, first_cycle_acks, back_to_back, floor_beside);
  endfunction
endclass

class ind_seq_fast_peer extends slow_test_base;
  localparam int unsigned HsTimeout = 50;
  localparam int unsigned IrqTimeoutBit = 9;
  int unsigned rounds = 300;
  fast_peer_check hs;
  int unsigned toggles = 0, quick_toggles = 0, tables = 0, guard_changes = 0, ceil_changes = 0;
  int unsigned therm_changes = 0, prochot_toggles = 0, stretches = 0;

  function new(kpc_env env);
    super.new(env, "ind_seq_fast_peer");
    hs = new();
    env.add_ref_model(hs);
  endfunction

  // Set the sensor codes of one domain to cool, warn or trip
  function void random_sensors(int unsigned d);
    int unsigned pick = $urandom_range(0, 9);
    for (int unsigned s = 4 * d; s < 4 * d + 4; s++) begin
      if (pick < 6) env.therm[s].force_code = -1;
      else if (pick < 8) env.therm[s].force_code = 3200;  // above warn 0xC00
      else env.therm[s].force_code = 3700;  // above trip 0xE00
    end
    therm_changes++;
  endfunction

  // Enable with the write presented in a chosen cycle
  task automatic enable_now(int unsigned ctrl);
    axi_access_t acc;
    env.axi.write_at(env.vif.cycle + 2, RegCtrl, ctrl, acc);
    check(acc.status == AxiOkay && acc.done_cycle == acc.hs_cycle + 3, $sformatf(
          "CTRL = 0x%0h: %s with B in cycle %0d of the write", ctrl, env.axi.status_name(acc.status),
          acc.done_cycle - acc.hs_cycle));
  endtask

  // Disable, maybe load a new table and guardband, enable again
  task automatic toggle_dvfs(int unsigned ctrl_on);
    // Sometimes enable again before the open handshakes have finished
    if ($urandom_range(0, 2) == 0) begin
      wr(RegCtrl, ctrl_on & ~(1 << CtrlDvfsEn));
      enable_now(ctrl_on);
      quick_toggles++;
      toggles++;
      return;
    end
    disable_dvfs(ctrl_on & ~(1 << CtrlDvfsEn));
    if ($urandom_range(0, 2) != 0) begin
      int unsigned base = $urandom_range(30, 56);
      int unsigned slope = $urandom_range(2, 3);
      for (int r = 0; r < NumRatios; r++) wr(vf_addr(r), base + slope * r);
      tables++;
    end
    wr(RegVfGuard, $urandom_range(0, 10));
    env.wait_cycles($urandom_range(1, 300));
    enable_now(ctrl_on);
    toggles++;
  endtask

  // Drop the detector counts of one domain, so that its stretch holds off clock raises
  task automatic stretch_domain();
    int unsigned d = $urandom_range(0, MaxDomains - 1);
    for (int c = 4 * d; c < 4 * d + 4; c++) env.det[c].force_count = 0;
    env.wait_cycles($urandom_range(100, 1200));
    for (int c = 4 * d; c < 4 * d + 4; c++) env.det[c].force_count = 60;
    stretches++;
  endtask

  virtual task run();
    int unsigned final_ratio[MaxDomains];
    int unsigned ceil;
    int unsigned ctrl_on = (1 << CtrlDvfsEn) | (1 << CtrlDroopEn);
    longint unsigned hs_written, en_written;

    progress("reset; every regulator and clock generator answers in the first request cycle");
    foreach (env.vr[d]) env.vr[d].answer_in_cycle(env.vif);
    foreach (env.cg[d]) env.cg[d].answer_in_cycle(env.vif);
    foreach (env.det[c]) env.det[c].force_count = 60;
    start();
    wr(RegHsTimeout, HsTimeout);
    hs_written = env.axi.last_write.hs_cycle + 2 - env.release_cycle;
    progress($sformatf("HS_TIMEOUT %0d, enabling DVFS", HsTimeout));
    enable_dvfs();
    en_written = env.axi.last_write.hs_cycle + 2 - env.release_cycle;

    // Resynchronization goes voltage, clock, voltage at the highest rate
    env.flush();
    foreach (hs.resync_count[d]) begin
      bit ok = hs.resync_count[d] == 3 && hs.resync_volt[d][0] && !hs.resync_volt[d][1] && hs.resync_volt[d][2] &&
          hs.resync_rise[d][1] == hs.resync_rise[d][0] + 3 && hs.resync_rise[d][2] == hs.resync_rise[d][1] + 3;
      check(ok, $sformatf(
            "domain %0d resynchronization: %0d launches in cycles %0d, %0d, %0d, expected voltage, clock, voltage three cycles apart",
            d, hs.resync_count[d], hs.resync_rise[d][0], hs.resync_rise[d][1], hs.resync_rise[d][2]));
      // With both writes in force early, every domain settles for HS_TIMEOUT
      // cycles from cycle 0, decides the top code in cycle HS_TIMEOUT and
      // raises the request in the cycle after
      if (hs_written + 1 < HsTimeout && en_written + 5 < HsTimeout)
        check(hs.resync_rise[d][0] == env.release_cycle + HsTimeout + 1, $sformatf(
              "domain %0d: top-code request raised in cycle %0d after reset, expected %0d", d,
              hs.resync_rise[d][0] - env.release_cycle, HsTimeout + 1));
      if (d == 0)
        progress($sformatf(
                 "domain 0 resynchronized with launches in cycles %0d, %0d and %0d after reset",
                 hs.resync_rise[d][0] - env.release_cycle, hs.resync_rise[d][1] - env.release_cycle,
                 hs.resync_rise[d][2] - env.release_cycle));
    end

    // Storm of ratio requests
    short_timebase(200, 20);
    wr(RegCtrl, ctrl_on);
    for (int unsigned i = 0; i < rounds; i++) begin
      int unsigned pick = $urandom_range(0, 11);
      int unsigned hold = $urandom_range(100, 1200);
      if (pick < 3) begin
        ceil = $urandom_range(8, 63);
        wr(RegRatioLimits, (ceil << 8) | 8);
        ceil_changes++;
      end else if (pick < 5) begin
        int unsigned d = $urandom_range(0, MaxDomains - 1);
        wr(dom_addr(d, DomThermRatio), ($urandom_range(4, 30) << 8) | $urandom_range(8, 40));
        random_sensors(d);
      end else if (pick < 7) begin
        env.platform.set_prochot($urandom_range(0, 2) == 0, $urandom_range(0, 2400));
        prochot_toggles++;
      end else if (pick < 8) begin
        fork
          env.platform.glitch_prochot($urandom_range(1000, 9000));
        join_none
        prochot_toggles++;
      end else if (pick < 9) begin
        // Raise or lower the guardband under running rails
        wr(RegVfGuard, $urandom_range(0, 12));
        guard_changes++;
      end else if (pick < 10) begin
        stretch_domain();
      end else begin
        toggle_dvfs(ctrl_on);
      end
      env.wait_cycles(hold);
      if (i % 50 == 49)
        progress($sformatf("round %0d of %0d, %0d voltage and %0d clock handshakes so far", i + 1, rounds,
                           hs.v_handshakes, hs.c_handshakes));
    end

    // Quiet down and check convergence to the PI request
    progress("storm over, releasing every limit");
    env.platform.set_prochot(1'b0);
    foreach (env.therm[s]) env.therm[s].force_code = -1;
    ceil = $urandom_range(24, 48);
    wr(RegRatioLimits, (ceil << 8) | 8);
    wait_periods(2);
    foreach (final_ratio[d]) final_ratio[d] = ceil;
    wait_settled(final_ratio, 20000, $sformatf("every domain at the PI request %0d", ceil));

    // No handshake may reach the timeout
    for (int d = 0; d < MaxDomains; d++)
      rd_check(dom_addr(d, DomFlags), 0, $sformatf("domain %0d FLAGS.TIMEOUT", d), 1 << SlowFlagTimeout);
    rd_check(RegIrqStatus, 0, "IRQ_STATUS handshake timeout bit", 1 << IrqTimeoutBit);

    env.flush();
    check(hs.first_cycle_acks == hs.v_handshakes + hs.c_handshakes, $sformatf(
          "%0d of %0d handshakes acknowledged in the first request cycle", hs.first_cycle_acks,
          hs.v_handshakes + hs.c_handshakes));
    check(seq.raises > 20 && seq.lowers > 20 && seq.c_launches > 40, $sformatf(
          "storm too weak: %0d raises, %0d lowers, %0d clock launches", seq.raises, seq.lowers, seq.c_launches));
    check(hs.back_to_back > 20, $sformatf("only %0d launches at the highest rate", hs.back_to_back));
    check(env.vf_mon.checked_cycles > 100000, $sformatf(
          "invariant monitor checked only %0d cycles", env.vf_mon.checked_cycles));
    check(env.vf_mon.switches >= 1, $sformatf(
          "invariant monitor switched its table %0d times for %0d new tables", env.vf_mon.switches, tables));
    progress($sformatf(
             "%0d ceiling writes, %0d thermal changes, %0d PROCHOT events, %0d guardband writes, %0d stretches",
             ceil_changes, therm_changes, prochot_toggles, guard_changes, stretches));
    progress($sformatf("%0d DVFS disable and enable pairs (%0d without waiting for idle), %0d with a new table",
                       toggles, quick_toggles, tables));
    progress($sformatf(
             "%0d voltage and %0d clock handshakes, %0d acknowledged in the first request cycle, %0d at the highest rate, %0d floor launches beside a voltage handshake",
             hs.v_handshakes, hs.c_handshakes, hs.first_cycle_acks, hs.back_to_back, hs.floor_beside));
    progress($sformatf("sequencer checker: %0d raises, %0d lowers; invariant monitor: %0d cycles checked, %0d table switches",
                       seq.raises, seq.lowers, env.vf_mon.checked_cycles, env.vf_mon.switches));
  endtask
endclass
