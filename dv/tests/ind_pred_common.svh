// Droop prediction test helpers

`ifndef IND_PRED_COMMON_SVH
`define IND_PRED_COMMON_SVH
`include "ind_common.svh"
`include "ind_droop_model.svh"
`include "ind_pred_model.svh"
`include "ind_ramp_model.svh"

// Test base: droop, prediction and dispatch models checked at the pins in every cycle
class ind_pred_base extends ind_test_base;
  localparam int unsigned PeriodCycles = 4000;

  ind_droop_model dm;
  ind_pred_model pm;
  ind_pred_count_model pc;
  ind_ramp_model ramp;

  longint unsigned first_boundary;
  int unsigned base_count = 24;
  int unsigned margin[3] = '{12, 8, 4};
  int unsigned hyst = 2;
  int unsigned nominal = 40;
  int unsigned mode_action = 0;
  int unsigned ramp_interval = 0;

  // Episode figures
  int unsigned episodes = 0;
  int unsigned warned = 0;       // episodes with the prediction limit before any stretch
  int unsigned warn_sum = 0;     // cycles from the first prediction limit to the first stretch
  int unsigned predicted = 0;

  function new(kpc_env env, string name);
    super.new(env, name);
    dm = new(env.reg_ref);
    env.add_ref_model(dm);
    pm = new(env.reg_ref);
    env.add_ref_model(pm);
    pc = new(pm, env.reg_ref);
    env.add_ref_model(pc);
    ramp = new(cap, null);
    ramp.idroop = dm;
    ramp.ipred = pm;
    env.add_ref_model(ramp);
    env.cov.pred = pm;
    env.cov.pred_droop = dm;
    env.cov.release_model = dm;
  endfunction

  // Count that requests exactly this level with the programmed thresholds
  function int unsigned count_for_level(int unsigned level);
    case (level)
      0: return 63;
      1: return base_count + margin[1] + 1;
      2: return base_count + margin[2] + 1;
      default: return base_count + margin[2] - 2;
    endcase
  endfunction

  function void force_cores(int unsigned first, int unsigned last, int count);
    for (int unsigned c = first; c <= last; c++) env.det[c].force_count = count;
  endfunction

  function logic [31:0] droop_thr_value();
    return {2'b0, 6'(hyst), 2'b0, 6'(margin[2]), 2'b0, 6'(margin[1]), 2'b0, 6'(margin[0])};
  endfunction

  function logic [31:0] pred_word(int unsigned hold, int unsigned thr, int unsigned entry);
    return (32'(entry & 3) << 28) | (32'(thr & 32'h3FF) << 16) | 32'(hold & 32'hFFFF);
  endfunction

  function logic [31:0] mode_word(bit pred_en);
    return 32'h100 | 32'(mode_action << 4) | (32'(pred_en) << ModePredEn);
  endfunction

  // Next period boundary at or after a cycle
  function longint unsigned next_boundary(longint unsigned after);
    longint unsigned b = first_boundary;
    while (b < after) b += PeriodCycles;
    return b;
  endfunction

  // Wait until a cycle has started
  task automatic wait_until(longint unsigned cycle);
    while (env.vif.cycle < cycle) env.wait_cycles(1);
  endtask

  // Reset with every core in slot mode, the slow limits at 15 and the short timebase.
  // With droop_path the detectors follow the rail and droop response is on.
  task automatic pred_setup(bit droop_path, bit enable, int unsigned demand = 2, int traffic_first = -1,
                            int traffic_last = -1);
    foreach (env.core[c]) env.core[c].use_slots(demand, 4);
    for (int c = traffic_first; c >= 0 && c <= traffic_last; c++) env.core[c].set_traffic(1'b1);
    foreach (env.det[c]) begin
      env.det[c].zero_count = '{default: base_count};
      env.det[c].force_count = droop_path ? -1 : 63;
      env.det[c].bubble_pct = droop_path ? 10 : 0;
    end
    ind_start();
    first_boundary = env.release_cycle + 39999;

    // Idle threshold first, before the first estimate can mark a core idle
    wr(RegIdleThr, 0);
    wr(RegRampInterval, ramp_interval);
    wr(RegStaggerInterval, 0);
    short_timebase(200, 20);
    for (int d = 0; d < int'(MaxDomains); d++) begin
      wr(dom_addr(d, DomDroopThr), droop_thr_value());
      wr(dom_addr(d, DomHoldTime), 16);
      for (int i = 0; i < int'(BaselineEntries); i++) wr(baseline_addr(d, i), base_count);
    end
    wr(RegMode, mode_word(enable));
    env.wait_cycles(300);
    if (droop_path) env.calibrate_detectors(nominal);
    wr(RegCtrl, 32'h1);
    progress($sformatf("slot mode at demand %0d, droop path %s, ramp interval %0d, prediction %s from the first boundary at cycle %0d",
                       demand, droop_path ? string'("on the rail") : string'("on forced codes"), ramp_interval,
                       enable ? string'("enabled") : string'("disabled"),
                       first_boundary));
    wait_until(first_boundary + 2);
  endtask

  // Load step on cores first..last from the next cycle
  function void load_step(int unsigned first, int unsigned last, int unsigned from, int unsigned to,
                          int unsigned rise);
    for (int unsigned c = first; c <= last; c++) env.core[c].load_step(from, to, rise, env.vif.cycle + 1);
  endfunction

  function void traffic(int unsigned first, int unsigned last, bit on);
    for (int unsigned c = first; c <= last; c++) env.core[c].set_traffic(on);
  endfunction

  // Watch a domain after a step: first cycle with a dispatch pin below 15 and first stretch
  task automatic watch_episode(int unsigned d, int unsigned span, string what);
    longint unsigned t0 = env.vif.cycle;
    longint unsigned t_lim = 0, t_str = 0;
    bit seen_lim = 1'b0, seen_str = 1'b0;
    for (int n = 0; n < int'(span); n++) begin
      env.wait_cycles(1);
      for (int c = 4 * d; c < 4 * d + 4; c++) begin
        if (!seen_lim && env.vif.core_out[c].dispatch < 15) begin
          seen_lim = 1'b1;
          t_lim = env.vif.cycle;
        end
        if (!seen_str && env.vif.core_out[c].stretch != 0) begin
          seen_str = 1'b1;
          t_str = env.vif.cycle;
        end
      end
    end
    episodes++;
    if (seen_lim) predicted++;
    if (seen_lim && (!seen_str || t_str > t_lim)) begin
      warned++;
      if (seen_str) warn_sum += int'(t_str - t_lim);
    end
    progress($sformatf("%s: dispatch limit %s, first stretch %s", what,
                       seen_lim ? $sformatf("%0d cycles after the step", t_lim - t0) : "not seen",
                       seen_str ? $sformatf("%0d cycles after the step", t_str - t0) : "not seen"));
  endtask

  // Read a prediction counter and queue the value for the counter model
  task automatic read_pred_counter(int unsigned index, string what);
    logic [31:0] v;
    axi_access_t acc;
    rd(counter_addr(index), v);
    acc = env.axi.last_read;
    if (acc.status != AxiOkay) return;
    check(acc.resp_cycle - acc.hs_cycle >= 5 && acc.resp_cycle - acc.hs_cycle <= 7,
          $sformatf("%s: counter %0d read RVALID %0d cycles after AR, expected 5 to 7", what, index,
                    acc.resp_cycle - acc.hs_cycle));
    pc.add_read(acc.hs_cycle, index, v, what);
  endtask

  // Read with the AR handshake in a given cycle, from the negedge of an earlier cycle
  task automatic read_pred_counter_at(int unsigned index, longint unsigned ar_cycle, string what, output bit hit);
    int unsigned delay_max = env.axi.valid_delay_max;
    hit = 1'b0;
    @(negedge env.vif.clk);
    if (env.vif.cycle + 1 > ar_cycle) return;
    while (env.vif.cycle + 1 < ar_cycle) @(negedge env.vif.clk);
    env.axi.valid_delay_max = 0;
    read_pred_counter(index, what);
    env.axi.valid_delay_max = delay_max;
    hit = (env.axi.last_read.hs_cycle == ar_cycle);
  endtask

  // Every prediction counter, events and level cycles of each domain
  task automatic read_pred_counters(string what);
    for (int i = 0; i < int'(ind_pred_count_model::Count); i++) read_pred_counter(CntPredEvt + i, what);
  endtask

  // Model figures so far
  function void pred_progress(string what);
    env.flush();
    progress($sformatf("%s: %0d entries, %0d raises, %0d release steps, %0d mask starts, %0d latencies (max %0d edges), %0d prediction-held and %0d paced-release core-cycles, %0d errors",
                       what, pm.entries, pm.raises, pm.steps_down, pm.mask_starts, pm.latencies, pm.max_latency,
                       ramp.pred_limited, ramp.pred_ramping, pm.errors + pc.errors + ramp.errors + dm.errors));
  endfunction

  // Every test must reach the pins with the predictor, and the counters must follow it
  task automatic pred_final(int unsigned min_entries, int unsigned min_held);
    read_pred_counters("final");
    env.flush();
    progress($sformatf("prediction counters: %0d reads checked, %0d non-zero, largest %0d events and %0d level cycles",
                       pc.reads_checked, pc.nonzero_reads, pc.max_events, pc.max_level_cycles));
    check(pc.reads_checked >= ind_pred_count_model::Count && pc.nonzero_reads > 0,
          $sformatf("%0d prediction counter reads checked, %0d of them non-zero", pc.reads_checked, pc.nonzero_reads));
    progress($sformatf("%0d cycles checked by the prediction model, %0d dispatch pin checks by the ramp model",
                       pm.cycles, ramp.checks));
    check(pm.cycles > 0 && ramp.checks > 0, "the models checked nothing");
    check(pm.entries >= min_entries, $sformatf("only %0d prediction entries, expected at least %0d", pm.entries,
                                               min_entries));
    check(ramp.pred_limited >= min_held, $sformatf("only %0d core-cycles held by the prediction limit, expected at least %0d",
                                                   ramp.pred_limited, min_held));
    span_report();
  endtask
endclass

`endif
