// Droop, counter and estimator-edge test helpers

`ifndef IND_DROOP_COMMON_SVH
`define IND_DROOP_COMMON_SVH
`include "ind_common.svh"
`include "ind_droop_model.svh"
`include "ind_ramp_model.svh"

import kpc_ind_pkg::*;

// Estimator outputs and event deltas of one cycle
typedef struct {
  bit                  valid;
  logic [MaxCores-1:0] idle;
  logic [MaxCores-1:0] overrun;
  logic [NumEventsFixed-1:0][DeltaW-1:0] delta[MaxCores];
} ind_est_probe_t;

// Records the estimator flags and the delta pins at every rising edge
class ind_est_capture;
  kpc_env env;
  virtual kpc_ind_probe_if q;
  ind_est_probe_t rec[longint unsigned];

  function new(kpc_env env);
    this.env = env;
  endfunction

  task automatic run();
    virtual kpc_tb_if vif = env.vif;
    q = kpc_ind_pkg::ind_probe;
    forever begin
      ind_est_probe_t r;
      @(posedge env.vif.clk);
      r.valid = 1'b1;
      r.idle = q.idle;
      r.overrun = q.overrun;
      foreach (r.delta[c]) r.delta[c] = vif.core_in[c].evt_delta;
      rec[vif.cycle] = r;
      if (vif.cycle >= 4096 && rec.exists(vif.cycle - 4096)) rec.delete(vif.cycle - 4096);
    end
  endtask

  function ind_est_probe_t take(longint unsigned cycle);
    ind_est_probe_t r;
    r.valid = 1'b0;
    if (rec.exists(cycle)) r = rec[cycle];
    return r;
  endfunction
endclass

// Test base: droop and ramp models, counter reads and directed droop codes
class ind_droop_base extends ind_test_base;
  ind_droop_model dm;
  ind_count_model cm;
  ind_ramp_model ramp;
  ind_release_check rc;
  ind_est_capture ecap;

  // Thresholds programmed by program_droop
  int unsigned base_count = 20;
  int unsigned margin[3] = '{12, 8, 4};
  int unsigned hyst = 2;

  // Counter read latency, AR handshake to RVALID
  int unsigned rvalid_at[int];

  function new(kpc_env env, string name, bit with_counters = 1'b1);
    super.new(env, name);
    ecap = new(env);
    dm = new(env.reg_ref);
    env.add_ref_model(dm);
    env.cov.release_model = dm;
    rc = new(env.reg_ref);
    env.add_ref_model(rc);
    if (with_counters) begin
      cm = new(dm);
      env.add_ref_model(cm);
    end
    ramp = new(cap, null);
    ramp.idroop = dm;
    env.add_ref_model(ramp);
  endfunction

  // Reset, start the probe captures and hold every detector at the full count
  task automatic droop_start();
    foreach (env.det[c]) env.det[c].force_count = 63;
    fork
      ecap.run();
    join_none
    ind_start();
  endtask

  function logic [31:0] droop_thr_value();
    return {2'b0, 6'(hyst), 2'b0, 6'(margin[2]), 2'b0, 6'(margin[1]), 2'b0, 6'(margin[0])};
  endfunction

  // Count that requests a level with the programmed thresholds, whatever the hysteresis state
  function int unsigned count_for_level(int unsigned level);
    case (level)
      0: return 63;
      1: return base_count + margin[1] + hyst;
      2: return base_count + margin[2] + hyst;
      default: return (base_count + margin[2] > 1) ? base_count + margin[2] - 2 : 0;
    endcase
  endfunction

  // Any count near the thresholds, hysteresis bands included
  function int unsigned random_count();
    if ($urandom_range(0, 3) == 0) return $urandom_range(0, 63);
    return $urandom_range(base_count, base_count + margin[0] + hyst + 1);
  endfunction

  function void force_core(int unsigned c, int unsigned count);
    env.det[c].force_count = count;
  endfunction

  function void force_cores(int unsigned first, int unsigned last, int unsigned count);
    for (int unsigned c = first; c <= last; c++) env.det[c].force_count = count;
  endfunction

  // Uniform baseline table and thresholds, with droop_en clear
  task automatic program_droop(int unsigned max_hold = 80);
    int unsigned holds[MaxDomains];
    for (int d = 0; d < int'(MaxDomains); d++) begin
      holds[d] = $urandom_range(0, max_hold);
      wr(dom_addr(d, DomDroopThr), droop_thr_value());
      wr(dom_addr(d, DomHoldTime), holds[d]);
      wr(dom_addr(d, DomPropCeil), $urandom_range(0, 3));
      for (int i = 0; i < int'(BaselineEntries); i++) wr(baseline_addr(d, i), base_count);
    end
    random_stagger(holds[$urandom_range(0, MaxDomains - 1)]);
  endtask

  // Release stagger against the hold time of one domain
  task automatic random_stagger(int unsigned hold_time);
    int unsigned stagger = ind_droop_model::random_stagger(hold_time);
    wr(RegReleaseStagger, stagger);
    progress($sformatf("release stagger %0d against a hold time of %0d", stagger, hold_time));
  endtask

  // Release figures of the level model and the pin checks
  function void release_report();
    env.flush();
    progress($sformatf("release: %0d steps in the model (%0d with the stagger off), %0d waits for the slot, slot grants at positions 0 to 3: %0d %0d %0d %0d",
                       dm.release_steps, dm.unstaggered_steps, dm.wait_starts, dm.grants_at[0], dm.grants_at[1],
                       dm.grants_at[2], dm.grants_at[3]));
    progress($sformatf("release at the pins: %0d steps, %0d hold checks, %0d spacing checks, %0d gaps within the bound",
                       rc.steps, rc.hold_checks, rc.spacing_checks, rc.bound_checks));
  endfunction

  // Read a counter and queue the value for the counter model
  task automatic read_counter(int unsigned index, string what);
    logic [31:0] v;
    axi_access_t acc;
    int unsigned lat;
    rd(counter_addr(index), v);
    acc = env.axi.last_read;
    if (acc.status != AxiOkay) return;
    lat = acc.resp_cycle - acc.hs_cycle;
    if (rvalid_at.exists(lat)) rvalid_at[lat]++;
    else rvalid_at[lat] = 1;
    check(lat >= 5 && lat <= 7, $sformatf("%s: counter %0d read RVALID %0d cycles after AR, expected 5 to 7", what, index,
                                          lat));
    if (cm != null) cm.add_read(acc.hs_cycle, index, v, what);
  endtask

  // Read with the AR handshake in a given cycle, from the negedge of an earlier cycle
  task automatic read_counter_at(int unsigned index, longint unsigned ar_cycle, string what, output bit hit);
    int unsigned delay_max = env.axi.valid_delay_max;
    hit = 1'b0;
    @(negedge env.vif.clk);
    if (env.vif.cycle + 1 > ar_cycle) return;
    while (env.vif.cycle + 1 < ar_cycle) @(negedge env.vif.clk);
    env.axi.valid_delay_max = 0;
    read_counter(index, what);
    env.axi.valid_delay_max = delay_max;
    hit = (env.axi.last_read.hs_cycle == ar_cycle);
  endtask

  function string latency_report();
    string s = "";
    foreach (rvalid_at[l]) s = {s, $sformatf(" %0d cycles: %0d", l, rvalid_at[l])};
    return s;
  endfunction
endclass

`endif
