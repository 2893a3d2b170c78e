// Slow-path test helpers

// Domain FLAGS bits
localparam int unsigned SlowFlagPeak = 0;
localparam int unsigned SlowFlagTimeout = 2;

// Sequencer ordering checker, fed from the pins in cycle order
class slow_seq_check extends kpc_ref_model;
  typedef enum int {
    PhVtop,
    PhFboot,
    PhSettle,
    PhRun
  } phase_e;

  // Register view at the edge the writes change state
  int unsigned vf[NumRatios];
  int unsigned guard = 2;
  bit dvfs_en = 1'b0;
  longint unsigned en_high_last = 0;
  bit en_seen = 1'b0;
  int unsigned floor_ratio[MaxDomains];
  int unsigned ceil_ratio[MaxDomains];

  // Sequencer state as seen at the pins
  phase_e phase[MaxDomains];
  int unsigned vc[MaxDomains];
  int unsigned r[MaxDomains];
  bit vreq_prev[MaxDomains];
  bit creq_prev[MaxDomains];
  bit vfree_prev[MaxDomains];
  bit cfree_prev[MaxDomains];
  bit vack_prev[MaxDomains];
  bit lock_prev[MaxDomains];
  int unsigned vcode_open[MaxDomains];
  int unsigned cratio_open[MaxDomains];
  bit v_acked[MaxDomains];
  bit c_locked[MaxDomains];
  bit repair[MaxDomains];  // table changed under the rail, rule 1 pending
  longint unsigned repair_from[MaxDomains];

  // Cycle ranges in which the test holds a domain peak-throttled
  longint unsigned hold_from[MaxDomains];
  longint unsigned hold_to[MaxDomains];
  longint unsigned held_launch_checks = 0;

  // Reset tracking
  int unsigned rel = 0;
  bit in_reset = 1'b1;
  bit reset_seen = 1'b0;
  int unsigned reset_low = 0;

  // Statistics
  longint unsigned v_launches = 0, c_launches = 0, raises = 0, lowers = 0, floor_beside = 0;
  longint unsigned resyncs = 0, inv_cycles = 0;

  function new(string name = "seq_check");
    super.new(name);
    foreach (hold_from[d]) begin
      hold_from[d] = 0;
      hold_to[d]   = 0;
    end
    reset_state();
  endfunction

  function void reset_state();
    foreach (vf[x]) vf[x] = 60 + 3 * x;
    guard   = 2;
    dvfs_en = 1'b0;
    en_seen = 1'b0;
    foreach (phase[d]) begin
      phase[d] = PhVtop;
      vc[d] = 255;
      r[d] = KpcDefaultCfg.BootRatio;
      vreq_prev[d] = 1'b0;
      creq_prev[d] = 1'b0;
      vfree_prev[d] = 1'b0;
      cfree_prev[d] = 1'b0;
      // Count an acknowledge unseen before the first checked cycle as high
      vack_prev[d] = 1'b1;
      lock_prev[d] = 1'b1;
      v_acked[d] = 1'b0;
      c_locked[d] = 1'b0;
      repair[d] = 1'b0;
      floor_ratio[d] = 8;
      ceil_ratio[d] = 16;
    end
  endfunction

  function bit peak_held(int unsigned d, longint unsigned t);
    bit held = hold_from[d] != 0 && t >= hold_from[d] && t <= hold_to[d];
    if (held) held_launch_checks++;
    return held;
  endfunction

  function int unsigned need(int unsigned x);
    int unsigned n = vf[x] + guard;
    return (n > 255) ? 255 : n;
  endfunction

  function int unsigned top();
    return need(NumRatios - 1);
  endfunction

  // Register writes at the edge they change state
  virtual function void write_edge(axi_access_t acc);
    int unsigned a = acc.addr;
    if (acc.user != RequesterMgmt) return;
    if (a == RegCtrl && acc.strb[0]) begin
      dvfs_en = acc.data[CtrlDvfsEn];
      if (dvfs_en) begin
        en_seen = 1'b1;
        en_high_last = acc.hs_cycle + 3;
      end
    end else if (a == RegVfGuard && acc.strb[0]) begin
      guard = acc.data[7:0];
      mark_repairs(acc.hs_cycle + 3);
    end else if (a >= VfMinBase && a < VfMinBase + 16'h0100 && acc.strb[0]) begin
      vf[(a-VfMinBase)>>2] = acc.data[7:0];
      mark_repairs(acc.hs_cycle + 3);
    end else if (a >= DomBase && a < DomBase + 8 * DomStride &&
                 ((a - DomBase) % DomStride) == DomThermRatio) begin
      int unsigned d = (a - DomBase) / DomStride;
      if (acc.strb[0]) ceil_ratio[d] = acc.data[5:0];
      if (acc.strb[1]) floor_ratio[d] = acc.data[13:8];
    end
  endfunction

  // A table or guardband change that leaves a rail below the new need
  function void mark_repairs(longint unsigned cyc);
    foreach (vc[d]) begin
      if (phase[d] == PhRun && vc[d] < need(r[d]) && !repair[d]) begin
        repair[d] = 1'b1;
        repair_from[d] = cyc;
        info($sformatf(
             "cycle %0d domain %0d: rail code %0d now below need(%0d) = %0d, rule 1 expected at enable",
             cyc,
             d,
             vc[d],
             r[d],
             need(
                 r[d]
             )
             ));
      end
    end
  endfunction

  virtual function void cycle(const ref kpc_snap_t s);
    if (!s.rst_n) rel = 0;
    else if (rel < 1000) rel++;
    // Before the first reset the block holds its power-on state and nothing is checked.
    // Requests are checked from the second sampled cycle of a reset, because the pin
    // falls between edges and the first sample may precede it.
    if (!s.rst_n) reset_low++;
    else reset_low = 0;
    if (!s.rst_n) reset_seen = 1'b1;
    if (!reset_seen || !s.rst_n || rel <= 2) begin
      if (!in_reset) resyncs++;
      in_reset = 1'b1;
      reset_state();
      if (reset_low >= 2 || (reset_seen && s.rst_n)) begin
        foreach (phase[d]) begin
          check(!s.vr_req[d].req && !s.cg_req[d].req, $sformatf(
                "cycle %0d in reset: domain %0d request high", s.cycle, d));
        end
      end
      return;
    end
    in_reset = 1'b0;
    if (dvfs_en) en_high_last = s.cycle;

    foreach (phase[d]) domain_cycle(s, d);
  endfunction

  // Place of a message, formatted only when one is printed
  function string where(longint unsigned cycle, int unsigned d);
    return $sformatf("cycle %0d domain %0d", cycle, d);
  endfunction

  function void domain_cycle(const ref kpc_snap_t s, input int unsigned d);
    bit vreq = s.vr_req[d].req;
    bit creq = s.cg_req[d].req;
    bit vack = s.vr_rsp[d].ack;
    bit clk_lock = s.cg_rsp[d].lock;
    int unsigned code = s.vr_req[d].code;
    int unsigned ratio = s.cg_req[d].ratio;

    // Launches need the enable in the decision cycle
    if ((vreq && !vreq_prev[d]) || (creq && !creq_prev[d])) begin
      check(en_seen && en_high_last + 2 >= s.cycle, $sformatf(
            "%s: handshake launched while DVFS_EN was low", where(s.cycle, d)));
    end

    // Voltage launch
    if (vreq && !vreq_prev[d]) begin
      v_launches++;
      vcode_open[d] = code;
      v_acked[d] = 1'b0;
      check(cfree_prev[d], $sformatf(
            "%s: voltage launch to %0d while the clock channel was busy", where(s.cycle, d), code));
      check(vfree_prev[d], $sformatf(
            "%s: voltage launch to %0d while the voltage channel was busy", where(s.cycle, d), code));
      case (phase[d])
        PhVtop:
        check(code == top(), $sformatf(
              "%s: first voltage request after reset %0d, expected top code %0d", where(s.cycle, d), code, top()
              ));
        PhFboot:
        error($sformatf("%s: voltage launch to %0d before the boot ratio locked", where(s.cycle, d), code));
        PhSettle:
        check(code == need(r[d]), $sformatf(
              "%s: settle voltage %0d, expected need(%0d) = %0d", where(s.cycle, d), code, r[d], need(r[d])));
        default: begin
          if (code < vc[d]) begin
            lowers++;
            check(code == need(r[d]), $sformatf(
                  "%s: voltage lowered from %0d to %0d, expected need(%0d) = %0d",
                  where(s.cycle, d),
                  vc[d],
                  code,
                  r[d],
                  need(
                      r[d]
                  )
                  ));
          end else if (code > vc[d]) begin
            raises++;
            check(code >= need(r[d]), $sformatf(
                  "%s: voltage raise to %0d below need(%0d) = %0d", where(s.cycle, d), code, r[d], need(r[d])));
            check(!peak_held(d, s.cycle) || code == need(r[d]), $sformatf(
                  "%s: voltage raise to %0d under a peak hold", where(s.cycle, d), code));
          end
        end
      endcase
    end

    // Clock launch
    if (creq && !creq_prev[d]) begin
      c_launches++;
      cratio_open[d] = ratio;
      c_locked[d] = 1'b0;
      check(cfree_prev[d], $sformatf(
            "%s: clock launch to %0d while the clock channel was busy", where(s.cycle, d), ratio));
      case (phase[d])
        PhVtop:
        error($sformatf("%s: clock launch to %0d before the top code was acknowledged", where(s.cycle, d), ratio
              ));
        PhFboot:
        check(ratio == KpcDefaultCfg.BootRatio || ratio == floor_ratio[d], $sformatf(
              "%s: resynchronizing clock request %0d, expected boot %0d or floor %0d",
              where(s.cycle, d),
              ratio,
              KpcDefaultCfg.BootRatio,
              floor_ratio[d]
              ));
        default: begin
          if (ratio > r[d]) begin
            check(!peak_held(d, s.cycle), $sformatf(
                  "%s: clock raise %0d to %0d under a peak hold", where(s.cycle, d), r[d], ratio));
            check(vfree_prev[d], $sformatf(
                  "%s: clock raise %0d to %0d beside an open voltage handshake", where(s.cycle, d), r[d], ratio
                  ));
            check(vc[d] >= need(ratio), $sformatf(
                  "%s: clock raise %0d to %0d with acknowledged code %0d below need %0d",
                  where(s.cycle, d),
                  r[d],
                  ratio,
                  vc[d],
                  need(
                      ratio
                  )
                  ));
          end else if (!vfree_prev[d]) begin
            floor_beside++;
            check(ratio == floor_ratio[d], $sformatf(
                  "%s: clock launch to %0d beside an open voltage handshake is not the floor %0d",
                  where(s.cycle, d),
                  ratio,
                  floor_ratio[d]
                  ));
          end
          check(vc[d] >= vf[ratio], $sformatf(
                "%s: clock request %0d with acknowledged code %0d below its minimum %0d",
                where(s.cycle, d),
                ratio,
                vc[d],
                vf[ratio]
                ));
        end
      endcase
    end

    // Acknowledges
    if (vreq && vack && !v_acked[d]) begin
      v_acked[d] = 1'b1;
      vc[d] = vcode_open[d];
      if (phase[d] == PhVtop && vcode_open[d] == top()) phase[d] = PhFboot;
      else if (phase[d] == PhSettle) phase[d] = PhRun;
      if (repair[d] && vc[d] >= need(r[d])) begin
        longint unsigned dt = s.cycle - repair_from[d];
        repair[d] = 1'b0;
        info($sformatf("%s: rail repaired to %0d after %0d cycles", where(s.cycle, d), vc[d], dt));
      end
    end
    if (creq && clk_lock && !c_locked[d]) begin
      c_locked[d] = 1'b1;
      r[d] = cratio_open[d];
      if (phase[d] == PhFboot) phase[d] = PhSettle;
    end

    // Acknowledged code against the running ratio
    if (phase[d] == PhRun && !repair[d]) begin
      inv_cycles++;
      checks++;
      if (!(vc[d] >= vf[r[d]]))
        error($sformatf("%s: acknowledged code %0d below minimum %0d of ratio %0d", where(s.cycle, d), vc[d],
                        vf[r[d]], r[d]));
      if (creq && !c_locked[d]) begin
        checks++;
        if (!(vc[d] >= vf[cratio_open[d]]))
          error($sformatf("%s: acknowledged code %0d below minimum %0d of ratio %0d being locked",
                          where(s.cycle, d), vc[d], vf[cratio_open[d]], cratio_open[d]));
      end
    end

    // Free from the cycle after the acknowledge is first seen low
    vfree_prev[d] = !vreq && !vack && !vack_prev[d];
    cfree_prev[d] = !creq && !clk_lock && !lock_prev[d];
    vack_prev[d]  = vack;
    lock_prev[d]  = clk_lock;
    vreq_prev[d]  = vreq;
    creq_prev[d]  = creq;
  endfunction

  virtual function void report();
    $display(
        "%s: %0d checks, %0d errors, %0d voltage and %0d clock launches (%0d raises, %0d lowers, %0d floor beside voltage), %0d checked domain-cycles",
        name, checks, errors, v_launches, c_launches, raises, lowers, floor_beside, inv_cycles);
  endfunction
endclass

// Estimate and window model from the event pins
class slow_est_model;
  kpc_env env;
  int unsigned weight[NumEventsFixed];
  int unsigned shift = 10;
  int unsigned latest[MaxCores];
  longint unsigned strobes = 0;

  function new(kpc_env env);
    this.env = env;
    foreach (weight[e]) weight[e] = 0;
    foreach (latest[c]) latest[c] = 0;
  endfunction

  function int unsigned dyn(logic [NumEventsFixed-1:0][DeltaW-1:0] delta);
    longint unsigned acc = 0;
    foreach (weight[e]) acc += longint'(delta[e]) * weight[e];
    acc = acc >> shift;
    return (acc > 65535) ? 65535 : int'(acc);
  endfunction

  // Follow the strobes; leakage is zero with the reset table
  task automatic run();
    virtual kpc_tb_if vif = env.vif;
    forever begin
      @(posedge env.vif.clk);
      if (!vif.rst_n) begin
        foreach (latest[c]) latest[c] = 0;
        continue;
      end
      foreach (latest[c]) begin
        if (vif.core_in[c].evt_valid) begin
          latest[c] = dyn(vif.core_in[c].evt_delta);
          strobes++;
        end
      end
    end
  endtask

  function longint unsigned dom_pwr(int unsigned d);
    longint unsigned p = 0;
    for (int unsigned c = 4 * d; c < 4 * d + 4; c++) p += latest[c];
    return p;
  endfunction
endclass

// Test base with the slow-path setup steps
class slow_test_base extends kpc_test_base;
  slow_seq_check seq;

  function new(kpc_env env, string name);
    super.new(env, name);
    seq = new();
    env.add_ref_model(seq);
  endfunction

  // Program weights so that the estimate follows the events
  task automatic set_weights(slow_est_model est, int unsigned w = 1024, int unsigned shift = 10);
    for (int e = 0; e < NumEventsFixed; e++) begin
      wr(weight_addr(e), w);
      if (est != null) est.weight[e] = w;
    end
    wr(RegWeightShift, shift);
    if (est != null) est.shift = shift;
  endtask

  // Read a domain operating point
  task automatic read_state(int unsigned d, output int unsigned ratio, output int unsigned vcode,
                            output bit f_busy);
    logic [31:0] v;
    rd(dom_addr(d, DomState), v);
    ratio  = v[5:0];
    f_busy = v[16];
    vcode  = v[31:24];
  endtask

  // Enable DVFS and wait for every domain to leave resynchronization
  task automatic enable_dvfs(int unsigned extra_ctrl = 0, int unsigned timeout = 20000);
    longint unsigned t0 = env.vif.cycle;
    wr(RegCtrl, (1 << CtrlDvfsEn) | extra_ctrl);
    forever begin
      bit all_run = 1'b1;
      env.wait_cycles(50);
      env.flush();
      foreach (seq.phase[d]) if (seq.phase[d] != slow_seq_check::PhRun) all_run = 1'b0;
      if (all_run) break;
      if (env.vif.cycle - t0 > timeout) begin
        error($sformatf("domains not resynchronized %0d cycles after the enable", timeout));
        break;
      end
    end
    progress($sformatf(
             "DVFS enabled, every domain resynchronized after %0d cycles", env.vif.cycle - t0));
  endtask

  // Disable DVFS and wait for the sequencer to go idle
  task automatic disable_dvfs(int unsigned extra_ctrl = 0, int unsigned timeout = 20000);
    logic [31:0] v;
    longint unsigned t0 = env.vif.cycle;
    wr(RegCtrl, extra_ctrl);
    forever begin
      rd(RegStatus, v);
      if (!v[StatusDvfsActive]) break;
      if (env.vif.cycle - t0 > timeout) begin
        error("STATUS.DVFS_ACTIVE still high after the disable");
        break;
      end
      env.wait_cycles(20);
    end
  endtask

  // Wait until every domain runs at the ratio and code expected
  task automatic wait_settled(int unsigned ratio[MaxDomains], int unsigned timeout, string what);
    longint unsigned t0 = env.vif.cycle;
    forever begin
      bit ok = 1'b1;
      env.wait_cycles(20);
      env.flush();
      foreach (ratio[d]) begin
        if (env.cg[d].ratio_now != ratio[d] || seq.r[d] != ratio[d] || seq.vc[d] != seq.need(
                ratio[d]
            ) || env.vif.vr_req[d].req || env.vif.cg_req[d].req)
          ok = 1'b0;
      end
      if (ok) break;
      if (env.vif.cycle - t0 > timeout) begin
        foreach (ratio[d])
        check(env.cg[d].ratio_now == ratio[d] && seq.vc[d] == seq.need(ratio[d]), $sformatf(
              "%s: domain %0d at ratio %0d code %0d after %0d cycles, expected ratio %0d code %0d",
              what,
              d,
              env.cg[d].ratio_now,
              seq.vc[d],
              timeout,
              ratio[d],
              seq.need(
                  ratio[d]
              )
              ));
        return;
      end
    end
    check(1'b1, what);
    progress($sformatf("%s: settled after %0d cycles", what, env.vif.cycle - t0));
  endtask

  // Wait for period strobes of the timebase, from the register reference
  task automatic wait_periods(int unsigned n);
    longint unsigned p0;
    env.flush();
    p0 = env.reg_ref.periods;
    while (env.reg_ref.periods < p0 + n) begin
      env.wait_cycles(100);
      env.flush();
    end
  endtask
endclass
