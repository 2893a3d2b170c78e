// Sequencer decision rules

`ifndef IND_SEQ_RULES_SVH
`define IND_SEQ_RULES_SVH
`include "pwr_common.svh"

import kpc_ind_pkg::*;

class ind_seq_rules extends pwr_test_base;
  typedef enum int {
    PhaseVtop,
    PhaseFboot,
    PhaseSettle,
    PhaseRun
  } phase_e;

  // Decided launch
  typedef struct {
    bit voltage;
    bit clock;
    int value;
    string rule;
  } launch_t;

  // Domain state from the pins
  phase_e phase[MaxDomains];
  int vc[MaxDomains];
  int ratio[MaxDomains];
  int ratio_req[MaxDomains];
  bit f_busy[MaxDomains];
  int q_req[MaxDomains];
  bit armed[MaxDomains];
  bit vr_req_last[MaxDomains];
  bit cg_req_last[MaxDomains];
  bit vr_ack_last[MaxDomains];
  bit cg_ack_last[MaxDomains];
  launch_t expect_old[MaxDomains];
  launch_t expect_new[MaxDomains];
  bit have_expect[MaxDomains];
  bit held_old[MaxDomains];
  bit held_new[MaxDomains];
  bit peak_cur[MaxDomains];
  bit peak_last[MaxDomains];
  int therm_ceil[MaxDomains];
  int therm_floor[MaxDomains];
  bit model_on = 1'b0;
  longint unsigned quiet_until = 0;
  virtual kpc_ind_probe_if q;

  // Handshake ages
  bit v_launched[MaxDomains];
  bit c_launched[MaxDomains];
  longint unsigned v_rise_cycle[MaxDomains];
  longint unsigned c_rise_cycle[MaxDomains];
  longint unsigned timeout_cycles = 0;
  longint unsigned timeout_checks = 0;

  // Figures
  int unsigned launches[string];
  longint unsigned decisions = 0;
  int unsigned holds_seen = 0;
  int unsigned peak_blocks = 0;
  int unsigned stretch_blocks = 0;

  // Running state and raise
  bit running = 1'b0;
  bit raise_window = 1'b0;
  bit any_open = 1'b0;
  int unsigned enables = 0;
  int unsigned stops = 0;
  longint unsigned active_checks = 0;
  int unsigned stretch_cycles = 0;
  int unsigned errors_reported = 0;

  function new(kpc_env env);
    super.new(env, "ind_seq_rules");
  endfunction

  function void fail(string msg);
    errors_reported++;
    if (errors_reported <= 20) error(msg);
    else errors++;
  endfunction

  // Required code, reset table
  function int need(int r);
    int v = int'(vf_reset(r)) + int'(p.glob.vf_guard);
    return (v > 255) ? 255 : v;
  endfunction

  function int target(int unsigned d, int q);
    if (p.dom_floor[d]) return therm_floor[d];
    if (p.dom_warn[d]) return (q < therm_ceil[d]) ? q : therm_ceil[d];
    return q;
  endfunction

  // First matching rule
  function launch_t decide(int unsigned d, int q, bit v_free, bit c_free, bit peak_hold);
    launch_t l;
    int t = target(d, q);
    int r = ratio[d];
    int top = need(63);
    bit both = v_free && c_free;
    l.voltage = 1'b0;
    l.clock = 1'b0;
    l.value = 0;
    l.rule = "none";
    case (phase[d])
      PhaseVtop: begin
        if (both) begin
          l.voltage = 1'b1;
          l.value = top;
          l.rule = "S1";
        end
      end
      PhaseFboot: begin
        if (p.dom_floor[d] && c_free && vc[d] >= top) begin
          l.clock = 1'b1;
          l.value = therm_floor[d];
          l.rule  = "F";
        end else if (both && vc[d] < top) begin
          l.voltage = 1'b1;
          l.value = top;
          l.rule = "S1";
        end else if (both) begin
          l.clock = 1'b1;
          l.value = 20;
          l.rule  = "S2";
        end
      end
      default: begin
        if (p.dom_floor[d] && c_free && therm_floor[d] < r) begin
          l.clock = 1'b1;
          l.value = therm_floor[d];
          l.rule  = "F";
        end else if (phase[d] == PhaseSettle) begin
          if (both) begin
            l.voltage = 1'b1;
            l.value = need(r);
            l.rule = "S3";
          end
        end else
        if (!both) begin
        end else if (vc[d] < need(r)) begin
          l.voltage = 1'b1;
          l.value = need(r);
          l.rule = "1";
        end else if (t > r && !peak_hold && vc[d] < need(t)) begin
          l.voltage = 1'b1;
          l.value = need(t);
          l.rule = "2";
        end else if (t > r && !peak_hold && !p.dom_stretch[d]) begin
          l.clock = 1'b1;
          l.value = t;
          l.rule  = "3";
        end else if (t < r) begin
          l.clock = 1'b1;
          l.value = t;
          l.rule  = "4";
        end else if (t == r && vc[d] > need(r)) begin
          l.voltage = 1'b1;
          l.value = need(r);
          l.rule = "5";
        end
      end
    endcase
    return l;
  endfunction

  function bit held_of(int unsigned d, int q, bit peak_hold);
    int t = target(d, q);
    return (t < q) || (t > ratio[d] && (p.dom_stretch[d] || peak_hold));
  endfunction

  function bit same(launch_t l, bit v_rise, bit c_rise, int value);
    if (l.rule == "any") return 1'b1;
    if (l.voltage != v_rise || l.clock != c_rise) return 1'b0;
    return !(v_rise || c_rise) || l.value == value;
  endfunction

  function string show(launch_t l);
    if (l.voltage) return $sformatf("voltage to %0d (rule %s)", l.value, l.rule);
    if (l.clock) return $sformatf("clock to %0d (rule %s)", l.value, l.rule);
    return "no launch";
  endfunction

  virtual function void on_cycle(longint unsigned t);
    if (!model_on) return;
    any_open = 1'b0;
    for (int d = 0; d < int'(MaxDomains); d++) begin
      vr_req_t vreq = env.vif.vr_req[d];
      cg_req_t creq = env.vif.cg_req[d];
      bit vack = env.vif.vr_rsp[d].ack;
      bit lock = env.vif.cg_rsp[d].lock;
      bit v_rise = vreq.req && !vr_req_last[d];
      bit c_rise = creq.req && !cg_req_last[d];
      bit peak_hold;
      bit v_free;
      bit c_free;

      // Check the timeout
      if (v_rise) begin
        v_launched[d]   = 1'b1;
        v_rise_cycle[d] = t;
      end
      if (c_rise) begin
        c_launched[d]   = 1'b1;
        c_rise_cycle[d] = t;
      end
      begin
        longint unsigned hs = p.glob.hs_timeout;
        bit v_open = v_launched[d] && (vreq.req || vr_ack_last[d]);
        bit c_open = c_launched[d] && (creq.req || cg_ack_last[d]);
        bit late = hs != 0 && ((v_open && t - v_rise_cycle[d] >= hs) || (c_open && t - c_rise_cycle[d] >= hs));
        if (v_open || c_open) any_open = 1'b1;
        if (t > quiet_until) begin
          timeout_checks++;
          if (late) timeout_cycles++;
          if (q.timeout[d] != late)
            fail($sformatf(
                 "cycle %0d: domain %0d timeout %0d, expected %0d (hs_timeout %0d, voltage open %0d age %0d, clock open %0d age %0d)",
                 t,
                 d,
                 q.timeout[d],
                 late,
                 hs,
                 v_open,
                 t - v_rise_cycle[d],
                 c_open,
                 t - c_rise_cycle[d]
                 ));
        end
      end

      // Mark the clock request busy
      if (c_rise) begin
        ratio_req[d] = creq.ratio;
        f_busy[d] = 1'b1;
      end

      // Check the operating point
      if (p.dom_state[d].vcode != vcode_t'(vc[d]) || p.dom_state[d].ratio != ratio_t'(ratio[d]) ||
          p.dom_state[d].f_busy != f_busy[d] || p.dom_state[d].ratio_next != ratio_t'(f_busy[d] ? ratio_req[d] : ratio[d]))
        fail($sformatf(
             "cycle %0d: domain %0d state ratio %0d next %0d busy %0d code %0d, pins give %0d %0d %0d %0d",
             t,
             d,
             p.dom_state[d].ratio,
             p.dom_state[d].ratio_next,
             p.dom_state[d].f_busy,
             p.dom_state[d].vcode,
             ratio[d],
             f_busy[d] ? ratio_req[d] : ratio[d],
             f_busy[d],
             vc[d]
             ));

      // Check the last decision
      if (have_expect[d] && t > quiet_until) begin
        bit v_ok = same(
            expect_old[d], v_rise, c_rise, v_rise ? int'(vreq.code) : int'(creq.ratio)
        ) || same(
            expect_new[d], v_rise, c_rise, v_rise ? int'(vreq.code) : int'(creq.ratio)
        );
        decisions++;
        if (!v_ok)
          fail($sformatf(
               "cycle %0d: domain %0d (phase %s) launched %s, the rules give %s",
               t,
               d,
               phase[d].name(),
               v_rise ? $sformatf(
                   "voltage to %0d", vreq.code
               ) : (c_rise ? $sformatf(
                   "clock to %0d", creq.ratio
               ) : "nothing"),
               show(
                   expect_old[d]
               )
               ));
        else if (v_rise || c_rise) begin
          string rule = same(
              expect_old[d], v_rise, c_rise, v_rise ? int'(vreq.code) : int'(creq.ratio)
          ) ? expect_old[d].rule : expect_new[d].rule;
          if (launches.exists(rule)) launches[rule]++;
          else launches[rule] = 1;
        end
        if (p.seq_dom_held[d] != held_old[d] && p.seq_dom_held[d] != held_new[d])
          fail($sformatf("cycle %0d: domain %0d held %0d, expected %0d", t, d, p.seq_dom_held[d], held_old[d]));
        if (p.seq_dom_held[d]) holds_seen++;
      end
      have_expect[d] = 1'b0;
      if (v_rise || c_rise) armed[d] = 1'b1;

      // Decide this cycle
      peak_hold = p.seq_peak_thr[d] || peak_cur[d] || peak_last[d];
      v_free = !vreq.req && !vr_ack_last[d] && !vack;
      c_free = !creq.req && !cg_ack_last[d] && !lock;
      if (armed[d] && !p.glob.dvfs_en) begin
        // Expect no launch
        expect_old[d] = decide_none();
        expect_new[d] = decide_none();
        held_old[d] = held_of(d, q_req[d], peak_hold);
        held_new[d] = held_of(d, p.ratio_valid ? int'(p.dom_ratio[d]) : q_req[d], peak_hold);
        have_expect[d] = 1'b1;
      end else if (armed[d] && !p.dvfs_active) begin
        // Check only held in a raise
        expect_old[d] = decide_none();
        expect_old[d].rule = "any";
        expect_new[d] = expect_old[d];
        held_old[d] = held_of(d, q_req[d], peak_hold);
        held_new[d] = held_of(d, p.ratio_valid ? int'(p.dom_ratio[d]) : q_req[d], peak_hold);
        have_expect[d] = 1'b1;
      end else if (armed[d] && p.glob.dvfs_en && p.dvfs_active) begin
        int q_new = p.ratio_valid ? int'(p.dom_ratio[d]) : q_req[d];
        expect_old[d] = decide(d, q_req[d], v_free, c_free, peak_hold);
        expect_new[d] = decide(d, q_new, v_free, c_free, peak_hold);
        held_old[d] = held_of(d, q_req[d], peak_hold);
        held_new[d] = held_of(d, q_new, peak_hold);
        have_expect[d] = 1'b1;
        if (peak_hold && target(d, q_req[d]) > ratio[d] && both_free(v_free, c_free)) peak_blocks++;
        if (!peak_hold && p.dom_stretch[d] && target(
                d, q_req[d]
            ) > ratio[d] && both_free(
                v_free, c_free
            ) && vc[d] >= need(
                target(d, q_req[d])
            ))
          stretch_blocks++;
        if (p.dom_stretch[d]) stretch_cycles++;
      end

      // Update the state
      if (vreq.req && vack) begin
        vc[d] = vreq.code;
        if (phase[d] == PhaseVtop) phase[d] = PhaseFboot;
        else if (phase[d] == PhaseSettle) phase[d] = PhaseRun;
      end
      if (creq.req && lock && f_busy[d]) begin
        ratio[d]  = creq.ratio;
        f_busy[d] = 1'b0;
        if (phase[d] == PhaseFboot) phase[d] = PhaseSettle;
      end
      if (p.ratio_valid) q_req[d] = p.dom_ratio[d];
      peak_cur[d] |= p.seq_peak_thr[d];
      if (p.tick.period) begin
        peak_last[d] = peak_cur[d];
        peak_cur[d]  = 1'b0;
      end
      vr_req_last[d] = vreq.req;
      cg_req_last[d] = creq.req;
      vr_ack_last[d] = vack;
      cg_ack_last[d] = lock;
    end

    // Check active_o
    if (!raise_window) begin
      active_checks++;
      if (p.dvfs_active != running)
        fail($sformatf("cycle %0d: active %0d, the sequencer is %s", t, p.dvfs_active, running ? "running" : "stopped"
             ));
    end else if (p.dvfs_active) raise_window = 1'b0;

    // Update the running state
    if (p.glob.dvfs_en) begin
      if (!running) begin
        enables++;
        raise_window = !all_ready();
      end
      running = 1'b1;
    end else if (running && !any_open) begin
      running = 0;
      stops++;
      raise_window = 1'b0;
    end
  endfunction

  // Check readiness at an enable
  function bit all_ready();
    foreach (phase[d]) begin
      if (phase[d] == PhaseFboot && vc[d] < need(63)) return 1'b0;
      if ((phase[d] == PhaseSettle || phase[d] == PhaseRun) && vc[d] < need(ratio[d])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function launch_t decide_none();
    launch_t l;
    l.voltage = 1'b0;
    l.clock = 1'b0;
    l.value = 0;
    l.rule = "none";
    return l;
  endfunction

  static function bit both_free(bit a, bit b);
    return a && b;
  endfunction

  // Write without checks nearby
  task automatic quiet_wr(logic [15:0] addr, logic [31:0] data);
    quiet_until = 64'hFFFF_FFFF_FFFF_FFFF;
    pwr_wr(addr, data);
    quiet_until = env.vif.cycle + 4;
  endtask

  task automatic set_therm_ratio(int unsigned d, int ceil, int floor);
    quiet_wr(dom_addr(d, DomThermRatio), 32'(ceil) | (32'(floor) << 8));
    therm_ceil[d]  = ceil;
    therm_floor[d] = floor;
  endtask

  virtual task run();
    progress("reset; the model follows every domain from reset on the reset V/F table");
    foreach (phase[d]) begin
      phase[d] = PhaseVtop;
      vc[d] = 255;
      ratio[d] = 20;
      ratio_req[d] = 20;
      f_busy[d] = 1'b0;
      q_req[d] = 20;
      armed[d] = 1'b0;
      have_expect[d] = 1'b0;
      vr_req_last[d] = 1'b0;
      cg_req_last[d] = 1'b0;
      vr_ack_last[d] = 1'b0;
      cg_ack_last[d] = 1'b0;
      peak_cur[d] = 1'b0;
      peak_last[d] = 1'b0;
      therm_ceil[d] = 16;
      therm_floor[d] = 8;
    end
    pwr_start();
    q = kpc_ind_pkg::ind_probe;
    if (q == null) begin
      error("independent-check probe not bound, compile with dv/ref/kpc_ref.f");
      return;
    end
    foreach (v_launched[d]) begin
      v_launched[d] = 1'b0;
      c_launched[d] = 1'b0;
    end
    model_on = 1'b1;
    pwr_timebase(200, 20);
    program_weights();
    foreach (env.core[c]) env.core[c].set_activity(0.5);
    foreach (env.therm[s]) env.therm[s].force_code = 1500;
    pwr_wr(RegVfGuard, 2);
    pwr_wr(RegHsTimeout, 3000);
    pwr_wr(RegRatioLimits, 32'h0000_1808);
    // Hold detectors above the thresholds
    foreach (env.det[c]) env.det[c].force_count = 60;
    set_ctrl(1'b0, 1'b1, 1'b0, 1'b1);
    progress("DVFS and droop response enabled with capping off, so every period publishes the ceiling ratio");
    wait_periods(2);

    for (int unsigned k = 0; k < 24; k++) begin
      int unsigned d = $urandom_range(0, MaxDomains - 1);
      int unsigned pick = $urandom_range(0, 9);
      // Draw one disturbance
      pwr_wr(RegRatioLimits, 32'h0000_0008 | ($urandom_range(8, 48) << 8));
      set_therm_ratio(d, $urandom_range(10, 40), $urandom_range(6, 14));
      for (int s = 0; s < int'(MaxCores); s++) env.therm[s].force_code = 1500;
      if (pick < 3) begin
        for (int k2 = 0; k2 < 4; k2++) env.therm[4*d+k2].force_code = 3200;
      end else if (pick < 5) begin
        for (int k2 = 0; k2 < 4; k2++) env.therm[4*d+k2].force_code = 3700;
      end else if (pick < 6) begin
        env.platform.set_prochot(1'b1, 700);
      end else if (pick < 8) begin
        quiet_wr(dom_addr(d, DomPeakLimit), 1);
      end else if (pick < 9) begin
        pwr_wr(RegVfGuard, $urandom_range(0, 12));
      end
      // Droop one domain early
      begin
        int unsigned ds = $urandom_range(0, MaxDomains - 1);
        env.wait_cycles($urandom_range(0, 300));
        for (int k2 = 0; k2 < 4; k2++) env.det[4*ds+k2].force_count = 0;
        env.wait_cycles($urandom_range(200, 1500));
        for (int k2 = 0; k2 < 4; k2++) env.det[4*ds+k2].force_count = 60;
        env.wait_cycles($urandom_range(500, 1500));
      end
      // Disable DVFS briefly
      if (k % 5 == 4) begin
        set_ctrl(1'b0, 1'b0, 1'b0, 1'b1);
        env.wait_cycles($urandom_range(1, 1200));
        set_ctrl(1'b0, 1'b1, 1'b0, 1'b1);
      end
      // Shorten the timeout
      if (k % 3 == 1) quiet_wr(RegHsTimeout, $urandom_range(0, 3) == 0 ? 0 : $urandom_range(20, 300));
      else if (k % 3 == 2) quiet_wr(RegHsTimeout, 3000);
      if (pick == 5) env.platform.set_prochot(1'b0, 300);
      if (pick == 6 || pick == 7) quiet_wr(dom_addr(d, DomPeakLimit), 16'hFFFF);
      // Raise the guardband under running rails once PROCHOT is released, so that rule 1 repairs them, and
      // lower it later. The rules read the guardband of each cycle, so these writes need no quiet window.
      if (k == 10) pwr_wr(RegVfGuard, 14);
      if (k == 16) pwr_wr(RegVfGuard, 1);
      wait_periods(1);
      if (k % 4 == 3) begin
        string line = "";
        foreach (launches[r]) line = {line, $sformatf(" %s:%0d", r, launches[r])};
        progress($sformatf(
                 "period %0d: %0d decisions checked, launches by rule%s, %0d held cycles, %0d peak-held raises",
                 k + 1,
                 decisions,
                 line,
                 holds_seen,
                 peak_blocks
                 ));
      end
    end
    model_on = 1'b0;
    if (errors_reported > 20) progress($sformatf("%0d mismatches in all, the first 20 reported", errors_reported));
    foreach (phase[d]) check(phase[d] == PhaseRun, $sformatf("domain %0d never reached RUN", d));
    check(launches.exists("1") && launches.exists("F") && launches.exists("2") && launches.exists("3"
          ) && launches.exists("4") && launches.exists("5"), "rules 1, F, 2, 3, 4 and 5 not all reached");
    check(peak_blocks > 0, "no raise held by a peak throttle");
    progress($sformatf("%0d stretch cycles, %0d clock raises held by a stretch", stretch_cycles, stretch_blocks));
    progress($sformatf("%0d enables, %0d stops, active checked in %0d cycles", enables, stops, active_checks));
    check(enables >= 4 && stops >= 1, "DVFS enable and stop not reached");
    check(stretch_blocks > 0, "no clock raise held by a stretch");
    progress($sformatf("timeout checked in %0d domain-cycles, high in %0d", timeout_checks, timeout_cycles));
    check(timeout_cycles > 0, "no handshake reached the timeout");
  endtask
endclass

`endif
